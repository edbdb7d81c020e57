// Reset synchronizer, asynchronous assertion and synchronous release
module lbg_reset_sync (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic sync_first_q;
  logic sync_second_q;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_first_q  <= 1'b0;
      sync_second_q <= 1'b0;
    end else begin
      sync_first_q  <= 1'b1;
      sync_second_q <= sync_first_q;
    end
  end

  assign rst_n_out = sync_second_q;

endmodule
