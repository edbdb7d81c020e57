// Unit testbench of the capture reader, the equalizer and the error stage against the formulas
// of their specification, with a capture read port and consumers that stall at random

module tb_adapt_reader;

  import lbg_pkg::*;
  import lbg_capture_pkg::*;
  import lbg_adapt_pkg::*;

  // Figures of the specification
  localparam int FirstBeatClocks = 23;
  localparam int NextRequestClocks = 12;
  localparam int ErrorClocks = 11;
  localparam int Samples = 8192;
  localparam int TxWords = Samples / 4;
  localparam int ObsWords = Samples / 8;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Design under test
  lbg_pass_req_t   req;
  logic            req_ready;
  lbg_cap_rd_req_t rd_req;
  logic            rd_ready;
  lbg_cap_rd_rsp_t rd_rsp;
  lbg_eq_in_t      reader_model_eq;
  lbg_pass_beat_t  model_reader_eq;
  lbg_pass_beat_t  beat;
  logic            beat_ready;
  lbg_eq_taps_t    taps;
  lbg_iq_t         weight;
  logic            gain_load;
  lbg_cgain_t      gain_inv;
  lbg_pass_beat_t  apply_beat;
  logic            apply_ready;
  lbg_ml_beat_t    ml_beat;
  logic            hist_valid;
  lbg_iq_t         hist_x;
  lbg_xe_beat_t    xe_beat;
  logic            xe_ready;

  lbg_adapt_reader u_reader (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .adapt_reader_req       (req),
      .reader_adapt_req_ready (req_ready),
      .reader_capture_rd_req  (rd_req),
      .capture_reader_rd_ready(rd_ready),
      .capture_reader_rd_rsp  (rd_rsp),
      .reader_model_eq        (reader_model_eq),
      .model_reader_eq        (model_reader_eq),
      .reader_adapt_beat      (beat),
      .adapt_reader_beat_ready(beat_ready)
  );

  lbg_obs_model u_model (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .adapt_model_eq_taps   (taps),
      .reader_model_eq       (reader_model_eq),
      .model_reader_eq       (model_reader_eq),
      .adapt_model_weight    (weight),
      .align_model_done      (gain_load),
      .align_model_gain_inv  (gain_inv),
      .align_model_beat      (apply_beat),
      .model_align_beat_ready(apply_ready),
      .model_quality_beat    (ml_beat),
      .adapt_model_hist_valid(hist_valid),
      .adapt_model_hist_x    (hist_x),
      .model_accum_beat      (xe_beat),
      .accum_model_beat_ready(xe_ready)
  );

  bind lbg_fifo lbg_fifo_chk #(
      .Depth(Depth),
      .Width(Width)
  ) u_unit_fifo_chk (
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

  // The edge passes below reach outside the buffers on purpose, to check the zeros there, so
  // only the reads themselves are held to the passes
  bind lbg_adapt_reader lbg_adapt_reader_chk #(
      .RequestsInside(1'b0)
  ) u_unit_reader_chk (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .adapt_reader_req       (adapt_reader_req),
      .reader_adapt_req_ready (reader_adapt_req_ready),
      .reader_capture_rd_req  (reader_capture_rd_req),
      .capture_reader_rd_ready(capture_reader_rd_ready)
  );

  bind lbg_skid lbg_axis_chk #(
      .Width(Width)
  ) u_unit_skid_chk (
      .clk   (clk),
      .rst_n (rst_n),
      .flush (clear),
      .tvalid(out_valid),
      .tready(out_ready),
      .tdata (out_data)
  );

  // Bookkeeping
  int errors = 0;
  int checks = 0;

  task automatic fail(string msg);
    errors++;
    if (errors <= 30) $display("FAIL %0t: %s", $time, msg);
  endtask

  // Capture buffers and the read port
  logic [WordWidth-1:0] tx_mem[TxWords];
  logic [WordWidth-1:0] obs_mem[ObsWords];
  int unsigned port_busy_rate = 0;
  logic [WordWidth-1:0] rsp_pipe[CapReadLatency];
  logic [CapReadLatency-1:0] rsp_valid_pipe = '0;

  always @(negedge clk) rd_ready <= ($urandom % 100) >= port_busy_rate;

  always @(posedge clk) begin
    logic [WordWidth-1:0] word;
    word = '0;
    if (rd_req.valid && rd_ready) begin
      if (rd_req.buffer == CapBufTx) word = tx_mem[rd_req.addr];
      else word = obs_mem[rd_req.addr[9:0]];
    end
    rsp_valid_pipe <= {rsp_valid_pipe[CapReadLatency-2:0], rd_req.valid && rd_ready};
    rsp_pipe[0] <= word;
    for (int k = 1; k < CapReadLatency; k++) rsp_pipe[k] <= rsp_pipe[k-1];
  end

  assign rd_rsp.valid = rsp_valid_pipe[CapReadLatency-1];
  assign rd_rsp.data  = rsp_pipe[CapReadLatency-1];

  // Samples as the specification reads them, zero outside the buffer
  function automatic lbg_iq_t x_at(int n);
    if (n < 0 || n >= Samples) return '0;
    return tx_mem[n/4][64*(n%4)+:32];
  endfunction

  function automatic lbg_iq_t u_at(int n);
    if (n < 0 || n >= Samples) return '0;
    return tx_mem[n/4][64*(n%4)+32+:32];
  endfunction

  function automatic lbg_iq_t o_at(int n);
    if (n < 0 || n >= Samples) return '0;
    return obs_mem[n/8][32*(n%8)+:32];
  endfunction

  function automatic longint clamp(longint v, longint lo, longint hi);
    if (v < lo) return lo;
    if (v > hi) return hi;
    return v;
  endfunction

  function automatic lbg_iq_t eq_ref(int n);
    longint ti, tq;
    lbg_iq_t o, result;
    ti = 0;
    tq = 0;
    for (int k = 0; k < EqTaps; k++) begin
      o = o_at(n + 2 - k);
      ti += ((longint'(o.i) * longint'(taps[k].i)) >>> 3) -
            ((longint'(o.q) * longint'(taps[k].q)) >>> 3);
      tq += ((longint'(o.i) * longint'(taps[k].q)) >>> 3) +
            ((longint'(o.q) * longint'(taps[k].i)) >>> 3);
    end
    result.i = 16'(clamp((ti + 1024) >>> 11, -32768, 32767));
    result.q = 16'(clamp((tq + 1024) >>> 11, -32768, 32767));
    return result;
  endfunction

  // Pass driver and beat checker
  int unsigned stall_rate = 0;
  int unsigned pass_ref[$];
  int unsigned pass_obs[$];
  int unsigned pass_count[$];
  longint pass_taken[$];
  int beat_index = 0;
  longint last_beat_cycle = 0;
  bit timing_check = 1'b0;
  int passes_done = 0;

  always @(negedge clk) beat_ready <= ($urandom % 100) >= stall_rate;

  always @(posedge clk) begin
    if (rst_n && req.valid && req_ready) begin
      pass_ref.push_back(req.ref_first);
      pass_obs.push_back(req.obs_first);
      pass_count.push_back(req.count);
      pass_taken.push_back(cycle);
    end
    if (rst_n && beat.valid && beat_ready) begin
      lbg_iq_t ex, eu, eo;
      if (pass_count.size() == 0) begin
        fail("beat without a pass");
      end else begin
        ex = x_at(pass_ref[0] + beat_index);
        eu = u_at(pass_ref[0] + beat_index);
        eo = eq_ref(pass_obs[0] + beat_index);
        checks++;
        if (beat.x !== ex || beat.u !== eu || beat.o !== eo) begin
          fail($sformatf(
               "pass ref %0d obs %0d beat %0d: x %h u %h o %h, expected %h %h %h",
               pass_ref[0],
               pass_obs[0],
               beat_index,
               beat.x,
               beat.u,
               beat.o,
               ex,
               eu,
               eo
               ));
        end
        if (beat.first !== (beat_index == 0)) fail($sformatf("first flag on beat %0d", beat_index));
        if (beat.last !== (beat_index == pass_count[0] - 1)) begin
          fail($sformatf("last flag on beat %0d of %0d", beat_index, pass_count[0]));
        end
        if (timing_check) begin
          longint expected;
          expected = beat_index == 0 ? pass_taken[0] + FirstBeatClocks : last_beat_cycle + 1;
          checks++;
          if (cycle != expected) begin
            fail($sformatf(
                 "beat %0d of pass (%0d, %0d, %0d) in clock %0d, expected %0d",
                 beat_index,
                 pass_ref[0],
                 pass_obs[0],
                 pass_count[0],
                 cycle - pass_taken[0],
                 expected - pass_taken[0]
                 ));
          end
        end
        last_beat_cycle = cycle;
        if (beat_index == pass_count[0] - 1) begin
          beat_index = 0;
          void'(pass_ref.pop_front());
          void'(pass_obs.pop_front());
          void'(pass_count.pop_front());
          void'(pass_taken.pop_front());
          passes_done++;
        end else begin
          beat_index++;
        end
      end
    end
  end

  task automatic run_pass(int ref_first, int obs_first, int count);
    longint taken;
    @(negedge clk);
    req.valid = 1'b1;
    req.slot = '0;
    req.ref_first = SampleIndexWidth'(ref_first);
    req.obs_first = SampleIndexWidth'(obs_first);
    req.count = ProcCountWidth'(count);
    do @(posedge clk); while (!req_ready);
    taken = cycle;
    @(negedge clk);
    req.valid = 1'b0;
    if (timing_check) begin
      // The reader takes the next request from P + 12 + count on
      while (!req_ready) @(negedge clk);
      checks++;
      if (cycle != taken + NextRequestClocks + count) begin
        fail($sformatf(
             "reader free %0d clocks after the request, expected %0d",
             cycle - taken,
             NextRequestClocks + count
             ));
      end
    end
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while (pass_count.size() != 0 && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    if (pass_count.size() != 0) fail("beats missing after the passes");
    repeat (12) @(posedge clk);
  endtask

  task automatic random_taps(bit identity);
    for (int k = 0; k < EqTaps; k++) begin
      if (identity) taps[k] = (k == EqCentre) ? '{q: 16'sh0, i: 16'sh4000} : '0;
      else if ($urandom % 8 == 0) taps[k] = lbg_iq_t'($urandom);
      else
        taps[k] = '{
            q: 16'($signed($urandom % 8192) - 4096),
            i: 16'($signed($urandom % 8192) - 4096)
        };
    end
  endtask

  task automatic fill_buffers();
    for (int w = 0; w < TxWords; w++) tx_mem[w] = {8{$urandom}};
    for (int w = 0; w < ObsWords; w++) obs_mem[w] = {8{$urandom}};
  endtask

  // Error stage reference
  function automatic lbg_iq_t error_ml(lbg_iq_t od, lbg_iq_t x, lbg_iq_t u, output lbg_iq_t e);
    longint pi, pq, yi, yq, di, dq, ti, tq, mli, mlq;
    int s;
    lbg_iq_t ml;
    pi = ((longint'(od.i) * longint'(gain_inv.re)) >>> 2) -
         ((longint'(od.q) * longint'(gain_inv.im)) >>> 2);
    pq = ((longint'(od.i) * longint'(gain_inv.im)) >>> 2) +
         ((longint'(od.q) * longint'(gain_inv.re)) >>> 2);
    s = -(int'(gain_inv.exp) + 2);
    if (s >= 40) begin
      yi = 0;
      yq = 0;
    end else if (s >= 1) begin
      yi = (pi + (longint'(1) <<< (s - 1))) >>> s;
      yq = (pq + (longint'(1) <<< (s - 1))) >>> s;
    end else if (-s > 20) begin
      yi = pi > 0 ? 1 << 20 : pi < 0 ? -(1 << 20) : 0;
      yq = pq > 0 ? 1 << 20 : pq < 0 ? -(1 << 20) : 0;
    end else begin
      yi = pi <<< (-s);
      yq = pq <<< (-s);
    end
    yi = clamp(yi, -65536, 65535);
    yq = clamp(yq, -65536, 65535);
    di = clamp(yi - longint'(u.i), -32767, 32767);
    dq = clamp(yq - longint'(u.q), -32767, 32767);
    ti = di * longint'(weight.i) - dq * longint'(weight.q);
    tq = di * longint'(weight.q) + dq * longint'(weight.i);
    mli = clamp(longint'(u.i) + ((ti + 8192) >>> 14), -32768, 32767);
    mlq = clamp(longint'(u.q) + ((tq + 8192) >>> 14), -32768, 32767);
    ml = '{q: 16'(mlq), i: 16'(mli)};
    e = '{
        q: 16'(clamp(mlq - longint'(x.q), -32768, 32767)),
        i: 16'(clamp(mli - longint'(x.i), -32768, 32767))
    };
    return ml;
  endfunction

  // Error-stage stimulus and checks
  lbg_iq_t exp_ml[$];
  lbg_iq_t exp_e[$];
  lbg_iq_t exp_x[$];
  longint exp_cycle[$];
  lbg_iq_t exp_xe_x[$];
  lbg_iq_t exp_xe_e[$];
  bit exp_xe_hist[$];
  bit exp_xe_last[$];
  int unsigned apply_gap_rate = 0;
  int unsigned xe_stall_rate = 0;
  bit error_timing = 1'b0;

  always @(negedge clk) xe_ready <= ($urandom % 100) >= xe_stall_rate;

  always @(posedge clk) begin
    if (rst_n && apply_beat.valid && apply_ready) begin
      lbg_iq_t ml, e;
      ml = error_ml(apply_beat.o, apply_beat.x, apply_beat.u, e);
      exp_ml.push_back(ml);
      exp_e.push_back(e);
      exp_x.push_back(apply_beat.x);
      exp_cycle.push_back(cycle + ErrorClocks);
      exp_xe_x.push_back(apply_beat.x);
      exp_xe_e.push_back(e);
      exp_xe_hist.push_back(1'b0);
      exp_xe_last.push_back(apply_beat.last);
    end
    if (rst_n && ml_beat.valid) begin
      checks++;
      if (exp_ml.size() == 0) begin
        fail("main-lobe beat without an apply beat");
      end else begin
        if (ml_beat.ml !== exp_ml[0] || ml_beat.e !== exp_e[0] || ml_beat.x !== exp_x[0]) begin
          fail($sformatf(
               "ml %h e %h x %h, expected %h %h %h (g_inv %0d %0d 2^%0d, w %h)",
               ml_beat.ml,
               ml_beat.e,
               ml_beat.x,
               exp_ml[0],
               exp_e[0],
               exp_x[0],
               gain_inv.re,
               gain_inv.im,
               gain_inv.exp,
               weight
               ));
        end
        if (error_timing && cycle != exp_cycle[0]) begin
          fail($sformatf("main-lobe beat %0d clocks late", cycle - exp_cycle[0]));
        end
        void'(exp_ml.pop_front());
        void'(exp_e.pop_front());
        void'(exp_x.pop_front());
        void'(exp_cycle.pop_front());
      end
    end
  end

  // The accumulator stream: the history first, then the processed beats
  lbg_iq_t hist_expected[$];
  always @(posedge clk) begin
    if (rst_n && xe_beat.valid && xe_ready) begin
      checks++;
      if (xe_beat.hist) begin
        if (hist_expected.size() == 0) fail("history beat not sent");
        else begin
          if (xe_beat.x !== hist_expected[0] || xe_beat.last) fail("history beat content");
          void'(hist_expected.pop_front());
        end
      end else if (hist_expected.size() != 0) begin
        fail("processed beat ahead of the history");
      end else if (exp_xe_x.size() == 0) begin
        fail("accumulator beat without an apply beat");
      end else begin
        if (xe_beat.x !== exp_xe_x[0] || xe_beat.e !== exp_xe_e[0] ||
            xe_beat.last !== exp_xe_last[0]) begin
          fail($sformatf(
               "accumulator beat x %h e %h last %0d, expected %h %h %0d",
               xe_beat.x,
               xe_beat.e,
               xe_beat.last,
               exp_xe_x[0],
               exp_xe_e[0],
               exp_xe_last[0]
               ));
        end
        void'(exp_xe_x.pop_front());
        void'(exp_xe_e.pop_front());
        void'(exp_xe_hist.pop_front());
        void'(exp_xe_last.pop_front());
      end
    end
  end

  function automatic lbg_cgain_t random_gain(int kind);
    lbg_cgain_t g;
    int mag;
    mag  = (1 << 16) + $urandom % (1 << 16);
    g.re = 18'($signed(($urandom % 2) ? mag : -mag));
    g.im = 18'($signed($urandom % (1 << 17)) - (1 << 16));
    if ($urandom % 2) {g.re, g.im} = {g.im, g.re};
    unique case (kind)
      0: g.exp = 8'($signed(-16 + int'($urandom % 5) - 2));
      1: g.exp = 8'($signed(-int'($urandom % 40)));
      2: g.exp = 8'($urandom);
      default: g.exp = -8'sd16;
    endcase
    return g;
  endfunction

  task automatic error_run(int count, int kind, int hist);
    // History of x for the accumulator stream
    for (int k = 0; k < hist; k++) begin
      @(negedge clk);
      hist_valid = 1'b1;
      hist_x = lbg_iq_t'($urandom);
      hist_expected.push_back(hist_x);
    end
    @(negedge clk);
    hist_valid = 1'b0;
    gain_inv = random_gain(kind);
    weight = ($urandom % 4 == 0) ? lbg_iq_t'($urandom) : '{
        q: 16'($signed($urandom % 8192) - 4096),
        i: 16'($signed(12288 + $urandom % 8192))
    };
    gain_load = 1'b1;
    @(negedge clk);
    gain_load = 1'b0;
    for (int i = 0; i < count; i++) begin
      lbg_iq_t u;
      u = lbg_iq_t'($urandom);
      if ($urandom % 4 != 0) begin
        u.i = 16'($signed(u.i) >>> 2);
        u.q = 16'($signed(u.q) >>> 2);
      end
      while (($urandom % 100) < apply_gap_rate) begin
        apply_beat.valid = 1'b0;
        @(negedge clk);
      end
      apply_beat.valid = 1'b1;
      apply_beat.first = i == 0;
      apply_beat.last = i == count - 1;
      apply_beat.u = u;
      apply_beat.x = ($urandom % 2) ? u : lbg_iq_t'($urandom);
      apply_beat.o = ($urandom % 3 == 0) ? lbg_iq_t'($urandom) : u;
      do @(posedge clk); while (!apply_ready);
      @(negedge clk);
    end
    apply_beat.valid = 1'b0;
    repeat (40) @(posedge clk);
    while (exp_xe_x.size() != 0 || hist_expected.size() != 0) @(posedge clk);
    if (exp_ml.size() != 0) fail("main-lobe beats missing");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    req = '0;
    apply_beat = '0;
    hist_valid = 1'b0;
    hist_x = '0;
    gain_load = 1'b0;
    gain_inv = '0;
    weight = '0;
    fill_buffers();
    random_taps(1'b1);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // Timing with an idle port and a consumer that takes every beat
    timing_check = 1'b1;
    for (int i = 0; i < 24; i++) begin
      int r, o, n;
      r = (i < 8) ? i : $urandom % Samples;
      o = (i < 8) ? 7 - i : $urandom % Samples;
      n = (i % 3 == 0) ? 7 : 1 + $urandom % 200;
      random_taps(i % 2 == 0);
      run_pass(r, o, n);
      drain();
    end
    run_pass(5, 70, ProcMaxSamples + 3);
    drain();
    run_pass(0, 0, 7);
    drain();
    run_pass(6, 1, 1);
    drain();
    run_pass(Samples - 1, Samples - 1, 1);
    drain();
    run_pass(Samples - 3, Samples - 9, 40);
    drain();

    // The engine's passes at their extremes: the history pass, the last correlation pass, a
    // straddling refinement at lag 63, and the gain and apply passes of N = 8,064 at lags 0
    // and 63
    run_pass(ProcRefStart - HistSamples, ProcRefStart - HistSamples, HistSamples);
    drain();
    run_pass(32, 80, 1024 + 15);
    drain();
    run_pass(17, 87, 1024 + 16);
    drain();
    run_pass(18, 25 + 63, ProcMaxSamples + 15);
    drain();
    run_pass(0, 7, ProcMaxSamples + 51);
    drain();
    run_pass(0, 7 + 63, ProcMaxSamples + 51);
    drain();
    timing_check = 1'b0;
    $display("timing: done");

    // Edges of the buffers and random passes under stalls
    port_busy_rate = 20;
    stall_rate = 30;
    for (int i = 0; i < 60; i++) begin
      int r, o, n;
      unique case (i % 6)
        0: begin
          r = 0;
          o = 0;
          n = 1 + $urandom % 40;
        end
        1: begin
          r = Samples - 1 - $urandom % 20;
          o = Samples - 1 - $urandom % 20;
          n = 1 + $urandom % 60;
        end
        2: begin
          r = $urandom % Samples;
          o = $urandom % Samples;
          n = 1 + $urandom % 3;
        end
        3: begin
          r = $urandom % 64;
          o = $urandom % 64;
          n = Samples + $urandom % 100;
        end
        default: begin
          r = $urandom % Samples;
          o = $urandom % Samples;
          n = 1 + $urandom % 500;
        end
      endcase
      if (i == 30) begin
        port_busy_rate = 70;
        stall_rate = 5;
      end
      if (i == 45) begin
        port_busy_rate = 0;
        stall_rate = 80;
      end
      random_taps(1'b0);
      run_pass(r, o, n);
      drain();
    end
    $display("passes: done, %0d passes", passes_done);

    // Error stage: timing, then gaps, stalls and every exponent range
    error_timing = 1'b1;
    error_run(300, 3, HistSamples);
    error_run(300, 0, HistSamples);
    error_timing   = 1'b0;
    apply_gap_rate = 30;
    xe_stall_rate  = 60;
    for (int i = 0; i < 24; i++) error_run(100 + $urandom % 200, i % 3, HistSamples);
    apply_gap_rate = 0;
    xe_stall_rate  = 90;
    error_run(400, 0, HistSamples);
    $display("error stage: done");

    $display("%0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_adapt_reader failed with %0d errors", errors);
    $display("PASS tb_adapt_reader");
    $finish;
  end

endmodule
