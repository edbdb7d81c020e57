// Unit testbench of the error stage of lbg_obs_model. It plays the apply passes of a stimulus
// file with random gaps, an accumulator side that stalls at random or at the accumulator's own
// rate, resets in mid-stream and passes cut short, and dumps every taken beat and every output
// for dv/unit/obs_model/run_obs_model.py to check.
module tb_obs_model;
  import lbg_pkg::*;
  import lbg_adapt_pkg::*;

  localparam int unsigned DrainClocks = 64;
  localparam int unsigned PassTimeout = 4_000_000;
  localparam int unsigned ResetClocks = 3;
  localparam int unsigned AccumClocksPerBeat = 27;

  // Accumulator side: a percentage of stalled clocks, or paced like the accumulator
  localparam int AccumPaced = -1;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Design under test
  lbg_eq_taps_t   taps;
  lbg_eq_in_t     reader_model_eq;
  lbg_pass_beat_t model_reader_eq;
  lbg_iq_t        weight;
  logic           gain_load;
  lbg_cgain_t     gain_inv;
  lbg_pass_beat_t apply_beat;
  logic           apply_ready;
  lbg_ml_beat_t   ml_beat;
  logic           hist_valid;
  lbg_iq_t        hist_x;
  lbg_xe_beat_t   xe_beat;
  logic           xe_ready;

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

  int dump_fd;

  function automatic string text(lbg_iq_t value);
    return $sformatf("%0d %0d", int'($signed(value.i)), int'($signed(value.q)));
  endfunction
  int stall_mode = 0;
  int unsigned pace_count = 0;

  // Accumulator side ready, changed between edges
  always @(negedge clk) begin
    if (stall_mode == AccumPaced) begin
      if (xe_ready && xe_beat.valid) pace_count = AccumClocksPerBeat - 1;
      else if (pace_count != 0) pace_count = pace_count - 1;
      xe_ready <= pace_count == 0;
    end else begin
      xe_ready <= ($urandom % 100) >= stall_mode;
    end
  end

  // Outputs, each accumulator beat with the clock it was first offered in
  bit xe_pending = 1'b0;
  longint xe_offer = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      xe_pending <= 1'b0;
    end else begin
      if (ml_beat.valid) begin
        $fdisplay(dump_fd, "Q %0d %0d %0d %s %s %s", cycle, ml_beat.first, ml_beat.last,
                  text(ml_beat.x), text(ml_beat.ml), text(ml_beat.e));
      end
      if (xe_beat.valid) begin
        longint offer;
        offer = xe_pending ? xe_offer : cycle;
        if (xe_ready) begin
          $fdisplay(dump_fd, "X %0d %0d %0d %0d %s %s", offer, cycle, xe_beat.hist,
                    xe_beat.last, text(xe_beat.x), text(xe_beat.e));
          xe_pending <= 1'b0;
        end else begin
          xe_pending <= 1'b1;
          xe_offer   <= offer;
        end
      end
    end
  end

  // Stimulus
  int stim_fd;

  function automatic lbg_iq_t iq(int i, int q);
    return '{q: 16'(q), i: 16'(i)};
  endfunction

  task automatic read_fields(output int value[6], input int count);
    int code;
    for (int k = 0; k < count; k++) begin
      code = $fscanf(stim_fd, "%d", value[k]);
      if (code != 1) $fatal(1, "tb_obs_model: stimulus file ends early");
    end
  endtask

  task automatic hold_reset();
    rst_n = 1'b0;
    apply_beat = '0;
    hist_valid = 1'b0;
    gain_load = 1'b0;
    repeat (ResetClocks) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic drain();
    int unsigned quiet;
    longint start;
    quiet = 0;
    start = cycle;
    while (quiet < DrainClocks) begin
      @(negedge clk);
      quiet = (ml_beat.valid || xe_beat.valid) ? 0 : quiet + 1;
      if (cycle - start > PassTimeout) $fatal(1, "tb_obs_model: outputs never drained");
    end
  endtask

  task automatic run_pass(int index);
    int head[6];
    int tail[6];
    int beats, hist, gap, reset_beat, cut;
    int value[6];
    longint offer;
    read_fields(head, 6);
    read_fields(tail, 5);
    beats = head[0];
    hist = head[1];
    gain_inv = '{re: 18'(head[2]), im: 18'(head[3]), exp: 8'(head[4])};
    weight = iq(head[5], tail[0]);
    gap = tail[1];
    stall_mode = tail[2];
    reset_beat = tail[3];
    cut = tail[4];
    $fdisplay(dump_fd, "P %0d", index);

    // History of x for the accumulator stream
    for (int k = 0; k < hist; k++) begin
      read_fields(value, 2);
      @(negedge clk);
      hist_valid = 1'b1;
      hist_x = iq(value[0], value[1]);
    end
    @(negedge clk);
    hist_valid = 1'b0;
    gain_load  = 1'b1;
    @(negedge clk);
    gain_load = 1'b0;

    for (int b = 0; b < beats; b++) begin
      read_fields(value, 6);
      if (reset_beat >= 0 && b > reset_beat) continue;
      while (($urandom % 100) < gap) begin
        apply_beat.valid = 1'b0;
        @(negedge clk);
      end
      apply_beat.valid = 1'b1;
      apply_beat.first = b == 0;
      apply_beat.last = !cut && b == beats - 1;
      apply_beat.x = iq(value[0], value[1]);
      apply_beat.u = iq(value[2], value[3]);
      apply_beat.o = iq(value[4], value[5]);
      offer = cycle;
      if (b == reset_beat) begin
        $fdisplay(dump_fd, "R %0d", index);
        hold_reset();
        continue;
      end
      while (!apply_ready) @(negedge clk);
      $fdisplay(dump_fd, "T %0d %0d %0d %0d", index, b, offer, cycle);
      @(negedge clk);
    end
    apply_beat = '0;
    if (!cut) drain();
  endtask

  initial begin
    string stim_path;
    string dump_path;
    int unsigned seed;
    int passes;
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "tb_obs_model: no +stim");
    if (!$value$plusargs("dump=%s", dump_path)) $fatal(1, "tb_obs_model: no +dump");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    stim_fd = $fopen(stim_path, "r");
    if (stim_fd == 0) $fatal(1, "tb_obs_model: cannot read %s", stim_path);
    dump_fd = $fopen(dump_path, "w");
    if (dump_fd == 0) $fatal(1, "tb_obs_model: cannot write %s", dump_path);
    if ($fscanf(stim_fd, "%d", passes) != 1) $fatal(1, "tb_obs_model: no pass count");

    // The equalizer stays idle
    taps = '0;
    reader_model_eq = '0;
    apply_beat = '0;
    hist_valid = 1'b0;
    hist_x = '0;
    gain_load = 1'b0;
    gain_inv = '0;
    weight = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    for (int k = 0; k < passes; k++) run_pass(k);
    $fdisplay(dump_fd, "E %0d", passes);
    $fclose(dump_fd);
    $display("tb_obs_model: %0d passes played", passes);
    $finish;
  end

endmodule
