// Unit testbench of the capture reader and the equalizer against the formulas of their
// specification, with a capture read port and consumers that stall at random

module tb_adapt_reader;

  import lbg_pkg::*;
  import lbg_capture_pkg::*;
  import lbg_adapt_pkg::*;

  // Figures of the specification
  localparam int FirstBeatClocks = 23;
  localparam int NextRequestClocks = 12;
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

  // The error stage is checked by its own testbench; here it only serves the equalizer
  assign xe_ready = 1'b1;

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

    $display("%0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_adapt_reader failed with %0d errors", errors);
    $display("PASS tb_adapt_reader");
    $finish;
  end

endmodule
