// Unit testbench of lbg_fp32_fma against vectors from gen_fma_vectors.py
module tb_fma;
  import lbg_adapt_pkg::*;

  localparam int unsigned MaxVectors = 1 << 19;
  localparam int unsigned ClassWidth = 8;
  localparam int unsigned VectorWidth = ClassWidth + 4 * Fp32Width;
  localparam int unsigned Classes = 9;
  localparam logic [ClassWidth-1:0] ClassEnd = 8'hFF;
  localparam int unsigned ResetLength = 3;

  // Class names in the generator's order
  localparam string ClassNames[Classes] = '{
      "uniform",
      "exponents",
      "cancel",
      "subnormal",
      "specials",
      "ties",
      "overflow",
      "zero_sign",
      "nan"
  };

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  lbg_fma_req_t req;
  lbg_fma_rsp_t rsp;

  always #1 clk = ~clk;

  lbg_fp32_fma u_fma (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .rsp  (rsp)
  );

  logic            [VectorWidth-1:0] vectors      [MaxVectors];
  int unsigned                       in_flight    [         $];
  longint unsigned                   issued_at    [         $];
  longint unsigned                   cycle;
  int unsigned                       num_vectors;
  int unsigned                       errors;
  int unsigned                       checked;
  int unsigned                       class_checked[   Classes];
  int unsigned                       class_errors [   Classes];

  function automatic logic [ClassWidth-1:0] class_of(int unsigned n);
    return vectors[n][VectorWidth-1-:ClassWidth];
  endfunction

  function automatic lbg_fp32_t operand(int unsigned n, int unsigned index);
    return vectors[n][(3-index)*Fp32Width+:Fp32Width];
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Compare one response with the oldest request in flight
  task automatic check_response();
    int unsigned n;
    longint unsigned at;
    int unsigned cls;
    if (in_flight.size() == 0) begin
      errors++;
      $display("ERROR: response with no request in flight");
      return;
    end
    n   = in_flight.pop_front();
    at  = issued_at.pop_front();
    cls = class_of(n);
    checked++;
    class_checked[cls]++;
    if (rsp.result !== operand(
            n, 3
        ) || rsp.tag !== n[FmaTagWidth-1:0] || cycle - at != FmaLatency) begin
      errors++;
      class_errors[cls]++;
      if (errors <= 20) begin
        $display(
            "ERROR: vector %0d (%s): %08h * %08h + %08h gave %08h tag %02h after %0d clocks, want %08h tag %02h after %0d",
            n, ClassNames[cls], operand(n, 0), operand(n, 1), operand(n, 2), rsp.result, rsp.tag,
            cycle - at, operand(n, 3), n[FmaTagWidth-1:0], FmaLatency);
      end
    end
  endtask

  initial begin
    string path;
    int unsigned seed;
    int unsigned gap_percent;
    int unsigned next;
    int unsigned burst;
    int unsigned reset_at;
    bit reset_done;

    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "missing +vectors=<file>");
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("gap=%d", gap_percent)) begin
      gap_percent = 20;
    end
    void'($urandom(seed));
    $readmemh(path, vectors);
    num_vectors = 0;
    while (num_vectors < MaxVectors && class_of(
        num_vectors
    ) != ClassEnd) begin
      if (class_of(num_vectors) >= Classes) begin
        $fatal(1, "%s: bad class at vector %0d", path, num_vectors);
      end
      num_vectors++;
    end
    if (num_vectors == 0 || num_vectors == MaxVectors) begin
      $fatal(1, "%s: no vectors or no end line", path);
    end

    req = '0;
    cycle = 0;
    errors = 0;
    checked = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // One vector a clock with random gaps and bursts, and a reset in mid-stream
    next = 0;
    burst = 0;
    reset_at = num_vectors / 2;
    reset_done = 1'b0;
    while (next < num_vectors || in_flight.size() != 0) begin
      @(negedge clk);
      if (rsp.valid) begin
        check_response();
      end

      if (!reset_done && next >= reset_at && in_flight.size() >= FmaLatency - 2) begin
        // Requests in flight are lost to the reset and sent again afterwards
        reset_done = 1'b1;
        next = in_flight[0];
        in_flight.delete();
        issued_at.delete();
        rst_n = 1'b0;
        req.valid = 1'b0;
        repeat (ResetLength) begin
          @(negedge clk);
          if (rsp.valid !== 1'b0) begin
            errors++;
            $display("ERROR: response valid during reset");
          end
        end
        rst_n = 1'b1;
        continue;
      end

      if (burst == 0) begin
        burst = $urandom_range(99) < 10 ? $urandom_range(40, 1) : 1;
      end
      burst--;
      req.valid = next < num_vectors && $urandom_range(99) >= gap_percent;
      if (burst > 4 && next < num_vectors) begin
        req.valid = 1'b1;
      end
      req.tag = next[FmaTagWidth-1:0];
      req.a   = operand(next % num_vectors, 0);
      req.b   = operand(next % num_vectors, 1);
      req.c   = operand(next % num_vectors, 2);
      if (req.valid) begin
        in_flight.push_back(next);
        issued_at.push_back(cycle);
        next++;
      end else if ($urandom_range(1)) begin
        // Idle requests carry random operands and must not disturb anything
        req.a   = $urandom();
        req.b   = $urandom();
        req.c   = $urandom();
        req.tag = FmaTagWidth'($urandom());
      end
    end

    repeat (FmaLatency + 2) begin
      @(negedge clk);
      if (rsp.valid) begin
        errors++;
        $display("ERROR: response after the last request");
      end
    end

    for (int k = 0; k < Classes; k++) begin
      $display("tb_fma: %-10s %7d checked, %0d mismatches", ClassNames[k], class_checked[k],
               class_errors[k]);
    end
    if (checked != num_vectors) begin
      $display("ERROR: checked %0d of %0d vectors", checked, num_vectors);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "tb_fma: %0d errors in %0d vectors", errors, checked);
    end
    $display("tb_fma: PASS, %0d vectors bit exact at latency %0d, reset in mid-stream", checked,
             FmaLatency);
    $finish;
  end

endmodule
