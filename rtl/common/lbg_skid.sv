// Two-entry valid/ready skid buffer
//
// The output register carries the head beat and a second register catches the beat that arrives
// while the output stalls. in_ready comes straight from a flop, so neither side sees a
// combinational path through the buffer, and one beat per clock passes when out_ready is high.
// A clear drops both beats.
module lbg_skid #(
    parameter int unsigned Width = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [Width-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [Width-1:0] out_data
);

  logic             skid_out_valid_q;
  logic [Width-1:0] skid_out_data_q;
  logic             spare_valid_q;
  logic [Width-1:0] spare_data_q;

  logic             in_accept;
  logic             out_load;
  logic             spare_load;

  assign in_ready   = !spare_valid_q;
  assign in_accept  = in_valid && in_ready && !clear;

  // Output register loads whenever it is empty or its beat leaves
  assign out_load   = !skid_out_valid_q || out_ready;
  assign spare_load = in_accept && !out_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_out_valid_q <= 1'b0;
      spare_valid_q    <= 1'b0;
    end else if (clear) begin
      skid_out_valid_q <= 1'b0;
      spare_valid_q    <= 1'b0;
    end else begin
      if (out_load) begin
        skid_out_valid_q <= spare_valid_q || in_accept;
      end
      if (out_load) begin
        spare_valid_q <= 1'b0;
      end else if (spare_load) begin
        spare_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_load && spare_valid_q) begin
      skid_out_data_q <= spare_data_q;
    end else if (out_load && in_accept) begin
      skid_out_data_q <= in_data;
    end
    if (spare_load) begin
      spare_data_q <= in_data;
    end
  end

  assign out_valid = skid_out_valid_q;
  assign out_data  = skid_out_data_q;

endmodule
