// Random drive of the FIFO and skid harnesses, so their concurrent forms run in Verilator
module tb_formal;

  localparam int unsigned Width = 4;
  localparam int unsigned Cycles = 200000;
  localparam int unsigned PhaseCycles = 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear;
  logic push;
  logic [Width-1:0] push_data;
  logic pop;
  logic in_valid;
  logic [Width-1:0] in_data;
  logic out_ready;
  logic track;
  int unsigned push_percent;
  int unsigned pop_percent;

  lbg_fifo_formal #(
      .Depth(4),
      .Width(Width)
  ) u_fifo_depth4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .track    (track)
  );

  lbg_fifo_formal #(
      .Depth(3),
      .Width(Width)
  ) u_fifo_depth3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .track    (track)
  );

  lbg_skid_formal #(
      .Width(Width)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (in_valid),
      .in_data  (in_data),
      .out_ready(out_ready),
      .track    (track)
  );

  always #1 clk = !clk;

  // Rates change every phase so the buffers run full, empty and in between
  initial begin
    clear = 1'b0;
    push = 1'b0;
    push_data = '0;
    pop = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    track = 1'b0;
    push_percent = 50;
    pop_percent = 50;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (cycle % PhaseCycles == 0) begin
        push_percent = $urandom_range(100);
        pop_percent  = $urandom_range(100);
      end
      clear = ($urandom_range(999) == 0);
      push = ($urandom_range(99) < push_percent);
      push_data = Width'($urandom);
      pop = ($urandom_range(99) < pop_percent);
      in_valid = ($urandom_range(99) < push_percent);
      in_data = Width'($urandom);
      out_ready = ($urandom_range(99) < pop_percent);
      track = ($urandom_range(3) == 0);
    end
    $display("tb_formal: %0d cycles", Cycles);
    $finish;
  end

endmodule
