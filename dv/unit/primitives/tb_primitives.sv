// Unit testbench of the common primitives, one group per +unit= plusarg
module tb_primitives;

  localparam int unsigned Agents = 16;
  localparam int unsigned ResetClocks = 5;
  localparam int unsigned MidResetClock = 7000;
  localparam int unsigned MidResetClocks = 3;
  localparam int unsigned TimeoutClocks = 200000;

  logic               clk;
  logic               rst_n;
  logic               rst_n_sync;
  string              unit;
  logic               run_fifo;
  logic               run_ram;
  logic               run_skid;
  logic  [Agents-1:0] done;
  int                 errors       [Agents];
  int                 reset_errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial begin
    if (!$value$plusargs("unit=%s", unit)) begin
      unit = "all";
    end
    run_fifo = (unit == "all" || unit == "fifo");
    run_ram  = (unit == "all" || unit == "ram");
    run_skid = (unit == "all" || unit == "skid");
    if (!(run_fifo || run_ram || run_skid)) begin
      $fatal(1, "unknown +unit=%s", unit);
    end
  end

  // FIFOs: macro tiles, padded macro width, flops with an odd depth
  tb_fifo_agent #(
      .Depth(256),
      .Width(64)
  ) u_fifo_256x64 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(run_fifo),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_fifo_agent #(
      .Depth(128),
      .Width(40)
  ) u_fifo_128x40 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(run_fifo),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_fifo_agent #(
      .Depth(6),
      .Width(16)
  ) u_fifo_6x16 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(run_fifo),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_fifo_agent #(
      .Depth(8),
      .Width(64)
  ) u_fifo_8x64 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(run_fifo),
      .done  (done[3]),
      .errors(errors[3])
  );

  // Single-port RAMs: each macro kind, depth and width tiling, flops
  tb_ram_1rw_agent #(
      .Depth(1152),
      .Width(256)
  ) u_1rw_1152x256 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(run_ram),
      .done  (done[4]),
      .errors(errors[4])
  );

  tb_ram_1rw_agent #(
      .Depth(300),
      .Width(40)
  ) u_1rw_300x40 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(run_ram),
      .done  (done[5]),
      .errors(errors[5])
  );

  tb_ram_1rw_agent #(
      .Depth(600),
      .Width(20)
  ) u_1rw_600x20 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(run_ram),
      .done  (done[6]),
      .errors(errors[6])
  );

  tb_ram_1rw_agent #(
      .Depth(200),
      .Width(300)
  ) u_1rw_200x300 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(run_ram),
      .done  (done[7]),
      .errors(errors[7])
  );

  tb_ram_1rw_agent #(
      .Depth(64),
      .Width(48)
  ) u_1rw_64x48 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(run_ram),
      .done  (done[8]),
      .errors(errors[8])
  );

  // 1R1W RAMs: both macro kinds, tiling, flops
  tb_ram_1r1w_agent #(
      .Depth(64),
      .Width(64)
  ) u_1r1w_64x64 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(run_ram),
      .done  (done[9]),
      .errors(errors[9])
  );

  tb_ram_1r1w_agent #(
      .Depth(200),
      .Width(100)
  ) u_1r1w_200x100 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(run_ram),
      .done  (done[10]),
      .errors(errors[10])
  );

  tb_ram_1r1w_agent #(
      .Depth(256),
      .Width(32)
  ) u_1r1w_256x32 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(run_ram),
      .done  (done[11]),
      .errors(errors[11])
  );

  tb_ram_1r1w_agent #(
      .Depth(16),
      .Width(32)
  ) u_1r1w_16x32 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(run_ram),
      .done  (done[12]),
      .errors(errors[12])
  );

  // Skid buffers
  tb_skid_agent #(
      .Width(32)
  ) u_skid_32 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(run_skid),
      .done  (done[13]),
      .errors(errors[13])
  );

  tb_skid_agent #(
      .Width(1)
  ) u_skid_1 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(run_skid),
      .done  (done[14]),
      .errors(errors[14])
  );

  // Reset synchronizer: release after two clock edges, assertion at once
  lbg_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  assign done[15] = 1'b1;

  initial begin
    reset_errors = 0;
    errors[15]   = 0;
  end

  always @(posedge clk) begin
    if (rst_n && $past(rst_n, 2) && !rst_n_sync) begin
      reset_errors++;
      $display("reset_sync: still in reset two edges after release");
    end
    if (rst_n && !$past(rst_n) && rst_n_sync) begin
      reset_errors++;
      $display("reset_sync: released on the first edge");
    end
  end

  always @(negedge rst_n) begin
    #1;
    if (rst_n_sync) begin
      reset_errors++;
      $display("reset_sync: output did not follow an asynchronous reset");
    end
  end

  // Reset at power-up and once under traffic, both off the clock edge
  initial begin
    rst_n = 1'b0;
    repeat (ResetClocks) @(posedge clk);
    #3 rst_n = 1'b1;
    repeat (MidResetClock) @(posedge clk);
    #4 rst_n = 1'b0;
    repeat (MidResetClocks) @(posedge clk);
    #3 rst_n = 1'b1;
  end

  initial begin
    int total;
    fork
      wait (&done);
      begin
        repeat (TimeoutClocks) @(posedge clk);
        $display("tb_primitives: timeout");
      end
    join_any
    total = reset_errors;
    for (int i = 0; i < Agents; i++) begin
      total += errors[i];
    end
    if (!(&done)) begin
      total++;
    end
    if (total != 0) begin
      $fatal(1, "tb_primitives +unit=%s: FAIL with %0d errors", unit, total);
    end
    $display("tb_primitives +unit=%s: PASS", unit);
    $finish;
  end

endmodule
