// Directed unit testbench of lbg_quality against quality_model.py
module tb_quality;
  import lbg_pkg::*;
  import lbg_adapt_pkg::*;

  localparam int unsigned MaxCaptures = 64;
  localparam int unsigned MaxBeats = 1 << 16;
  localparam int unsigned TapFieldWidth = 20;
  localparam int unsigned CountWidth = 16;
  localparam int unsigned CaptureWidth = CountWidth + QualityTaps * TapFieldWidth;
  localparam int unsigned BeatWidth = 4 + 3 * IqWidth;
  localparam int unsigned ResultWidth = 3 * LogWidth;
  localparam int unsigned DoneDelay = 25;
  localparam int unsigned TapsHold = 3;
  localparam int unsigned ResetCapture = 1;

  logic                                                 clk = 1'b0;
  logic                                                 rst_n = 1'b0;
  lbg_ml_beat_t                                         beat;
  logic signed  [QualityTaps-1:0][QualityCoefWidth-1:0] taps;
  logic                                                 done;
  lbg_quality_t                                         result;

  always #1 clk = ~clk;

  lbg_quality u_quality (
      .clk                 (clk),
      .rst_n               (rst_n),
      .model_quality_beat  (beat),
      .regs_quality_taps   (taps),
      .quality_adapt_done  (done),
      .quality_adapt_result(result)
  );

  logic [CaptureWidth-1:0] captures[MaxCaptures];
  logic [BeatWidth-1:0] beats[MaxBeats];
  logic [ResultWidth-1:0] expected[MaxCaptures];
  longint unsigned cycle;
  longint unsigned done_due[$];
  int unsigned done_capture[$];
  int unsigned num_captures;
  int unsigned errors;
  int unsigned checked;
  bit in_reset;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int unsigned beat_count(int unsigned n);
    return int'(captures[n][CaptureWidth-1-:CountWidth]);
  endfunction

  function automatic logic signed [QualityTaps-1:0][QualityCoefWidth-1:0] capture_taps(
      int unsigned n);
    for (int k = 0; k < QualityTaps; k++) begin
      capture_taps[k] = captures[n][k*TapFieldWidth+:QualityCoefWidth];
    end
  endfunction

  // Done and result against the model, and the result held between dones
  always @(negedge clk) begin
    if (!in_reset && rst_n && done) begin
      if (done_due.size() == 0) begin
        errors++;
        $display("ERROR: done with no capture outstanding");
      end else begin
        int unsigned n;
        longint unsigned due;
        n   = done_capture.pop_front();
        due = done_due.pop_front();
        checked++;
        if (cycle != due || result !== expected[n]) begin
          errors++;
          $display("ERROR: capture %0d: done at %0d with %04h %04h %04h, want %0d with %012h", n,
                   cycle, result.nmse, result.acp, result.ref_energy, due, expected[n]);
        end else begin
          $display("tb_quality: capture %0d: nmse %0d acp %0d ref_energy %0d", n,
                   int'(result.nmse), int'(result.acp), int'(result.ref_energy));
        end
      end
    end
  end

  task automatic send_capture(int unsigned n, int unsigned first_beat, int unsigned gap_percent,
                              int unsigned abort_at);
    int unsigned count;
    int unsigned i;
    logic [BeatWidth-1:0] b;
    longint unsigned first_at;
    count = beat_count(n);
    taps = capture_taps(n);
    i = 0;
    first_at = 0;
    while (i < count) begin
      @(negedge clk);
      // The coefficients must hold only in the second clock after the first beat
      if (i > 0 && cycle == first_at + TapsHold) begin
        for (int k = 0; k < QualityTaps; k++) begin
          taps[k] = QualityCoefWidth'($urandom());
        end
      end
      if (abort_at != 0 && i == abort_at) begin
        beat = '0;
        return;
      end
      beat = '0;
      if ($urandom_range(99) >= gap_percent) begin
        b = beats[first_beat+i];
        beat.valid = 1'b1;
        beat.first = b[BeatWidth-4];
        beat.last = b[BeatWidth-3];
        beat.x = {b[6*SampleWidth-1-:SampleWidth], b[5*SampleWidth-1-:SampleWidth]};
        beat.ml = {b[4*SampleWidth-1-:SampleWidth], b[3*SampleWidth-1-:SampleWidth]};
        beat.e = {b[2*SampleWidth-1-:SampleWidth], b[SampleWidth-1:0]};
        if (i == 0) begin
          first_at = cycle;
        end
        if (beat.last) begin
          done_due.push_back(cycle + DoneDelay);
          done_capture.push_back(n);
        end
        i++;
      end else begin
        beat.x  = lbg_iq_t'($urandom());
        beat.ml = lbg_iq_t'($urandom());
        beat.e  = lbg_iq_t'($urandom());
      end
    end
  endtask

  initial begin
    string dir;
    int unsigned seed;
    int unsigned first_beat;
    int unsigned starts[MaxCaptures];

    if (!$value$plusargs("cases=%s", dir)) begin
      $fatal(1, "missing +cases=<folder>");
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $readmemh({dir, "/captures.hex"}, captures);
    $readmemh({dir, "/beats.hex"}, beats);
    $readmemh({dir, "/expected.hex"}, expected);
    num_captures = 0;
    first_beat   = 0;
    while (num_captures < MaxCaptures && beat_count(
        num_captures
    ) != 0) begin
      starts[num_captures] = first_beat;
      first_beat += beat_count(num_captures);
      num_captures++;
    end
    if (num_captures == 0 || num_captures == MaxCaptures) begin
      $fatal(1, "%s: no captures or no end line", dir);
    end

    beat = '0;
    taps = '0;
    cycle = 0;
    errors = 0;
    checked = 0;
    in_reset = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (done !== 1'b0 || result !== '0) begin
      errors++;
      $display("ERROR: done or result not clear after reset");
    end

    // Captures with random gaps, some back to back, and one cut by a reset and sent again
    for (int n = 0; n < num_captures; n++) begin
      if (n == ResetCapture) begin
        send_capture(n, starts[n], 20, beat_count(n) / 2);
        in_reset = 1'b1;
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        @(negedge clk);
        in_reset = 1'b0;
        if (done !== 1'b0 || result !== '0) begin
          errors++;
          $display("ERROR: done or result not clear after a reset in mid-capture");
        end
      end
      // Half of the captures follow the previous last beat on the next clock
      send_capture(n, starts[n], (n % 3) * 15, 0);
      if ($urandom_range(1) || n == num_captures - 1) begin
        @(negedge clk);
        beat = '0;
        repeat ($urandom_range(30)) @(negedge clk);
      end
    end
    repeat (DoneDelay + 5) @(negedge clk);

    if (checked != num_captures || done_due.size() != 0) begin
      errors++;
      $display("ERROR: %0d of %0d captures reported", checked, num_captures);
    end
    if (errors != 0) begin
      $fatal(1, "tb_quality: %0d errors", errors);
    end
    $display("tb_quality: PASS, %0d captures bit exact, done %0d clocks after the last beat",
             checked, DoneDelay);
    $finish;
  end

endmodule
