// One capture slot: a transmit and an observation buffer and the checks of their windows
//
// An allocated slot waits for the tap beat whose lane-0 number is its trigger and then takes x
// and u of one tap beat of its chain per clock into the transmit buffer. The observation window
// is timed from the DAC handshake of the same beat: from CAP_DELAY clocks after it, one
// observation beat per clock goes into the observation buffer, and the DAC must take a beat on
// every clock of its own window. Words are collected in a register before each RAM write. The
// trigger compares run a clock early into flops, so the reject, the slot's freedom for the
// allocator and the collect-register enables all start from registered state.
module lbg_capture_slot
  import lbg_pkg::*;
  import lbg_capture_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Streams after the capture input registers, and the tap and DAC records one stage earlier
    input lbg_capture_beat_t [NumChains-1:0] capture_slot_tap,
    input lbg_capture_mark_t [NumChains-1:0] capture_slot_tap_ahead,
    input logic              [NumChains-1:0] capture_slot_dac_valid,
    input lbg_capture_mark_t [NumChains-1:0] capture_slot_dac_ahead,
    input lbg_capture_obs_t                  capture_slot_obs,
    input logic              [NumChains-1:0] capture_slot_chain_enable,

    // Execution records one clock after the ports
    input lbg_cmd_exec_t [NumChains-1:0] capture_slot_exec,

    // Registered allocation and release
    input logic                                 capture_slot_alloc,
    input lbg_capture_rec_t                     capture_slot_alloc_rec,
    input lbg_sample_num_t                      capture_slot_alloc_trigger,
    input logic             [   DelayWidth-1:0] capture_slot_alloc_delay,
    input logic             [WatchdogWidth-1:0] capture_slot_alloc_watchdog,
    input logic                                 capture_slot_release,

    // Buffer read, word in the collect register two clocks later
    input  logic                                capture_slot_read,
    input  lbg_cap_buf_e                        capture_slot_read_buffer,
    input  logic         [CapReadAddrWidth-1:0] capture_slot_read_word,
    output logic         [       WordWidth-1:0] slot_capture_tx_word,
    output logic         [       WordWidth-1:0] slot_capture_obs_word,

    // State and events of this clock
    output lbg_capture_state_e slot_capture_state,
    output lbg_capture_rec_t   slot_capture_rec,
    output lbg_sample_num_t    slot_capture_trigger,
    output lbg_reject_reason_e slot_capture_last_reason,
    output logic               slot_capture_reject,
    output logic               slot_capture_next_reject,
    output lbg_reject_reason_e slot_capture_reject_reason,
    output logic               slot_capture_complete
);

  localparam int unsigned TxBeatWidth = Lanes * TxSampleWidth;
  localparam int unsigned ObsBeatWidth = Lanes * IqWidth;
  localparam int unsigned TxAddrWidth = $clog2(TxBufferWords);
  localparam int unsigned ObsAddrWidth = $clog2(ObsBufferWords);
  localparam int unsigned SampleLowWidth = SampleNumWidth / 2;
  localparam int unsigned SampleHighWidth = SampleNumWidth - SampleLowWidth;
  localparam logic [SampleLowWidth-1:0] WindowSamples = SampleLowWidth'(CaptureSamples);
  localparam logic [BeatCountWidth-1:0] LastBeat = BeatCountWidth'(WindowBeats - 1);
  localparam logic [TxWordPosWidth-1:0] TxLastPos = TxWordPosWidth'(TxBeatsPerWord - 1);
  localparam logic [ObsWordPosWidth-1:0] ObsLastPos = ObsWordPosWidth'(ObsBeatsPerWord - 1);
  localparam logic [TxAddrWidth-1:0] TxLastWord = TxAddrWidth'(TxBufferWords - 1);
  localparam logic [ObsAddrWidth-1:0] ObsLastWord = ObsAddrWidth'(ObsBufferWords - 1);

  // Capture state
  lbg_capture_state_e state_q;
  lbg_capture_rec_t rec_q;
  lbg_sample_num_t trigger_q;
  logic [DelayWidth-1:0] delay_q;
  logic [WatchdogWidth-1:0] watchdog_q;
  lbg_reject_reason_e last_reason_q;
  logic busy;

  // Selected streams
  lbg_capture_beat_t tap;
  logic dac_valid;
  logic chain_enabled;
  logic exec_valid;
  lbg_sample_num_t exec_start;
  logic obs_own_chain;

  // Next-command compare
  logic next_valid_s2_q;
  logic next_borrow_s2_q;
  logic next_low_inside_s2_q;
  logic [SampleHighWidth-1:0] next_start_high_s2_q;
  logic [SampleLowWidth:0] next_low_diff;
  logic [SampleHighWidth-1:0] next_high_diff;
  logic next_hit_s3_q;
  logic next_command;

  // Reference window
  lbg_capture_mark_t tap_ahead;
  lbg_sample_num_t trigger_ahead;
  logic trigger_hit_q;
  logic trigger;
  logic ref_active_q;
  logic [BeatCountWidth-1:0] ref_count_q;
  logic [BeatCountWidth-1:0] ref_index;
  logic ref_take;
  logic ref_missing;
  logic [TxBeatWidth-1:0] tx_beat;
  logic tx_write_q;
  logic [TxAddrWidth-1:0] tx_addr_q;
  logic [WordWidth-1:0] tx_word_q;
  logic ref_done_q;
  logic tx_ram_write;
  logic tx_ram_read;
  logic tx_read_pending_q;
  logic [WordWidth-1:0] tx_rdata;

  // DAC window
  lbg_capture_mark_t dac_ahead;
  logic dac_hit_q;
  logic dac_wait_q;
  logic dac_trigger;
  logic dac_active_q;
  logic [BeatCountWidth-1:0] dac_count_q;
  logic [BeatCountWidth-1:0] dac_index;
  logic dac_step;
  logic dac_miss;

  // Observation window
  logic obs_wait_q;
  logic [DelayWidth-1:0] obs_wait_count_q;
  logic obs_open;
  logic obs_active_q;
  logic [BeatCountWidth-1:0] obs_count_q;
  logic [BeatCountWidth-1:0] obs_index;
  logic obs_take;
  logic obs_missing;
  logic port_change;
  logic obs_saturated;
  logic obs_write_q;
  logic [ObsAddrWidth-1:0] obs_addr_q;
  logic [WordWidth-1:0] obs_word_q;
  logic obs_done_q;
  logic obs_ram_write;
  logic obs_ram_read;
  logic obs_read_pending_q;
  logic [WordWidth-1:0] obs_rdata;
  logic unused_read_word;

  // Outcome
  logic watchdog_expired;
  logic reject;
  logic progress_clear;
  lbg_reject_reason_e reject_reason;
  logic complete;

  assign busy = (state_q == CapArmed) || (state_q == CapFilling);

  // Stream select
  always_comb begin
    tap = '0;
    dac_valid = 1'b0;
    dac_ahead = '0;
    chain_enabled = 1'b0;
    exec_valid = 1'b0;
    exec_start = '0;
    for (int c = 0; c < NumChains; c++) begin
      if (rec_q.chain == ChainIdWidth'(c)) begin
        tap = capture_slot_tap[c];
        dac_valid = capture_slot_dac_valid[c];
        dac_ahead = capture_slot_dac_ahead[c];
        chain_enabled = capture_slot_chain_enable[c];
        exec_valid = capture_slot_exec[c].valid;
        exec_start = capture_slot_exec[c].start;
      end
    end
  end

  assign obs_own_chain = capture_slot_obs.valid && (capture_slot_obs.chain == rec_q.chain);

  // Next command, first half of the signed difference start - trigger
  assign next_low_diff = {1'b0, exec_start[SampleLowWidth-1:0]} -
      {1'b0, trigger_q[SampleLowWidth-1:0]};

  // A slot allocated in this clock still holds its old trigger, so its compare is dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_s2_q <= 1'b0;
    end else begin
      next_valid_s2_q <= exec_valid && busy && !capture_slot_alloc;
    end
  end

  always_ff @(posedge clk) begin
    if (exec_valid) begin
      next_borrow_s2_q <= next_low_diff[SampleLowWidth];
      next_low_inside_s2_q <= next_low_diff[SampleLowWidth-1:0] < WindowSamples;
      next_start_high_s2_q <= exec_start[SampleNumWidth-1:SampleLowWidth];
    end
  end

  // Second half: the start lies before the end of the reference window
  assign next_high_diff = next_start_high_s2_q - trigger_q[SampleNumWidth-1:SampleLowWidth] -
      SampleHighWidth'(next_borrow_s2_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_hit_s3_q <= 1'b0;
    end else begin
      next_hit_s3_q <= next_valid_s2_q && busy && !capture_slot_alloc &&
          (next_high_diff[SampleHighWidth-1] || ((next_high_diff == '0) && next_low_inside_s2_q));
    end
  end

  assign next_command = next_hit_s3_q && busy;

  // Tap trigger, compared one stage ahead of the slot. In the allocation clock the slot still
  // holds its old chain and trigger, so the incoming ones are compared instead.
  always_comb begin
    tap_ahead = '0;
    for (int c = 0; c < NumChains; c++) begin
      if ((capture_slot_alloc ? capture_slot_alloc_rec.chain : rec_q.chain) == ChainIdWidth'(c))
      begin
        tap_ahead = capture_slot_tap_ahead[c];
      end
    end
    trigger_ahead = capture_slot_alloc ? capture_slot_alloc_trigger : trigger_q;
  end

  // DAC trigger, compared the same way. It only counts while the slot waits for it, which
  // starts at least a clock after any allocation, so the held chain and trigger are used.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_hit_q <= 1'b0;
      dac_hit_q <= 1'b0;
    end else begin
      trigger_hit_q <= tap_ahead.valid && (tap_ahead.number == trigger_ahead);
      dac_hit_q <= dac_ahead.valid && (dac_ahead.number == trigger_q);
    end
  end

  // Reference window
  assign trigger = (state_q == CapArmed) && trigger_hit_q;
  assign ref_take = trigger || (ref_active_q && tap.valid);
  assign ref_missing = ref_active_q && !tap.valid;
  assign ref_index = trigger ? '0 : ref_count_q;

  // DAC window, opening on the handshake of the trigger beat
  assign dac_trigger = dac_wait_q && dac_hit_q;
  assign dac_step = dac_trigger || (dac_active_q && dac_valid);
  assign dac_miss = dac_active_q && !dac_valid;
  assign dac_index = dac_trigger ? '0 : dac_count_q;

  // Observation window, opening CAP_DELAY clocks after the DAC window
  assign obs_open = (dac_trigger && (delay_q == '0)) || (obs_wait_q && (obs_wait_count_q == '0));
  assign obs_take = obs_open || obs_active_q;
  assign obs_missing = obs_take && !obs_own_chain;
  assign port_change = obs_active_q && (capture_slot_obs.port != rec_q.port);
  assign obs_saturated = obs_take && capture_slot_obs.saturated;
  assign obs_index = obs_open ? '0 : obs_count_q;

  // A watchdog value of zero never expires
  assign watchdog_expired = busy && (watchdog_q == WatchdogWidth'(1));

  // Reject reason by priority
  always_comb begin
    reject_reason = RejectNone;
    if (next_command) begin
      reject_reason = RejectNextCommand;
    end else if (ref_missing || (busy && !chain_enabled)) begin
      reject_reason = RejectRefMissing;
    end else if (obs_missing) begin
      reject_reason = RejectObsMissing;
    end else if (port_change) begin
      reject_reason = RejectPortChange;
    end else if (obs_saturated) begin
      reject_reason = RejectSaturation;
    end else if (watchdog_expired) begin
      reject_reason = RejectWatchdog;
    end else if (dac_miss) begin
      reject_reason = RejectDacMiss;
    end
  end

  assign reject = busy && (reject_reason != RejectNone);
  // The windows stop in the deciding clock, so an IDLE slot never opens one
  assign progress_clear = capture_slot_alloc || !busy || reject;

  assign complete = (state_q == CapFilling) && ref_done_q && obs_done_q && !dac_wait_q &&
      !dac_active_q && !reject;

  // Slot state. A reject and a new allocation can meet on one clock, and both count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_reason_q <= RejectNone;
    end else if (reject) begin
      last_reason_q <= reject_reason;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CapIdle;
    end else if (capture_slot_alloc) begin
      state_q <= CapArmed;
    end else if (reject) begin
      state_q <= CapIdle;
    end else if (trigger) begin
      state_q <= CapFilling;
    end else if (complete) begin
      state_q <= CapComplete;
    end else if ((state_q == CapComplete) && capture_slot_release) begin
      state_q <= CapIdle;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_q <= '0;
      trigger_q <= '0;
      delay_q <= '0;
    end else if (capture_slot_alloc) begin
      rec_q <= capture_slot_alloc_rec;
      trigger_q <= capture_slot_alloc_trigger;
      delay_q <= capture_slot_alloc_delay;
    end else if (obs_open) begin
      rec_q.port <= capture_slot_obs.port;
    end
  end

  // Watchdog
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watchdog_q <= '0;
    end else if (capture_slot_alloc) begin
      watchdog_q <= capture_slot_alloc_watchdog;
    end else if (busy && (watchdog_q != '0)) begin
      watchdog_q <= watchdog_q - WatchdogWidth'(1);
    end
  end

  // Reference progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_active_q <= 1'b0;
      ref_count_q  <= '0;
      tx_write_q   <= 1'b0;
      ref_done_q   <= 1'b0;
    end else if (progress_clear) begin
      ref_active_q <= 1'b0;
      ref_count_q  <= '0;
      tx_write_q   <= 1'b0;
      ref_done_q   <= 1'b0;
    end else begin
      tx_write_q <= ref_take && (ref_index[TxWordPosWidth-1:0] == TxLastPos);
      if (ref_take) begin
        ref_active_q <= (ref_index != LastBeat);
        ref_count_q  <= ref_index + BeatCountWidth'(1);
      end
      if (tx_ram_write && (tx_addr_q == TxLastWord)) begin
        ref_done_q <= 1'b1;
      end
    end
  end

  // DAC progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dac_wait_q   <= 1'b0;
      dac_active_q <= 1'b0;
      dac_count_q  <= '0;
    end else if (progress_clear) begin
      dac_wait_q   <= 1'b0;
      dac_active_q <= 1'b0;
      dac_count_q  <= '0;
    end else begin
      if (trigger) begin
        dac_wait_q <= 1'b1;
      end else if (dac_trigger) begin
        dac_wait_q <= 1'b0;
      end
      if (dac_step) begin
        dac_active_q <= (dac_index != LastBeat);
        dac_count_q  <= dac_index + BeatCountWidth'(1);
      end
    end
  end

  // Observation progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obs_wait_q <= 1'b0;
      obs_wait_count_q <= '0;
      obs_active_q <= 1'b0;
      obs_count_q <= '0;
      obs_write_q <= 1'b0;
      obs_done_q <= 1'b0;
    end else if (progress_clear) begin
      obs_wait_q <= 1'b0;
      obs_wait_count_q <= '0;
      obs_active_q <= 1'b0;
      obs_count_q <= '0;
      obs_write_q <= 1'b0;
      obs_done_q <= 1'b0;
    end else begin
      if (dac_trigger && (delay_q != '0)) begin
        obs_wait_q <= 1'b1;
        obs_wait_count_q <= delay_q - DelayWidth'(1);
      end else if (obs_open) begin
        obs_wait_q <= 1'b0;
      end else if (obs_wait_q) begin
        obs_wait_count_q <= obs_wait_count_q - DelayWidth'(1);
      end
      obs_write_q <= obs_take && (obs_index[ObsWordPosWidth-1:0] == ObsLastPos);
      if (obs_take) begin
        obs_active_q <= (obs_index != LastBeat);
        obs_count_q  <= obs_index + BeatCountWidth'(1);
      end
      if (obs_ram_write && (obs_addr_q == ObsLastWord)) begin
        obs_done_q <= 1'b1;
      end
    end
  end

  // Transmit samples, x in the low and u in the high word of each
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      tx_beat[l*TxSampleWidth+:TxSampleWidth] = {tap.u[l], tap.x[l]};
    end
  end

  // Word collect. A read answer lands in the same register, which is free because a slot is
  // read only while it is neither armed nor filling.
  always_ff @(posedge clk) begin
    if (tx_read_pending_q) begin
      tx_word_q <= tx_rdata;
    end else if (ref_take) begin
      tx_word_q[ref_index[TxWordPosWidth-1:0]*TxBeatWidth+:TxBeatWidth] <= tx_beat;
    end
    if (ref_take && (ref_index[TxWordPosWidth-1:0] == TxLastPos)) begin
      tx_addr_q <= ref_index[BeatCountWidth-1:TxWordPosWidth];
    end
  end

  always_ff @(posedge clk) begin
    if (obs_read_pending_q) begin
      obs_word_q <= obs_rdata;
    end else if (obs_take) begin
      obs_word_q[obs_index[ObsWordPosWidth-1:0]*ObsBeatWidth+:ObsBeatWidth] <=
          capture_slot_obs.data;
    end
    if (obs_take && (obs_index[ObsWordPosWidth-1:0] == ObsLastPos)) begin
      obs_addr_q <= obs_index[BeatCountWidth-1:ObsWordPosWidth];
    end
  end

  // Buffers
  assign tx_ram_write = tx_write_q && (state_q == CapFilling);
  assign obs_ram_write = obs_write_q && (state_q == CapFilling);
  assign tx_ram_read = capture_slot_read && (capture_slot_read_buffer == CapBufTx);
  assign obs_ram_read = capture_slot_read && (capture_slot_read_buffer == CapBufObs);
  assign unused_read_word = ^capture_slot_read_word[CapReadAddrWidth-1:ObsAddrWidth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_read_pending_q  <= 1'b0;
      obs_read_pending_q <= 1'b0;
    end else begin
      tx_read_pending_q  <= tx_ram_read && !tx_ram_write;
      obs_read_pending_q <= obs_ram_read && !obs_ram_write;
    end
  end

  lbg_ram_1rw #(
      .Depth(TxBufferWords),
      .Width(WordWidth)
  ) u_tx_ram (
      .clk  (clk),
      .en   (tx_ram_write || tx_ram_read),
      .write(tx_ram_write),
      .addr (tx_ram_write ? tx_addr_q : capture_slot_read_word[TxAddrWidth-1:0]),
      .wdata(tx_word_q),
      .rdata(tx_rdata)
  );

  lbg_ram_1rw #(
      .Depth(ObsBufferWords),
      .Width(WordWidth)
  ) u_obs_ram (
      .clk  (clk),
      .en   (obs_ram_write || obs_ram_read),
      .write(obs_ram_write),
      .addr (obs_ram_write ? obs_addr_q : capture_slot_read_word[ObsAddrWidth-1:0]),
      .wdata(obs_word_q),
      .rdata(obs_rdata)
  );

  // Outputs
  assign slot_capture_tx_word = tx_word_q;
  assign slot_capture_obs_word = obs_word_q;
  assign slot_capture_state = state_q;
  assign slot_capture_rec = rec_q;
  assign slot_capture_trigger = trigger_q;
  assign slot_capture_last_reason = last_reason_q;
  assign slot_capture_reject = reject;
  assign slot_capture_next_reject = next_command;
  assign slot_capture_reject_reason = reject_reason;
  assign slot_capture_complete = complete;

endmodule
