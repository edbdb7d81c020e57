// Unit testbench of lbg_align with a behavioural capture reader and observation model
module tb_align;
  import lbg_pkg::*;
  import lbg_capture_pkg::*;
  import lbg_adapt_pkg::*;

  localparam int unsigned Samples = CaptureSamples;
  localparam int unsigned MaxCases = 256;
  localparam int unsigned CaseWords = 8;
  localparam int unsigned SearchSamples = 1024;
  localparam int unsigned Timeout = 200000;

  // Case words: count, gapless, abort delay, restart in wait, reader latency
  localparam int unsigned WordCount = 0;
  localparam int unsigned WordGapless = 1;
  localparam int unsigned WordAbort = 2;
  localparam int unsigned WordRestart = 3;
  localparam int unsigned WordLatency = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic                                     adapt_align_start = 1'b0;
  logic              [CaptureSlotWidth-1:0] adapt_align_slot = '0;
  logic              [  ProcCountWidth-1:0] adapt_align_count = '0;
  logic                                     adapt_align_apply = 1'b0;
  logic                                     adapt_align_abort = 1'b0;
  logic                                     align_adapt_done;
  lbg_align_result_t                        align_adapt_result;
  logic                                     align_adapt_no_peak;
  logic                                     align_adapt_no_gain;
  logic                                     align_adapt_edge;
  logic                                     align_adapt_busy;
  lbg_pass_req_t                            align_reader_req;
  logic                                     reader_align_req_ready;
  lbg_pass_beat_t                           reader_align_beat;
  logic                                     align_reader_beat_ready;
  lbg_pass_beat_t                           align_model_beat;
  logic                                     model_align_beat_ready;

  lbg_align u_align (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .adapt_align_start      (adapt_align_start),
      .adapt_align_slot       (adapt_align_slot),
      .adapt_align_count      (adapt_align_count),
      .adapt_align_apply      (adapt_align_apply),
      .adapt_align_abort      (adapt_align_abort),
      .align_adapt_done       (align_adapt_done),
      .align_adapt_result     (align_adapt_result),
      .align_adapt_no_peak    (align_adapt_no_peak),
      .align_adapt_no_gain    (align_adapt_no_gain),
      .align_adapt_edge       (align_adapt_edge),
      .align_adapt_busy       (align_adapt_busy),
      .align_reader_req       (align_reader_req),
      .reader_align_req_ready (reader_align_req_ready),
      .reader_align_beat      (reader_align_beat),
      .align_reader_beat_ready(align_reader_beat_ready),
      .align_model_beat       (align_model_beat),
      .model_align_beat_ready (model_align_beat_ready)
  );

  // Capture of the case: x and u in the reference buffer, o already equalized
  logic        [2*IqWidth-1:0] ref_mem    [  Samples];
  logic        [  IqWidth-1:0] obs_mem    [  Samples];
  logic        [         31:0] case_words [CaseWords];
  int unsigned                 count;
  bit                          gapless;
  int unsigned                 latency;
  int unsigned                 errors;
  int unsigned                 checks;
  int                          results_fd;
  int                          apply_fd;

  function automatic lbg_iq_t ref_x(int unsigned n);
    return ref_mem[n][IqWidth-1:0];
  endfunction

  function automatic lbg_iq_t ref_u(int unsigned n);
    return ref_mem[n][2*IqWidth-1:IqWidth];
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR: %s", message);
    end
  endtask

  // Behavioural reader: one pass at a time, random latency, gaps and request stalls
  logic                               reader_active;
  logic        [SampleIndexWidth-1:0] reader_ref;
  logic        [SampleIndexWidth-1:0] reader_obs;
  logic        [  ProcCountWidth-1:0] reader_count;
  logic        [  ProcCountWidth-1:0] reader_index;
  int unsigned                        reader_wait;
  int unsigned                        straddles;
  int unsigned                        requests;
  bit                                 reader_clear;
  bit                                 apply_phase;
  int unsigned                        lag_seen;

  initial begin
    clock_count = 0;
    reader_active = 1'b0;
    reader_align_beat = '0;
    reader_clear = 1'b0;
  end

  // Requests of each pass against the pass table of the specification
  function automatic bit window_ok(lbg_pass_req_t req, int unsigned pass);
    int unsigned obs_last;
    obs_last = int'(req.obs_first) + int'(req.count) - 1;
    if (apply_phase) begin
      return (req.ref_first == 0) && (req.count == ProcCountWidth'(count + 51)) &&
          (req.obs_first == 7 + lag_seen);
    end
    if (pass >= 10) begin
      return (req.ref_first == 18) && (req.count == ProcCountWidth'(count + 15)) &&
          (req.obs_first >= 25) && (req.obs_first <= 88);
    end
    if (pass < 4) begin
      return (req.ref_first == 32) && (req.obs_first == 32 + 16 * pass) &&
          (req.count == ProcCountWidth'(SearchSamples + 15));
    end
    return (req.ref_first >= 17) && (req.ref_first <= 18) &&
        (req.count == ProcCountWidth'(SearchSamples + 15 + 18 - req.ref_first)) &&
        (req.obs_first >= 25) && (req.obs_first <= 88) && (obs_last <= 1126);
  endfunction

  logic reader_ready_random_q;
  bit trace;
  longint unsigned clock_count;

  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (trace && reader_align_beat.valid && align_reader_beat_ready &&
        (reader_align_beat.first || reader_align_beat.last)) begin
      $display("trace: clock %0d beat first %0d last %0d", clock_count, reader_align_beat.first,
               reader_align_beat.last);
    end
    if (trace && (adapt_align_start || align_adapt_done)) begin
      $display("trace: clock %0d start %0d done %0d", clock_count, adapt_align_start,
               align_adapt_done);
    end
  end

  // Clocks of the apply pulse, the last apply beat and the last busy clock
  longint unsigned apply_pulse_clock;
  longint unsigned apply_last_clock;
  longint unsigned busy_last_clock;

  always @(posedge clk) begin
    if (adapt_align_apply) begin
      apply_pulse_clock <= clock_count;
    end
    if (align_model_beat.valid && model_align_beat_ready && align_model_beat.last) begin
      apply_last_clock <= clock_count;
    end
    if (align_adapt_busy) begin
      busy_last_clock <= clock_count;
    end
  end

  assign reader_align_req_ready = !reader_active && (gapless || reader_ready_random_q);

  always @(posedge clk) begin
    lbg_pass_beat_t beat;
    beat = reader_align_beat;
    reader_ready_random_q <= ($urandom_range(3) != 0);
    if (reader_clear || !rst_n) begin
      reader_active <= 1'b0;
      beat.valid = 1'b0;
    end else begin
      if (reader_align_beat.valid && align_reader_beat_ready) begin
        beat.valid = 1'b0;
        if (reader_align_beat.last) begin
          reader_active <= 1'b0;
        end
      end
      if (align_reader_req.valid && reader_align_req_ready) begin
        if (!window_ok(align_reader_req, requests)) begin
          fail($sformatf(
               "pass %0d request ref %0d obs %0d count %0d outside its window",
               requests,
               align_reader_req.ref_first,
               align_reader_req.obs_first,
               align_reader_req.count
               ));
        end
        if (requests >= 4 && requests < 10 &&
            align_reader_req.count == ProcCountWidth'(SearchSamples + 16)) begin
          straddles++;
        end
        if (trace) begin
          $display("trace: clock %0d request %0d taken, count %0d", clock_count, requests,
                   align_reader_req.count);
        end
        requests++;
        reader_active <= 1'b1;
        reader_ref <= align_reader_req.ref_first;
        reader_obs <= align_reader_req.obs_first;
        reader_count <= align_reader_req.count;
        reader_index <= '0;
        reader_wait <= latency - 1;
      end else if (reader_active) begin
        if (reader_wait != 0) begin
          reader_wait <= reader_wait - 1;
        end else if (!beat.valid && (reader_index < reader_count) && (gapless || ($urandom_range(
                4
            ) != 0))) begin
          int unsigned ref_n;
          int unsigned obs_n;
          ref_n = int'(reader_ref) + int'(reader_index);
          obs_n = int'(reader_obs) + int'(reader_index);
          beat.valid = 1'b1;
          beat.first = (reader_index == '0);
          beat.last = (reader_index == reader_count - 1'b1);
          beat.x = ref_x(ref_n);
          beat.u = ref_u(ref_n);
          beat.o = obs_mem[obs_n];
          reader_index <= reader_index + 1'b1;
        end
      end
    end
    reader_align_beat <= beat;
  end

  // Observation model side: random stalls, checks x, u and the marks, logs o. Beat b carries
  // processed sample b - 18.
  int unsigned apply_index;

  always @(posedge clk) begin
    model_align_beat_ready <= gapless || ($urandom_range(3) != 0);
    if (rst_n && align_model_beat.valid && model_align_beat_ready) begin
      int unsigned n;
      checks++;
      n = ProcRefStart + apply_index - ApplyMargin;
      if (!apply_phase) begin
        fail("apply beat before the apply pulse");
      end
      if (apply_index >= count + 2 * ApplyMargin) begin
        fail($sformatf("apply beat %0d beyond count %0d", apply_index, count));
      end else begin
        if (align_model_beat.x !== ref_x(n) || align_model_beat.u !== ref_u(n)) begin
          fail($sformatf("apply beat %0d carries x or u of another sample", apply_index));
        end
        if (align_model_beat.first !== (apply_index == 0) ||
            align_model_beat.last !== (apply_index == count + 2 * ApplyMargin - 1)) begin
          fail($sformatf("apply beat %0d with wrong first or last", apply_index));
        end
      end
      $fwrite(apply_fd, "%0d %0d\n", int'($signed(align_model_beat.o.i)), int'($signed
              (align_model_beat.o.q)));
      apply_index <= apply_index + 1;
    end
  end

  initial model_align_beat_ready = 1'b0;

  // Engine side
  task automatic pulse_start();
    adapt_align_slot  <= CaptureSlotWidth'($urandom_range(CaptureSlots - 1));
    adapt_align_count <= ProcCountWidth'(count);
    adapt_align_start <= 1'b1;
    @(posedge clk);
    adapt_align_start <= 1'b0;
  endtask

  task automatic wait_done(output int unsigned clocks, output bit ok);
    clocks = 0;
    ok = 1'b0;
    while (clocks < Timeout) begin
      @(posedge clk);
      clocks++;
      if (align_adapt_done) begin
        ok = 1'b1;
        break;
      end
    end
  endtask

  task automatic run_case(int unsigned index, string dir);
    int unsigned clocks;
    int unsigned apply_clocks;
    int unsigned abort_delay;
    bit restart;
    bit ok;
    lbg_align_result_t result;

    $readmemh($sformatf("%s/case%0d_ref.hex", dir, index), ref_mem);
    $readmemh($sformatf("%s/case%0d_obs.hex", dir, index), obs_mem);
    $readmemh($sformatf("%s/case%0d_cfg.hex", dir, index), case_words);
    count = case_words[WordCount];
    gapless = case_words[WordGapless][0];
    abort_delay = case_words[WordAbort];
    restart = case_words[WordRestart][0];
    latency = case_words[WordLatency];
    apply_fd = $fopen($sformatf("%s/case%0d_apply.txt", dir, index), "w");
    apply_phase = 1'b0;
    apply_index = 0;
    straddles = 0;
    requests = 0;

    repeat ($urandom_range(8, 2)) @(posedge clk);
    if (align_adapt_busy) begin
      fail($sformatf("case %0d: busy before start", index));
    end
    pulse_start();

    // Abort in the middle of a pass, clear the reader, and run the case again
    if (abort_delay != 0) begin
      repeat (abort_delay) @(posedge clk);
      adapt_align_abort <= 1'b1;
      reader_clear <= 1'b1;
      @(posedge clk);
      adapt_align_abort <= 1'b0;
      reader_clear <= 1'b0;
      @(posedge clk);
      if (align_adapt_busy) begin
        fail($sformatf("case %0d: busy after abort", index));
      end
      repeat (3) @(posedge clk);
      straddles = 0;
      requests  = 0;
      pulse_start();
    end

    wait_done(clocks, ok);
    if (!ok) begin
      fail($sformatf("case %0d: no done within %0d clocks", index, Timeout));
      $fclose(apply_fd);
      return;
    end
    result   = align_adapt_result;
    lag_seen = result.lag;

    // A second start while waiting for apply abandons it and must give the same result
    if (restart) begin
      repeat ($urandom_range(20, 1)) @(posedge clk);
      straddles = 0;
      requests  = 0;
      pulse_start();
      wait_done(clocks, ok);
      if (!ok || align_adapt_result !== result) begin
        fail($sformatf("case %0d: restart in wait gave another result", index));
      end
    end

    repeat ($urandom_range(6, 1)) @(posedge clk);
    if (align_adapt_result !== result) begin
      fail($sformatf("case %0d: result changed before the next start", index));
    end
    apply_phase = 1'b1;
    adapt_align_apply <= 1'b1;
    @(posedge clk);
    adapt_align_apply <= 1'b0;
    apply_clocks = 1;
    while (align_adapt_busy && apply_clocks < Timeout) begin
      @(posedge clk);
      apply_clocks++;
    end
    if (align_adapt_busy) begin
      fail($sformatf("case %0d: apply pass did not finish", index));
    end
    @(posedge clk);
    if (apply_index != count + 2 * ApplyMargin) begin
      fail($sformatf(
           "case %0d: %0d apply beats, expected %0d", index, apply_index, count + 2 * ApplyMargin));
    end
    apply_phase = 1'b0;
    $fclose(apply_fd);

    $fwrite(results_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", index,
            result.lag, result.frac, int'($signed(result.gain.re)), int'($signed(result.gain.im)),
            int'($signed(result.gain.exp)), int'($signed(result.gain_inv.re)), int'($signed
            (result.gain_inv.im)), int'($signed(result.gain_inv.exp)), align_adapt_no_peak,
            align_adapt_no_gain, clocks, int'(apply_last_clock - apply_pulse_clock),
            int'(busy_last_clock - apply_last_clock), straddles, align_adapt_edge);
  endtask

  initial begin
    string dir;
    int unsigned cases;
    if (!$value$plusargs("cases=%s", dir)) begin
      $fatal(1, "tb_align: +cases=<dir> missing");
    end
    if (!$value$plusargs("count=%d", cases) || cases > MaxCases) begin
      $fatal(1, "tb_align: +count=<number of cases> missing or too large");
    end
    results_fd = $fopen($sformatf("%s/results.txt", dir), "w");
    errors = 0;
    checks = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    for (int unsigned k = 0; k < cases; k++) begin
      run_case(k, dir);
    end
    $fclose(results_fd);
    $display("tb_align: %0d cases, %0d apply beats checked, %0d errors", cases, checks, errors);
    $finish;
  end

endmodule

// The design-wide bind file covers units outside this testbench, so the FIFO rules are bound here
bind lbg_fifo lbg_fifo_chk #(
    .Depth(Depth),
    .Width(Width)
) u_fifo_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .clear   (clear),
    .push    (push),
    .full    (full),
    .pop     (pop),
    .pop_data(pop_data),
    .empty   (empty),
    .level   (level)
);
