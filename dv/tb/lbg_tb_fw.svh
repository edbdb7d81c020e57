// Firmware of the closed loop: calibration through APB and the adaptation schedule
class lbg_tb_firmware;
  typedef lbg_tb_plant_pkg::lbg_plant plant_t;

  // Register map
  localparam logic [ApbAddrWidth-1:0] CommitAddr = 20'h00014;
  localparam logic [ApbAddrWidth-1:0] ChainRegBase = 20'h01000;
  localparam logic [ApbAddrWidth-1:0] BeamRegBase = 20'h01400;
  localparam logic [ApbAddrWidth-1:0] ChainStride = 20'h01000;
  localparam logic [ApbAddrWidth-1:0] CapDelayOffset = 20'h01C;
  localparam logic [ApbAddrWidth-1:0] SampleLoOffset = 20'h104;
  localparam logic [ApbAddrWidth-1:0] SampleHiOffset = 20'h108;
  localparam logic [ApbAddrWidth-1:0] LateCountOffset = 20'h114;
  localparam logic [ApbAddrWidth-1:0] InvalidCountOffset = 20'h118;
  localparam logic [ApbAddrWidth-1:0] CapReleaseAddr = 20'h00404;
  localparam logic [ApbAddrWidth-1:0] CapQueueAddr = 20'h0040C;
  localparam logic [ApbAddrWidth-1:0] CapSlotStatusBase = 20'h00410;
  localparam logic [ApbAddrWidth-1:0] CapCompleteAddr = 20'h00440;
  localparam logic [ApbAddrWidth-1:0] CapDeclineAddr = 20'h00444;
  localparam logic [ApbAddrWidth-1:0] CapBufferBase = 20'h80000;
  localparam logic [ApbAddrWidth-1:0] AdaptStatusAddr = 20'h08004;
  localparam logic [ApbAddrWidth-1:0] ResultBase = 20'h08100;
  localparam logic [ApbAddrWidth-1:0] LoopCtrlAddr = 20'h08040;
  localparam logic [ApbAddrWidth-1:0] LoopTrialCapturesAddr = 20'h08074;
  localparam logic [ApbAddrWidth-1:0] LoopStatusAddr = 20'h0805C;
  localparam logic [ApbAddrWidth-1:0] LoopBeamEnableBase = 20'h08060;
  localparam logic [ApbAddrWidth-1:0] LoopCounterBase = 20'h08080;
  localparam logic [ApbAddrWidth-1:0] BeamStateBase = 20'h08800;
  localparam logic [ApbAddrWidth-1:0] EqualizerBase = 20'h09000;
  localparam logic [ApbAddrWidth-1:0] WeightBase = 20'h0A000;

  localparam int unsigned Ports = 4;
  localparam int unsigned EqTaps = 5;
  localparam int unsigned RejectCodes = 7;
  localparam int unsigned LoopCounters = 12;
  localparam int unsigned CapBufferU = 1;
  localparam int unsigned CapBufferObs = 2;
  localparam int unsigned ProcessedFirst = 32;
  localparam real OneQ14 = 16384.0;
  localparam real FullScale = 32768.0;
  localparam real PortLevelDbfs = -15.0;
  localparam real DbPerLog2Q88 = 0.0117589;

  // Loop counters from ROLLBACK_COUNT on, in register order
  localparam int unsigned CountRollback = 0;
  localparam int unsigned CountIterTimeout = 1;
  localparam int unsigned CountTrialTimeout = 2;
  localparam int unsigned CountPivot = 3;
  localparam int unsigned CountSaturation = 4;
  localparam int unsigned CountLowPower = 5;
  localparam int unsigned CountDiscard = 6;
  localparam int unsigned CountDecline = 7;
  localparam int unsigned CountTrial = 8;
  localparam int unsigned CountAccept = 9;
  localparam int unsigned CountNoReference = 10;
  localparam int unsigned CountNonfinite = 11;

  localparam int unsigned StateIdle = 0;
  localparam int unsigned StateCollecting = 1;
  localparam int unsigned StateTrial = 3;

  // A command goes out when its start is this many samples beyond the chain's sample number,
  // and at least the smaller lead, so its preload is done well before the start. A dwell is
  // lengthened when a command could not go out in time.
  localparam longint unsigned CommandLead = 2048;
  localparam longint unsigned CommandLeadMin = 768;
  // A measured dwell records the main lobe from this many samples after its start, and
  // MeasureEdge samples on either side of the measured ones are kept for the filters
  localparam int unsigned MeasureSettle = 64;
  localparam int unsigned MeasureEdge = 1024;
  localparam int unsigned FeedLow = 2048;
  localparam int unsigned FeedChunk = 1024;
  localparam int unsigned PollClocks = 64;
  localparam int unsigned CaptureLimit = 800_000;
  localparam int unsigned JobLimit = 1_500_000;
  // The recorded main lobe runs this many clocks past the completion of the observation window
  localparam int unsigned RecordTail = 512;
  localparam int unsigned HistoryMargin = 160;
  localparam int unsigned SincHalfWidth = 24;
  localparam int unsigned DelaySpan = 48;
  localparam int unsigned LoopLagTarget = 20;
  localparam int unsigned LoopLagSearch = 1024;
  localparam int unsigned GainTries = 6;
  localparam int unsigned GainSamples = 2048;
  // Calibration reads at least the first half of each buffer, and with more than 3,900
  // processed samples enough of it for the processed samples, their lag and the filter spans
  localparam int unsigned CalSamples = 4096;
  localparam int unsigned CalSpan = ProcessedFirst + 64 + 72;
  // Measured dwells of the final set of a beam, two so their agreement can be checked
  localparam int unsigned FinalMeasurements = 2;

  lbg_apb_master apb;
  lbg_axis_source tx[NumChains];
  lbg_axis_source beam[NumChains];
  lbg_dac_sink dac[NumChains];
  lbg_obs_source obs;
  string case_dir;
  string out_dir;

  item_t feed_items[NumChains][$];
  int unsigned feed_next[NumChains];
  bit feeding[NumChains];
  int unsigned settle[NumChains];
  int unsigned cap_delay[NumChains];
  int unsigned count;
  real gain[NumChains][NumBeams][Ports];
  bit gain_set[NumChains][NumBeams][Ports];
  real eq_re[NumChains][Ports][EqTaps];
  real eq_im[NumChains][Ports][EqTaps];
  logic [ApbDataWidth-1:0] cap_before[RejectCodes+2];
  logic [ApbDataWidth-1:0] loop_before[LoopCounters];
  logic [ApbDataWidth-1:0] loop_after[LoopCounters];

  // Back-to-back beam schedule of each chain, and the capture and measurement requests that
  // it serves on the next dwell of their beam
  bit scheduling[NumChains];
  int unsigned dwell[NumChains];
  int unsigned schedule_beams[NumChains][$];
  int unsigned schedule_next[NumChains];
  longint unsigned next_start[NumChains];
  int capture_beam[NumChains];
  bit capture_sent[NumChains];
  longint unsigned capture_start[NumChains];
  int unsigned measure_samples;
  int unsigned measure_left[NumChains][NumBeams];
  string measure_tag[NumChains][NumBeams][$];
  longint unsigned measure_end[NumChains];

  // One firmware-mode capture: its slot, trigger and what the engine measured
  int unsigned cap_slot;
  longint unsigned cap_trigger;
  int unsigned cap_lag;
  int unsigned cap_frac;
  real cap_gain_re;
  real cap_gain_im;
  real obs_re[];
  real obs_im[];
  real u_re[];
  real u_im[];
  real ml_re[];
  real ml_im[];

  function new(lbg_apb_master apb_master, lbg_axis_source tx_sources[NumChains],
               lbg_axis_source beam_sources[NumChains], lbg_dac_sink dac_sinks[NumChains],
               lbg_obs_source obs_source, string case_path, string out_path);
    apb = apb_master;
    tx = tx_sources;
    beam = beam_sources;
    dac = dac_sinks;
    obs = obs_source;
    case_dir = case_path;
    out_dir = out_path;
    count = 2048;
    measure_samples = 0;
    for (int c = 0; c < NumChains; c++) begin
      feed_next[c] = 0;
      feeding[c] = 1'b0;
      scheduling[c] = 1'b0;
      dwell[c] = 0;
      schedule_next[c] = 0;
      next_start[c] = 0;
      capture_beam[c] = -1;
      capture_sent[c] = 1'b0;
      capture_start[c] = 0;
      measure_end[c] = 0;
      for (int b = 0; b < NumBeams; b++) measure_left[c][b] = 0;
      settle[c] = 0;
      cap_delay[c] = 0;
      for (int b = 0; b < NumBeams; b++) begin
        for (int p = 0; p < Ports; p++) gain_set[c][b][p] = 1'b0;
      end
    end
  endfunction

  // One fw script line, args[0] names the operation
  task run(string where, string args[11]);
    int c;
    int beams[$];
    int pairs[$];
    bit dump;
    c = args[1].atoi();
    if (args[0] != "count" && args[0] != "measure" && args[0] != "adapt"
        && (c < 0 || c >= NumChains || args[1] == "")) begin
      lbg_tb_log::error($sformatf("%s: fw %s needs a chain of this build", where, args[0]));
      return;
    end
    case (args[0])
      "feed":   start_feed(where, c, args[2]);
      "stop": begin
        feeding[c] = 1'b0;
        scheduling[c] = 1'b0;
      end
      "settle": settle[c] = args[2].atoi();
      "delay":  cap_delay[c] = args[2].atoi();
      "count":  count = args[1].atoi();
      "measure": measure_samples = args[1].atoi();
      "schedule": begin
        for (int k = 3; k < 11 && args[k] != ""; k++) beams.push_back(args[k].atoi());
        start_schedule(where, c, args[2].atoi(), beams);
      end
      "calibrate": begin
        for (int k = 2; k < 11 && args[k] != ""; k++) beams.push_back(args[k].atoi());
        calibrate(where, c, beams);
      end
      "adapt": begin
        dump = 1'b0;
        for (int k = 2; k < 11 && args[k] != ""; k++) begin
          int colon;
          colon = -1;
          for (int i = 0; i < args[k].len(); i++) if (args[k][i] == ":") colon = i;
          if (args[k] == "dump") dump = 1'b1;
          else if (colon > 0)
            pairs.push_back(16 * args[k].substr(0, colon - 1).atoi()
                            + args[k].substr(colon + 1, args[k].len() - 1).atoi());
          else lbg_tb_log::error($sformatf("%s: fw adapt takes C:B pairs, not %s", where, args[k]));
        end
        adapt(where, args[1].atoi(), pairs, dump);
      end
      default:  lbg_tb_log::error($sformatf("%s: unknown fw operation %s", where, args[0]));
    endcase
  endtask

  // Output is buffered when the log goes to a file, so every line is flushed for a long run
  static function void note(string message);
    lbg_tb_log::info(message);
    $fflush();
  endfunction

  // Register access
  task write_reg(string where, logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] data);
    logic [ApbDataWidth-1:0] rdata;
    logic err;
    bit stuck;
    apb.transfer(1'b1, addr, data, 4'hF, rdata, err, stuck);
    if (stuck) lbg_tb_log::finish($sformatf("%s: APB write at %h never answered", where, addr));
    if (err !== 1'b0) lbg_tb_log::error($sformatf("%s: write %h at %h refused", where, data, addr));
  endtask

  task read_reg(string where, logic [ApbAddrWidth-1:0] addr, output logic [ApbDataWidth-1:0] data);
    logic err;
    bit   stuck;
    apb.transfer(1'b0, addr, '0, 4'h0, data, err, stuck);
    if (stuck) lbg_tb_log::finish($sformatf("%s: APB read at %h never answered", where, addr));
    if (err !== 1'b0) lbg_tb_log::error($sformatf("%s: read at %h refused", where, addr));
  endtask

  task wait_clocks(int unsigned clocks);
    repeat (clocks) @(negedge apb.vif.clk);
  endtask

  function plant_t plant_of(int c);
    return obs.plants[c];
  endfunction

  // Transmit feed, cycling through one file so the stream never runs dry
  task start_feed(string where, int c, string name);
    item_t items[$];
    if (!read_items($sformatf("%s/%s", case_dir, name), items)) return;
    feed_items[c] = items;
    if (feed_items[c].size() == 0) begin
      lbg_tb_log::error($sformatf("%s: %s holds no sample", where, name));
      return;
    end
    feed_next[c] = 0;
    feeding[c]   = 1'b1;
    fork
      feed(c);
    join_none
  endtask

  task feed(int c);
    while (feeding[c]) begin
      if (tx[c].items.size() < FeedLow) begin
        for (int k = 0; k < FeedChunk; k++) begin
          tx[c].push(feed_items[c][feed_next[c]]);
          feed_next[c] = (feed_next[c] + 1) % feed_items[c].size();
        end
      end
      @(negedge apb.vif.clk);
    end
  endtask

  // Sample number at the actuator input, SAMPLE_LO first so SAMPLE_HI belongs to it
  task read_sample(string where, int c, output longint unsigned sample);
    logic [ApbDataWidth-1:0] low;
    logic [ApbDataWidth-1:0] high;
    read_reg(where, chain_reg(c, SampleLoOffset), low);
    read_reg(where, chain_reg(c, SampleHiOffset), high);
    sample = {high[15:0], low};
  endtask

  function longint unsigned trigger_of(int c, longint unsigned start);
    return Lanes * ((start + settle[c] + Lanes - 1) / Lanes);
  endfunction

  task start_schedule(string where, int c, int unsigned length, int beams[$]);
    if (beams.size() == 0 || length < 2 * CommandLead) begin
      lbg_tb_log::error($sformatf("%s: fw schedule needs beams and dwells of %0d samples or more",
                                  where, 2 * CommandLead));
      return;
    end
    dwell[c] = length;
    schedule_beams[c].delete();
    foreach (beams[n]) schedule_beams[c].push_back(beams[n]);
    schedule_next[c] = 0;
    scheduling[c] = 1'b1;
    fork
      run_schedule(where, c);
    join_none
  endtask

  // The chain's beams in turn, each dwell starting where the previous one ends. A beam with a
  // capture request gets the capture flag on its next dwell, and one with a measurement
  // request gets a longer dwell whose main lobe the plant records.
  task run_schedule(string where, int c);
    longint unsigned now;
    longint unsigned start;
    longint unsigned length;
    longint unsigned first;
    longint unsigned last;
    int unsigned b;
    bit capture;
    read_sample(where, c, now);
    next_start[c] = now + CommandLead;
    while (scheduling[c]) begin
      read_sample(where, c, now);
      if (now + CommandLead < next_start[c]) begin
        wait_clocks(int'((next_start[c] - CommandLead - now) / Lanes) + 1);
        continue;
      end
      start = next_start[c];
      if (now + CommandLeadMin > start) start = now + CommandLead;
      b = schedule_beams[c][schedule_next[c]];
      schedule_next[c] = (schedule_next[c] + 1) % schedule_beams[c].size();
      capture = capture_beam[c] == int'(b) && !capture_sent[c];
      length = dwell[c];
      if (measure_left[c][b] > 0) begin
        first = start + MeasureSettle;
        last = first + measure_samples + 2 * MeasureEdge;
        length = last - start + MeasureSettle;
        if (length < dwell[c]) length = dwell[c];
        plant_of(c).measure_open($sformatf("%s/measure_%0d.txt", out_dir, c));
        plant_of(c).measure_range(first, last);
        measure_end[c] = last;
        note($sformatf("fw measure chain %0d beam %0d %s range %0d %0d", c, b,
                       measure_tag[c][b].pop_front(), first, last));
        measure_left[c][b]--;
      end
      beam[c].push(64'(start) | (64'(b) << 48) | (64'(capture) << 53));
      if (capture) begin
        capture_start[c] = start;
        capture_sent[c] = 1'b1;
      end
      next_start[c] = start + length;
    end
  endtask

  // Capture of beam b on port p from the next dwell of b, its outcome from the counters
  task scheduled_capture(string where, int c, int b, int p, output longint unsigned trigger,
                         output int outcome);
    obs.adc_select(c);
    plant_of(c).select(p);
    snapshot_capture(where);
    capture_sent[c] = 1'b0;
    capture_beam[c] = b;
    while (!capture_sent[c] && scheduling[c]) wait_clocks(PollClocks);
    capture_beam[c] = -1;
    if (!capture_sent[c]) begin
      lbg_tb_log::error($sformatf("%s: no schedule on chain %0d for a capture", where, c));
      outcome = -1;
      trigger = 0;
      return;
    end
    trigger = trigger_of(c, capture_start[c]);
    wait_capture(where, outcome);
  endtask

  function void request_measurement(int c, int b, string tag, int unsigned dwells);
    for (int k = 0; k < dwells; k++) begin
      measure_tag[c][b].push_back($sformatf("%s dwell %0d", tag, k));
      measure_left[c][b]++;
    end
  endfunction

  task snapshot_capture(string where);
    read_reg(where, CapCompleteAddr, cap_before[0]);
    for (int r = 0; r <= RejectCodes; r++)
      read_reg(where, CapDeclineAddr + ApbAddrWidth'(4 * r), cap_before[r+1]);
  endtask

  // Capture outcome from the counters (0 complete, 8 declined, r rejected with code r)
  task wait_capture(string where, output int outcome);
    logic [ApbDataWidth-1:0] value;
    int unsigned waited;
    waited  = 0;
    outcome = -1;
    while (outcome < 0) begin
      wait_clocks(PollClocks);
      waited += PollClocks;
      read_reg(where, CapCompleteAddr, value);
      if (value != cap_before[0]) outcome = 0;
      for (int r = 0; r <= RejectCodes && outcome < 0; r++) begin
        read_reg(where, CapDeclineAddr + ApbAddrWidth'(4 * r), value);
        if (value != cap_before[r+1]) outcome = r == 0 ? 8 : r;
      end
      if (waited > CaptureLimit) begin
        lbg_tb_log::finish($sformatf("%s: no capture outcome within %0d clocks", where, waited));
        return;
      end
    end
  endtask

  task poll_until(string where, logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] mask,
                  logic [ApbDataWidth-1:0] expected, int unsigned limit);
    logic [ApbDataWidth-1:0] value;
    int unsigned waited;
    waited = 0;
    forever begin
      read_reg(where, addr, value);
      if ((value & mask) == expected) return;
      wait_clocks(PollClocks);
      waited += PollClocks;
      if (waited > limit) begin
        lbg_tb_log::finish(
            $sformatf("%s: %h reads %h, waiting for %h under %h", where, addr, value, expected, mask
            ));
        return;
      end
    end
  endtask

  function int unsigned cal_samples();
    if (count + CalSpan <= CalSamples) return CalSamples;
    return count + CalSpan > CaptureSamples ? CaptureSamples : count + CalSpan;
  endfunction

  function logic [ApbAddrWidth-1:0] chain_reg(int c, logic [ApbAddrWidth-1:0] offset);
    return ChainRegBase + ApbAddrWidth'(c) * ChainStride + offset;
  endfunction

  function logic [ApbAddrWidth-1:0] buffer_addr(int unsigned slot, int unsigned buffer, int i);
    return CapBufferBase + ApbAddrWidth'(slot * 'h20000 + buffer * 'h8000 + 4 * i);
  endfunction

  function logic [ApbAddrWidth-1:0] beam_state_addr(int c, int b);
    return BeamStateBase + ApbAddrWidth'(8 * (16 * c + b));
  endfunction

  static function real signed_field(logic [ApbDataWidth-1:0] value, int unsigned bits);
    longint v;
    v = longint'(value & ((64'd1 << bits) - 1));
    if (v >= (longint'(1) << (bits - 1))) v -= longint'(1) << bits;
    return real'(v);
  endfunction

  static function logic [ApbDataWidth-1:0] iq_word(real re, real im);
    int i;
    int q;
    i = $rtoi(re >= 0.0 ? re + 0.5 : re - 0.5);
    q = $rtoi(im >= 0.0 ? im + 0.5 : im - 0.5);
    if (i > 32767) i = 32767;
    if (i < -32768) i = -32768;
    if (q > 32767) q = 32767;
    if (q < -32768) q = -32768;
    return {16'(q), 16'(i)};
  endfunction

  static function real db10(real value);
    return value > 0.0 ? 10.0 * $log10(value) : -999.0;
  endfunction

  // Firmware-mode capture of one beam and port, measured by the engine and read through APB.
  // A capture rejected for saturation lowers the receiver gain and is taken again.
  task fw_capture(string where, int c, int b, int p, int unsigned samples, bit read_u,
                  output bit ok);
    plant_t plant;
    logic [ApbDataWidth-1:0] value;
    int outcome;
    ok = 1'b0;
    plant = plant_of(c);
    plant.history_start();
    scheduled_capture(where, c, b, p, cap_trigger, outcome);
    if (outcome != 0) begin
      plant.history_stop();
      note($sformatf(
           "%s: chain %0d beam %0d port %0d capture %s %0d",
           where,
           c,
           b,
           p,
           outcome == 8 ? "declined" : "rejected with code",
           outcome == 8 ? 0 : outcome
           ));
      if (outcome == 5) begin
        gain[c][b][p] = gain[c][b][p] / 8.0;
        plant.set_gain(b, p, gain[c][b][p]);
      end
      return;
    end

    // Slot in COMPLETE, once measured
    cap_slot = CaptureSlots;
    for (int s = 0; s < CaptureSlots; s++) begin
      read_reg(where, CapSlotStatusBase + ApbAddrWidth'('h10 * s), value);
      if (value[1:0] == 2'd3) cap_slot = s;
    end
    if (cap_slot == CaptureSlots) begin
      lbg_tb_log::error($sformatf("%s: capture counted complete, no slot COMPLETE", where));
      plant.history_stop();
      return;
    end
    poll_until(where, ResultBase + ApbAddrWidth'('h20 * cap_slot), 32'h3, 32'h1, JobLimit);
    read_reg(where, ResultBase + ApbAddrWidth'('h20 * cap_slot + 'h4), value);
    cap_lag  = value[5:0];
    cap_frac = value[13:8];
    begin
      logic [ApbDataWidth-1:0] re_word;
      logic [ApbDataWidth-1:0] im_word;
      logic [ApbDataWidth-1:0] exp_word;
      real scale;
      read_reg(where, ResultBase + ApbAddrWidth'('h20 * cap_slot + 'h8), re_word);
      read_reg(where, ResultBase + ApbAddrWidth'('h20 * cap_slot + 'hC), im_word);
      read_reg(where, ResultBase + ApbAddrWidth'('h20 * cap_slot + 'h10), exp_word);
      scale = 2.0 ** signed_field(exp_word, 8);
      cap_gain_re = signed_field(re_word, 18) * scale;
      cap_gain_im = signed_field(im_word, 18) * scale;
    end

    // Buffers, then the main lobe around the window
    read_buffer(where, cap_slot, CapBufferObs, samples, obs_re, obs_im);
    if (read_u) read_buffer(where, cap_slot, CapBufferU, samples, u_re, u_im);
    ml_re = new[CaptureSamples + 2 * HistoryMargin];
    ml_im = new[CaptureSamples + 2 * HistoryMargin];
    if (plant.history_first() + HistoryMargin > cap_trigger) begin
      lbg_tb_log::error($sformatf(
                        "%s: main-lobe history starts at %0d, after %0d",
                        where,
                        plant.history_first(),
                        cap_trigger - HistoryMargin
                        ));
      plant.history_stop();
      return;
    end
    for (int k = 0; k < CaptureSamples + 2 * HistoryMargin; k++) begin
      real sample_re;
      real sample_im;
      plant.history_sample(cap_trigger - HistoryMargin + k, sample_re, sample_im);
      ml_re[k] = sample_re;
      ml_im[k] = sample_im;
    end
    plant.history_stop();
    write_reg(where, CapReleaseAddr, 32'(1) << cap_slot);
    ok = 1'b1;
  endtask

  task read_buffer(string where, int unsigned slot, int unsigned buffer, int unsigned samples,
                   ref real re[], ref real im[]);
    logic [ApbDataWidth-1:0] value;
    re = new[samples];
    im = new[samples];
    for (int i = 0; i < samples; i++) begin
      read_reg(where, buffer_addr(slot, buffer, i), value);
      re[i] = signed_field(value, 16);
      im[i] = signed_field({16'd0, value[31:16]}, 16);
    end
  endtask

  // Windowed-sinc value of v at fractional position (zero outside the array)
  static function void interpolate(ref real re[], ref real im[], input real position,
                                   output real out_re, output real out_im);
    int  base;
    real frac;
    real arg;
    real tap;
    real window;
    base   = $rtoi($floor(position));
    frac   = position - real'(base);
    out_re = 0.0;
    out_im = 0.0;
    for (int k = -int'(SincHalfWidth) + 1; k <= int'(SincHalfWidth); k++) begin
      if (base + k < 0 || base + k >= re.size()) continue;
      arg = real'(k) - frac;
      tap = lbg_tb_plant_pkg::sinc(arg);
      window = 0.42 + 0.5 * $cos(lbg_tb_plant_pkg::Pi * arg / SincHalfWidth) +
          0.08 * $cos(2.0 * lbg_tb_plant_pkg::Pi * arg / SincHalfWidth);
      out_re += tap * window * re[base+k];
      out_im += tap * window * im[base+k];
    end
  endfunction

  // Residual of ml(first + i + delay) against the best G u(i), i in [margin, N - margin)
  function real delay_residual(real delay, int first, int margin, output real g_re,
                               output real g_im);
    real m_re;
    real m_im;
    real cross_re;
    real cross_im;
    real energy;
    real moved;
    real rest_re;
    real rest_im;
    real error;
    real total;
    cross_re = 0.0;
    cross_im = 0.0;
    energy = 0.0;
    moved = 0.0;
    for (int i = margin; i < u_re.size() - margin; i += 2) begin
      interpolate(ml_re, ml_im, real'(first + i) + delay, m_re, m_im);
      cross_re += m_re * u_re[i] + m_im * u_im[i];
      cross_im += m_im * u_re[i] - m_re * u_im[i];
      energy += u_re[i] * u_re[i] + u_im[i] * u_im[i];
      moved += m_re * m_re + m_im * m_im;
    end
    g_re  = cross_re / energy;
    g_im  = cross_im / energy;
    total = (g_re * g_re + g_im * g_im) * energy;
    error = moved - total;
    return error / total;
  endfunction

  // Delay d and gain G with ml(n + d) closest to G u(n) over the capture window, as firmware
  // would find them: the integer peak of the cross-correlation, then a golden-section search
  task best_delay(output real delay, output real g_re, output real g_im, output real error);
    real best;
    real power;
    real c_re;
    real c_im;
    int  coarse;
    real low;
    real high;
    real a;
    real b;
    real fa;
    real fb;
    real golden;
    int  first;
    first  = HistoryMargin;
    best   = -1.0;
    coarse = 0;
    for (int lag = -int'(DelaySpan); lag <= int'(DelaySpan); lag++) begin
      c_re = 0.0;
      c_im = 0.0;
      for (int i = 64; i < u_re.size() - 64; i += 4) begin
        c_re += ml_re[first+i+lag] * u_re[i] + ml_im[first+i+lag] * u_im[i];
        c_im += ml_im[first+i+lag] * u_re[i] - ml_re[first+i+lag] * u_im[i];
      end
      power = c_re * c_re + c_im * c_im;
      if (power > best) begin
        best   = power;
        coarse = lag;
      end
    end
    golden = ($sqrt(5.0) - 1.0) / 2.0;
    low = real'(coarse) - 1.0;
    high = real'(coarse) + 1.0;
    a = high - golden * (high - low);
    b = low + golden * (high - low);
    fa = delay_residual(a, first, 256, g_re, g_im);
    fb = delay_residual(b, first, 256, g_re, g_im);
    for (int k = 0; k < 30; k++) begin
      if (fa < fb) begin
        high = b;
        b = a;
        fb = fa;
        a = high - golden * (high - low);
        fa = delay_residual(a, first, 256, g_re, g_im);
      end else begin
        low = a;
        a   = b;
        fa  = fb;
        b   = low + golden * (high - low);
        fb  = delay_residual(b, first, 256, g_re, g_im);
      end
    end
    delay = (low + high) / 2.0;
    error = delay_residual(delay, first, 256, g_re, g_im);
  endtask

  // Aligned main lobe ML(t + i + delay) / G for i from first on
  task aligned_main_lobe(real offset, real delay, real g_re, real g_im, int first, int samples,
                         ref real re[], ref real im[]);
    real m_re;
    real m_im;
    real norm;
    norm = g_re * g_re + g_im * g_im;
    re   = new[samples];
    im   = new[samples];
    for (int i = 0; i < samples; i++) begin
      interpolate(ml_re, ml_im, real'(HistoryMargin + first + i) + delay + offset, m_re, m_im);
      re[i] = (m_re * g_re + m_im * g_im) / norm;
      im[i] = (m_im * g_re - m_re * g_im) / norm;
    end
  endtask

  // Complex Gaussian elimination with partial pivoting, n unknowns
  static function void solve_normal(int n, ref real a_re[], ref real a_im[], ref real b_re[],
                                    ref real b_im[]);
    int  pivot;
    real best;
    real size;
    real f_re;
    real f_im;
    real t;
    for (int col = 0; col < n; col++) begin
      pivot = col;
      best  = 0.0;
      for (int row = col; row < n; row++) begin
        size = a_re[row*n+col] * a_re[row*n+col] + a_im[row*n+col] * a_im[row*n+col];
        if (size > best) begin
          best  = size;
          pivot = row;
        end
      end
      if (pivot != col) begin
        for (int k = 0; k < n; k++) begin
          t = a_re[col*n+k];
          a_re[col*n+k] = a_re[pivot*n+k];
          a_re[pivot*n+k] = t;
          t = a_im[col*n+k];
          a_im[col*n+k] = a_im[pivot*n+k];
          a_im[pivot*n+k] = t;
        end
        t = b_re[col];
        b_re[col] = b_re[pivot];
        b_re[pivot] = t;
        t = b_im[col];
        b_im[col] = b_im[pivot];
        b_im[pivot] = t;
      end
      for (int row = col + 1; row < n; row++) begin
        f_re = (a_re[row*n+col] * a_re[col*n+col] + a_im[row*n+col] * a_im[col*n+col]) / best;
        f_im = (a_im[row*n+col] * a_re[col*n+col] - a_re[row*n+col] * a_im[col*n+col]) / best;
        for (int k = col; k < n; k++) begin
          a_re[row*n+k] -= f_re * a_re[col*n+k] - f_im * a_im[col*n+k];
          a_im[row*n+k] -= f_re * a_im[col*n+k] + f_im * a_re[col*n+k];
        end
        b_re[row] -= f_re * b_re[col] - f_im * b_im[col];
        b_im[row] -= f_re * b_im[col] + f_im * b_re[col];
      end
    end
    for (int row = n - 1; row >= 0; row--) begin
      f_re = b_re[row];
      f_im = b_im[row];
      for (int k = row + 1; k < n; k++) begin
        f_re -= a_re[row*n+k] * b_re[k] - a_im[row*n+k] * b_im[k];
        f_im -= a_re[row*n+k] * b_im[k] + a_im[row*n+k] * b_re[k];
      end
      size = a_re[row*n+row] * a_re[row*n+row] + a_im[row*n+row] * a_im[row*n+row];
      b_re[row] = (f_re * a_re[row*n+row] + f_im * a_im[row*n+row]) / size;
      b_im[row] = (f_im * a_re[row*n+row] - f_re * a_im[row*n+row]) / size;
    end
  endfunction

  // Receiver gain of one beam and port to PortLevelDbfs, from captured observation buffers
  task calibrate_gain(string where, int c, int b, int p);
    plant_t plant;
    bit ok;
    real rms;
    real target;
    plant = plant_of(c);
    if (!gain_set[c][b][p]) begin
      gain[c][b][p] = FullScale * 0.1;
      gain_set[c][b][p] = 1'b1;
    end
    plant.set_gain(b, p, gain[c][b][p]);
    target = FullScale * 10.0 ** (PortLevelDbfs / 20.0);
    for (int attempt = 0; attempt < GainTries; attempt++) begin
      fw_capture(where, c, b, p, GainSamples, 1'b0, ok);
      if (!ok) continue;
      rms = 0.0;
      foreach (obs_re[i]) rms += obs_re[i] * obs_re[i] + obs_im[i] * obs_im[i];
      rms = $sqrt(rms / GainSamples);
      gain[c][b][p] = gain[c][b][p] * target / (rms > 1.0 ? rms : 1.0);
      plant.set_gain(b, p, gain[c][b][p]);
      note($sformatf(
           "fw calibrate: chain %0d beam %0d port %0d at %.1f dBFS, receiver gain %g",
           c,
           b,
           p,
           20.0 * $log10(
               rms / FullScale
           ),
           gain[c][b][p]
           ));
      if (rms > target / 100.0) return;
    end
    lbg_tb_log::error($sformatf(
                      "%s: no receiver gain for chain %0d beam %0d port %0d", where, c, b, p));
  endtask

  // CAP_DELAY so the loop delay beyond the window start is about LoopLagTarget samples, from
  // the cross-correlation of u and the observation of one capture
  task calibrate_delay(string where, int c, int b);
    bit  ok;
    real best;
    real power;
    real c_re;
    real c_im;
    int  lag;
    int  shift;
    for (int attempt = 0; attempt < 3; attempt++) begin
      fw_capture(where, c, b, 0, cal_samples(), 1'b1, ok);
      if (!ok) continue;
      best = -1.0;
      lag  = 0;
      for (int k = -64; k < int'(LoopLagSearch); k++) begin
        c_re = 0.0;
        c_im = 0.0;
        for (int i = 1100; i < obs_re.size() - 100; i += 3) begin
          c_re += obs_re[i] * u_re[i-k] + obs_im[i] * u_im[i-k];
          c_im += obs_im[i] * u_re[i-k] - obs_re[i] * u_im[i-k];
        end
        power = c_re * c_re + c_im * c_im;
        if (power > best) begin
          best = power;
          lag  = k;
        end
      end
      shift = (lag - int'(LoopLagTarget)) / int'(Lanes);
      note($sformatf(
           "fw calibrate: chain %0d loop delay %0d samples beyond CAP_DELAY %0d, engine lag %0d frac %0d",
           c,
           lag,
           cap_delay[c],
           cap_lag,
           cap_frac
           ));
      if (shift == 0) return;
      cap_delay[c] = int'(cap_delay[c]) + shift;
      write_reg(where, chain_reg(c, CapDelayOffset), 32'(cap_delay[c]));
      write_reg(where, CommitAddr, 32'(1) << c);
    end
  endtask

  task write_equalizer(string where, int c, int p, bit identity);
    for (int k = 0; k < EqTaps; k++) begin
      if (identity)
        write_reg(where, EqualizerBase + ApbAddrWidth'(c * 'h80 + p * 'h20 + 4 * k),
                  k == 2 ? 32'h4000 : 32'h0);
      else
        write_reg(where, EqualizerBase + ApbAddrWidth'(c * 'h80 + p * 'h20 + 4 * k), iq_word(
                  eq_re[c][p][k] * OneQ14, eq_im[c][p][k] * OneQ14));
    end
  endtask

  // Receiver gains, CAP_DELAY, equalizers at unit DC gain and weights, as Loop.calibrate of
  // the reference model's closed loop does it
  task calibrate(string where, int c, int beams[$]);
    bit ok;
    real delay;
    real g_re;
    real g_im;
    real error;
    real t_re[];
    real t_im[];
    real sum_re[Ports][EqTaps];
    real sum_im[Ports][EqTaps];
    real a_re[];
    real a_im[];
    real v_re[];
    real v_im[];
    real s_re;
    real s_im;
    real s_norm;
    real lag;
    int fits[Ports];
    if (plant_of(c) == null) begin
      lbg_tb_log::error($sformatf("%s: chain %0d has no plant", where, c));
      return;
    end
    if (beams.size() == 0) begin
      lbg_tb_log::error($sformatf("%s: fw calibrate names no beam", where));
      return;
    end
    obs.adc_select(c);
    for (int p = 0; p < Ports; p++) begin
      write_equalizer(where, c, p, 1'b1);
      fits[p] = 0;
      for (int k = 0; k < EqTaps; k++) begin
        sum_re[p][k] = 0.0;
        sum_im[p][k] = 0.0;
      end
      foreach (beams[n])
      write_reg(where, WeightBase + ApbAddrWidth'(c * 'h100 + beams[n] * 'h10 + 4 * p), 32'h4000);
    end

    // Receiver gain of every beam and port, and the loop delay once
    foreach (beams[n]) begin
      for (int p = 0; p < Ports; p++) calibrate_gain(where, c, beams[n], p);
      if (n == 0) calibrate_delay(where, c, beams[n]);
    end

    // Equalizer of every port from every beam of the chain
    foreach (beams[n]) begin
      for (int p = 0; p < Ports; p++) begin
        fw_capture(where, c, beams[n], p, cal_samples(), 1'b1, ok);
        if (!ok) fw_capture(where, c, beams[n], p, cal_samples(), 1'b1, ok);
        if (!ok) continue;
        best_delay(delay, g_re, g_im, error);
        lag = real'(cap_lag) + real'(cap_frac) / 64.0;
        aligned_main_lobe(-lag, delay, g_re, g_im, 0, obs_re.size(), t_re, t_im);
        a_re = new[EqTaps * EqTaps];
        a_im = new[EqTaps * EqTaps];
        v_re = new[EqTaps];
        v_im = new[EqTaps];
        foreach (a_re[k]) begin
          a_re[k] = 0.0;
          a_im[k] = 0.0;
        end
        foreach (v_re[k]) begin
          v_re[k] = 0.0;
          v_im[k] = 0.0;
        end
        for (int i = 16; i < obs_re.size() - 16; i++) begin
          for (int j = 0; j < EqTaps; j++) begin
            for (int k = 0; k < EqTaps; k++) begin
              a_re[j*EqTaps+k] += obs_re[i+2-j] * obs_re[i+2-k] + obs_im[i+2-j] * obs_im[i+2-k];
              a_im[j*EqTaps+k] += obs_re[i+2-j] * obs_im[i+2-k] - obs_im[i+2-j] * obs_re[i+2-k];
            end
            v_re[j] += obs_re[i+2-j] * t_re[i] + obs_im[i+2-j] * t_im[i];
            v_im[j] += obs_re[i+2-j] * t_im[i] - obs_im[i+2-j] * t_re[i];
          end
        end
        solve_normal(EqTaps, a_re, a_im, v_re, v_im);
        s_re = 0.0;
        s_im = 0.0;
        for (int k = 0; k < EqTaps; k++) begin
          s_re += v_re[k];
          s_im += v_im[k];
        end
        s_norm = s_re * s_re + s_im * s_im;
        for (int k = 0; k < EqTaps; k++) begin
          sum_re[p][k] += (v_re[k] * s_re + v_im[k] * s_im) / s_norm;
          sum_im[p][k] += (v_im[k] * s_re - v_re[k] * s_im) / s_norm;
        end
        fits[p]++;
        note($sformatf(
             "fw calibrate: chain %0d beam %0d port %0d main lobe delay %.3f, residual %.1f dB, engine lag %0d frac %0d",
             c,
             beams[n],
             p,
             delay,
             db10(
                 error
             ),
             cap_lag,
             cap_frac
             ));
      end
    end
    for (int p = 0; p < Ports; p++) begin
      if (fits[p] == 0) begin
        lbg_tb_log::error($sformatf("%s: no equalizer fit for chain %0d port %0d", where, c, p));
        continue;
      end
      for (int k = 0; k < EqTaps; k++) begin
        eq_re[c][p][k] = sum_re[p][k] / fits[p];
        eq_im[c][p][k] = sum_im[p][k] / fits[p];
      end
      write_equalizer(where, c, p, 1'b0);
      note($sformatf(
           "fw calibrate: chain %0d port %0d equalizer %h %h %h %h %h",
           c,
           p,
           iq_word(
               eq_re[c][p][0] * OneQ14, eq_im[c][p][0] * OneQ14
           ),
           iq_word(
               eq_re[c][p][1] * OneQ14, eq_im[c][p][1] * OneQ14
           ),
           iq_word(
               eq_re[c][p][2] * OneQ14, eq_im[c][p][2] * OneQ14
           ),
           iq_word(
               eq_re[c][p][3] * OneQ14, eq_im[c][p][3] * OneQ14
           ),
           iq_word(
               eq_re[c][p][4] * OneQ14, eq_im[c][p][4] * OneQ14
           )
           ));
    end

    // Weights from new captures with the equalizers loaded
    foreach (beams[n]) begin
      for (int p = 0; p < Ports; p++) begin
        fw_capture(where, c, beams[n], p, cal_samples(), 1'b1, ok);
        if (!ok) fw_capture(where, c, beams[n], p, cal_samples(), 1'b1, ok);
        if (!ok) begin
          lbg_tb_log::error(
              $sformatf(
              "%s: no weight capture for chain %0d beam %0d port %0d", where, c, beams[n], p));
          continue;
        end
        calibrate_weight(where, c, beams[n], p);
      end
    end
  endtask

  task calibrate_weight(string where, int c, int b, int p);
    real delay;
    real g_re;
    real g_im;
    real error;
    real q_re[];
    real q_im[];
    real t_re[];
    real t_im[];
    real o_re;
    real o_im;
    real norm;
    real dp_re;
    real dp_im;
    real dm_re;
    real dm_im;
    real cross_re;
    real cross_im;
    real energy;
    real target;
    real w_re;
    real w_im;
    real rest;
    real lag;
    int index;
    best_delay(delay, g_re, g_im, error);
    aligned_main_lobe(0.0, delay, g_re, g_im, ProcessedFirst, count, t_re, t_im);

    // Equalized observation, then delayed onto the processed samples
    q_re = new[obs_re.size()];
    q_im = new[obs_re.size()];
    foreach (q_re[i]) begin
      q_re[i] = 0.0;
      q_im[i] = 0.0;
      for (int k = 0; k < EqTaps; k++) begin
        index = i + 2 - k;
        if (index < 0 || index >= obs_re.size()) continue;
        q_re[i] += eq_re[c][p][k] * obs_re[index] - eq_im[c][p][k] * obs_im[index];
        q_im[i] += eq_re[c][p][k] * obs_im[index] + eq_im[c][p][k] * obs_re[index];
      end
    end
    lag = real'(cap_lag) + real'(cap_frac) / 64.0;
    norm = cap_gain_re * cap_gain_re + cap_gain_im * cap_gain_im;
    cross_re = 0.0;
    cross_im = 0.0;
    energy = 0.0;
    target = 0.0;
    for (int i = 0; i < count; i++) begin
      interpolate(q_re, q_im, real'(ProcessedFirst + i) + lag, o_re, o_im);
      dp_re = (o_re * cap_gain_re + o_im * cap_gain_im) / norm - u_re[ProcessedFirst+i];
      dp_im = (o_im * cap_gain_re - o_re * cap_gain_im) / norm - u_im[ProcessedFirst+i];
      dm_re = t_re[i] - u_re[ProcessedFirst+i];
      dm_im = t_im[i] - u_im[ProcessedFirst+i];
      cross_re += dp_re * dm_re + dp_im * dm_im;
      cross_im += dp_re * dm_im - dp_im * dm_re;
      energy += dp_re * dp_re + dp_im * dp_im;
      target += dm_re * dm_re + dm_im * dm_im;
    end
    w_re = cross_re / energy;
    w_im = cross_im / energy;
    rest = 1.0 - (cross_re * cross_re + cross_im * cross_im) / (energy * target);
    write_reg(where, WeightBase + ApbAddrWidth'(c * 'h100 + b * 'h10 + 4 * p), iq_word(
              w_re * OneQ14, w_im * OneQ14));
    note($sformatf(
         "fw calibrate: chain %0d beam %0d port %0d weight %.3f at %.1f deg (%h), model residual %.1f dB of d_ml, engine lag %0d frac %0d",
         c,
         b,
         p,
         $sqrt(
             w_re * w_re + w_im * w_im
         ),
         $atan2(
             w_im, w_re
         ) * 180.0 / lbg_tb_plant_pkg::Pi,
         iq_word(
             w_re * OneQ14, w_im * OneQ14
         ),
         db10(
             rest
         ),
         cap_lag,
         cap_frac
         ));
  endtask

  // x, u and the observation of a released slot, one sample a line
  task dump_capture(string where, int unsigned slot, string file_name);
    logic [ApbDataWidth-1:0] words[3];
    int fd;
    fd = $fopen(file_name, "w");
    if (fd == 0) begin
      lbg_tb_log::error($sformatf("%s: cannot write %s", where, file_name));
      return;
    end
    for (int i = 0; i < CaptureSamples; i++) begin
      for (int k = 0; k < 3; k++) read_reg(where, buffer_addr(slot, k, i), words[k]);
      $fdisplay(fd, "%h %h %h", words[0], words[1], words[2]);
    end
    $fclose(fd);
  endtask

  // The design's own loop on the listed beams (index 16c + b), K iterations each, all through
  // the one observation receiver. The engine holds one iteration at a time and an accepted
  // trial opens the beam's next one, so a beam keeps the engine until it rolls back or has
  // its K sets judged, and the next beam in turn follows. An iteration takes its captures on
  // the ports in order, and a trial takes its captures on ports with a valid reference.
  task adapt(string where, int unsigned iterations, int pairs[$], bit dump);
    logic [ApbDataWidth-1:0] value;
    logic [ApbDataWidth-1:0] enable[NumChains];
    int unsigned state;
    int unsigned generation;
    int unsigned slot;
    int unsigned valid;
    int unsigned counted;
    int unsigned state_after;
    int unsigned generation_after;
    int unsigned slot_after;
    int unsigned result_slot;
    int trials[$];
    int active_set[$];
    int trial_set[$];
    int sets[$];
    int captures[$];
    int current;
    int c;
    int b;
    int port;
    int outcome;
    int used_set;
    int left;
    bit decided;
    longint unsigned t;
    longint unsigned now;
    string result;
    string name;
    real nmse;
    real acp;
    logic [15:0] nmse_word;
    logic [15:0] acp_word;
    if (pairs.size() == 0) begin
      lbg_tb_log::error($sformatf("%s: fw adapt names no beam", where));
      return;
    end
    for (int k = 0; k < NumChains; k++) enable[k] = '0;
    foreach (pairs[n]) begin
      c = pairs[n] / 16;
      b = pairs[n] % 16;
      if (c >= NumChains || b >= NumBeams || plant_of(c) == null || !scheduling[c]) begin
        lbg_tb_log::error($sformatf(
                          "%s: beam %0d of chain %0d has no plant or schedule", where, b, c));
        return;
      end
      enable[c] |= 32'(1) << b;
      trials.push_back(0);
      active_set.push_back(0);
      trial_set.push_back(0);
      sets.push_back(0);
      captures.push_back(0);
      if (!dump) request_measurement(c, b, "iteration 0 set 0", 1);
    end
    for (int k = 0; k < NumChains; k++)
      if (enable[k] != 0) write_reg(where, LoopBeamEnableBase + ApbAddrWidth'(4 * k), enable[k]);
    write_reg(where, LoopCtrlAddr, 32'h1);

    current = pairs.size() - 1;
    forever begin
      c = pairs[current] / 16;
      b = pairs[current] % 16;
      read_reg(where, beam_state_addr(c, b), value);
      state = value[1:0];
      valid = value[7:4];
      generation = value[23:16];
      counted = value[26:24];

      // A beam with nothing open, or with its iterations judged, gives the engine to the next
      // beam with iterations left
      if (state == StateIdle || trials[current] >= int'(iterations)) begin
        left = -1;
        for (int k = 1; k <= pairs.size() && left < 0; k++)
          if (trials[(current+k)%pairs.size()] < int'(iterations))
            left = (current + k) % pairs.size();
        if (left < 0) break;
        current = left;
        c = pairs[current] / 16;
        b = pairs[current] % 16;
        read_reg(where, beam_state_addr(c, b), value);
        state = value[1:0];
        valid = value[7:4];
        generation = value[23:16];
        counted = value[26:24];
      end
      read_reg(where, BeamRegBase + ApbAddrWidth'(c) * ChainStride + ApbAddrWidth'(4 * b), value);
      slot = value[4:0];
      if (state == StateTrial) begin
        port = -1;
        for (int k = 0; k < Ports && port < 0; k++)
          if (valid[(counted+k)%Ports]) port = (counted + k) % Ports;
        if (port < 0) port = counted % Ports;
      end else begin
        port = 0;
        while (port < Ports - 1 && state == StateCollecting && valid[port]) port++;
      end
      used_set = state == StateTrial ? trial_set[current] : active_set[current];

      for (int k = 0; k < LoopCounters; k++)
        read_reg(where, LoopCounterBase + ApbAddrWidth'(4 * k), loop_before[k]);
      name = $sformatf("b%0d_n%0d", b, captures[current]);
      scheduled_capture(where, c, b, port, t, outcome);
      if (outcome < 0) return;

      // The job, and the solve and compile it may start, end before the next request
      poll_until(where, CapQueueAddr, 32'h13, 32'h0, JobLimit);
      poll_until(where, LoopStatusAddr, 32'h1, 32'h0, JobLimit);
      for (int k = 0; k < LoopCounters; k++)
        read_reg(where, LoopCounterBase + ApbAddrWidth'(4 * k), loop_after[k]);
      read_reg(where, beam_state_addr(c, b), value);
      state_after = value[1:0];
      generation_after = value[23:16];
      read_reg(where, BeamRegBase + ApbAddrWidth'(c) * ChainStride + ApbAddrWidth'(4 * b), value);
      slot_after = value[4:0];
      read_reg(where, AdaptStatusAddr, value);
      result_slot = value[4];
      read_reg(where, ResultBase + ApbAddrWidth'('h20 * result_slot + 'h14), value);
      nmse_word = value[15:0];
      nmse = DbPerLog2Q88 * signed_field(value, 16);
      read_reg(where, ResultBase + ApbAddrWidth'('h20 * result_slot + 'h18), value);
      acp_word = value[15:0];
      acp = DbPerLog2Q88 * signed_field(value, 16);
      if (dump && outcome == 0)
        dump_capture(where, result_slot, $sformatf("%s/cap_%s_%0d.hex", out_dir, name, c));

      decided = 1'b0;
      if (outcome == 8) result = "declined";
      else if (outcome != 0) result = $sformatf("rejected-%0d", outcome);
      else if (loop_after[CountDiscard] != loop_before[CountDiscard]) result = "discarded";
      else if (loop_after[CountNoReference] != loop_before[CountNoReference])
        result = "no-reference";
      else if (loop_after[CountDecline] != loop_before[CountDecline]) result = "no-spare";
      else if (loop_after[CountLowPower] != loop_before[CountLowPower]) result = "low-power";
      else if (loop_after[CountRollback] != loop_before[CountRollback]) result = "rolled-back";
      else if (loop_after[CountAccept] != loop_before[CountAccept]) result = "accepted";
      else if (state == StateTrial) result = "counted";
      else if (state == StateIdle) result = "opened";
      else result = "joined";

      if (result == "rolled-back") begin
        decided = 1'b1;
      end else if (result == "accepted") begin
        active_set[current] = trial_set[current];
        decided = 1'b1;
      end
      if (loop_after[CountTrialTimeout] != loop_before[CountTrialTimeout]) begin
        result = {result, "+trial-timeout"};
        decided = 1'b1;
      end
      if (loop_after[CountIterTimeout] != loop_before[CountIterTimeout])
        result = {result, "+iteration-timeout"};
      if (loop_after[CountTrial] != loop_before[CountTrial]) begin
        sets[current]++;
        trial_set[current] = sets[current];
        result = {result, "+trial"};
      end
      if (loop_after[CountPivot] != loop_before[CountPivot]) begin
        trials[current]++;
        decided = 1'b1;
        result = {result, "+pivot-failed"};
      end
      if (loop_after[CountNonfinite] != loop_before[CountNonfinite]) begin
        trials[current]++;
        decided = 1'b1;
        result = {result, "+nonfinite"};
      end
      if (loop_after[CountSaturation] != loop_before[CountSaturation])
        result = {result, "+saturated"};
      if (decided && state == StateTrial) trials[current]++;

      note($sformatf(
           "fw loop chain %0d beam %0d capture %0d set %0d port %0d window %0d %0d outcome %s state %0d gen %0d slot %0d after %0d gen %0d slot %0d engine %.2f %.2f words %h %h counters trial %0d accept %0d rollback %0d discard %0d decline %0d lowpower %0d pivot %0d sat %0d noref %0d nonfinite %0d",
           c,
           b,
           captures[current],
           used_set,
           port,
           t,
           t + CaptureSamples - 1,
           result,
           state,
           generation,
           slot,
           state_after,
           generation_after,
           slot_after,
           nmse,
           acp,
           nmse_word,
           acp_word,
           loop_after[CountTrial],
           loop_after[CountAccept],
           loop_after[CountRollback],
           loop_after[CountDiscard],
           loop_after[CountDecline],
           loop_after[CountLowPower],
           loop_after[CountPivot],
           loop_after[CountSaturation],
           loop_after[CountNoReference],
           loop_after[CountNonfinite]
           ));
      captures[current]++;

      // The set on air after each iteration is measured on the beam's next dwells
      if (decided) begin
        if (!dump)
          request_measurement(c, b, $sformatf(
                              "iteration %0d set %0d", trials[current], active_set[current]),
                              trials[current] >= int'(iterations) ? FinalMeasurements : 1);
        note($sformatf("fw loop chain %0d beam %0d iteration %0d judged, set %0d on air", c, b,
                       trials[current], active_set[current]));

        // An accepted last set has opened an iteration that nobody will fill
        if (trials[current] >= int'(iterations)) begin
          read_reg(where, LoopStatusAddr, value);
          if (value[1]) begin
            write_reg(where, LoopCtrlAddr, 32'h3);
            poll_until(where, LoopStatusAddr, 32'h1003, 32'h0, JobLimit);
          end
        end
      end
      if (captures[current] > 16 * int'(iterations) + 16) begin
        lbg_tb_log::error($sformatf("%s: chain %0d beam %0d took %0d captures for %0d iterations",
                                    where, c, b, captures[current], trials[current]));
        break;
      end
    end

    // Measurements still due, then the schedule's own checks
    foreach (pairs[n]) begin
      c = pairs[n] / 16;
      b = pairs[n] % 16;
      while (measure_left[c][b] > 0 && scheduling[c]) wait_clocks(PollClocks);
      forever begin
        read_sample(where, c, now);
        if (now > measure_end[c] + CommandLead) break;
        wait_clocks(int'((measure_end[c] + CommandLead - now) / Lanes) + 1);
      end
    end
    for (int k = 0; k < NumChains; k++) begin
      if (enable[k] == 0) continue;
      write_reg(where, LoopBeamEnableBase + ApbAddrWidth'(4 * k), 32'h0);
      read_reg(where, chain_reg(k, LateCountOffset), value);
      if (value != 0)
        lbg_tb_log::error($sformatf("%s: chain %0d switched %0d commands late", where, k, value));
      read_reg(where, chain_reg(k, InvalidCountOffset), value);
      if (value != 0)
        lbg_tb_log::error($sformatf("%s: chain %0d dropped %0d commands", where, k, value));
    end
    foreach (pairs[n])
      note($sformatf("fw adapt chain %0d beam %0d: %0d iterations in %0d captures, set %0d on air",
                     pairs[n] / 16, pairs[n] % 16, trials[n], captures[n], active_set[n]));
  endtask
endclass
