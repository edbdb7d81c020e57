// Capture engine shared by the chains
//
// A command executed with the capture flag gets the lowest free of the two capture slots, which
// then records x and u of its chain's tap from the trigger sample on, and the observation stream
// from the coarse loop delay after the DAC took the trigger beat. The observation waits in a
// short delay line until the DAC record of the same clock has been compared. Completed captures
// wait in a queue for the adaptation engine and stay readable until the engine or firmware
// releases them. The register window, both buffer readers and the counters are in
// lbg_capture_regs.
module lbg_capture
  import lbg_pkg::*;
  import lbg_capture_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Chains
    input lbg_tap_t      [NumChains-1:0]       chain_capture_tap,
    input lbg_dac_tap_t  [NumChains-1:0]       chain_capture_dac,
    input lbg_cmd_exec_t [NumChains-1:0]       chain_capture_exec,
    input logic          [NumChains-1:0]       regs_capture_chain_enable,
    input logic          [NumChains-1:0][15:0] regs_capture_settle,
    input logic          [NumChains-1:0][15:0] regs_capture_delay,

    // Observation stream
    input logic                             s_axis_obs_tvalid,
    input logic          [    32*Lanes-1:0] s_axis_obs_tdata,
    input logic          [ChainIdWidth-1:0] s_axis_obs_tid,
    input lbg_obs_user_t                    s_axis_obs_tuser,

    // Register bank
    input  lbg_win_req_t       regs_capture_win_req,
    output lbg_win_rsp_t       capture_regs_win_rsp,
    output lbg_capture_event_t capture_regs_event,

    // Adaptation engine
    output lbg_capture_head_t                                  capture_adapt_head,
    input  logic                                               adapt_capture_head_ready,
    input  logic              [CaptureSlots-1:0]               adapt_capture_release,
    input  logic              [CaptureSlots-1:0]               adapt_capture_busy,
    input  logic              [   NumChains-1:0][NumBeams-1:0] adapt_capture_decline,
    input  lbg_cap_rd_req_t                                    adapt_capture_rd_req,
    output logic                                               capture_adapt_rd_ready,
    output lbg_cap_rd_rsp_t                                    capture_adapt_rd_rsp
);

  localparam int unsigned SampleLowWidth = SampleNumWidth / 2;
  localparam int unsigned SampleHighWidth = SampleNumWidth - SampleLowWidth;
  localparam logic [SampleLowWidth-1:0] LaneRound = SampleLowWidth'(Lanes - 1);
  localparam logic [SampleLowWidth-1:0] LaneMask = ~LaneRound;
  localparam logic [SampleWidth-1:0] FullScalePos = 16'h7FFF;
  localparam logic [SampleWidth-1:0] FullScaleNeg = 16'h8000;

  typedef struct packed {
    lbg_beat_t u;
    lbg_beat_t x;
  } tap_body_t;

  typedef struct packed {
    lbg_chain_id_t        chain;
    logic [PortWidth-1:0] port;
    logic                 saturated;
    lbg_beat_t            data;
  } obs_body_t;

  typedef struct packed {
    logic                  capture;
    lbg_beam_id_t          beam;
    lbg_slot_id_t          slot;
    lbg_gen_t              generation;
    lbg_sample_num_t       trigger;
    logic [DelayWidth-1:0] delay;
  } request_t;

  // Input registers
  logic               [       NumChains-1:0]                     tap_valid_q          [TapDelay];
  tap_body_t          [       NumChains-1:0]                     tap_body_q           [TapDelay];
  lbg_sample_num_t    [       NumChains-1:0]                     tap_number_q;
  logic               [       NumChains-1:0]                     dac_valid_q          [DacDelay];
  lbg_sample_num_t    [       NumChains-1:0]                     dac_number_q;
  logic                                                          obs_valid_q          [ObsDelay];
  obs_body_t                                                     obs_body_q           [ObsDelay];
  obs_body_t                                                     obs_in;
  lbg_capture_beat_t  [       NumChains-1:0]                     slot_tap;
  lbg_capture_mark_t  [       NumChains-1:0]                     slot_tap_ahead;
  logic               [       NumChains-1:0]                     slot_dac_valid;
  lbg_capture_mark_t  [       NumChains-1:0]                     slot_dac_ahead;
  lbg_capture_obs_t                                              slot_obs;
  logic               [       NumChains-1:0]                     chain_enable_q;

  // Execution records
  logic               [       NumChains-1:0]                     exec_valid_s1_q;
  lbg_cmd_exec_t      [       NumChains-1:0]                     exec_s1_q;
  lbg_cmd_exec_t      [       NumChains-1:0]                     exec_s1;
  logic               [       NumChains-1:0][  SampleLowWidth:0] trigger_low_sum;
  logic               [       NumChains-1:0]                     exec_valid_s2_q;
  lbg_cmd_exec_t      [       NumChains-1:0]                     exec_s2_q;
  logic               [       NumChains-1:0][SampleLowWidth-1:0] trigger_low_s2_q;
  logic               [       NumChains-1:0]                     trigger_carry_s2_q;
  logic               [       NumChains-1:0][    DelayWidth-1:0] delay_s2_q;
  lbg_sample_num_t    [       NumChains-1:0]                     trigger_s2;
  logic               [       NumChains-1:0]                     exec_valid_s3_q;
  request_t           [       NumChains-1:0]                     request_s3_q;

  // Allocation
  logic               [       NumChains-1:0]                     request;
  logic               [       NumChains-1:0]                     decline;
  logic               [    CaptureSlots-1:0]                     slot_free;
  logic               [    CaptureSlots-1:0]                     alloc;
  lbg_chain_id_t      [    CaptureSlots-1:0]                     alloc_chain;
  logic               [    CaptureSlots-1:0]                     alloc_q;
  lbg_chain_id_t      [    CaptureSlots-1:0]                     alloc_chain_q;
  lbg_capture_rec_t   [    CaptureSlots-1:0]                     alloc_rec;
  lbg_sample_num_t    [    CaptureSlots-1:0]                     alloc_trigger;
  logic               [    CaptureSlots-1:0][    DelayWidth-1:0] alloc_delay;
  logic               [   WatchdogWidth-1:0]                     cfg_core_watchdog;

  // Slots
  lbg_capture_state_e [    CaptureSlots-1:0]                     slot_state;
  lbg_capture_rec_t   [    CaptureSlots-1:0]                     slot_rec;
  lbg_sample_num_t    [    CaptureSlots-1:0]                     slot_trigger;
  lbg_reject_reason_e [    CaptureSlots-1:0]                     slot_last_reason;
  logic               [    CaptureSlots-1:0]                     slot_reject;
  logic               [    CaptureSlots-1:0]                     slot_next_reject;
  lbg_reject_reason_e [    CaptureSlots-1:0]                     slot_reject_reason;
  logic               [    CaptureSlots-1:0]                     slot_complete;
  logic               [    CaptureSlots-1:0][     WordWidth-1:0] slot_tx_word;
  logic               [    CaptureSlots-1:0][     WordWidth-1:0] slot_obs_word;
  logic               [    CaptureSlots-1:0]                     cfg_slot_read;
  lbg_cap_buf_e                                                  cfg_slot_read_buffer;
  logic               [CapReadAddrWidth-1:0]                     cfg_slot_read_word;
  logic               [    CaptureSlots-1:0]                     cfg_core_release;
  logic               [    CaptureSlots-1:0]                     slot_release;

  // Completion queue
  logic               [    CaptureSlots-1:0]                     queued_q;
  logic                                                          older_q;
  logic                                                          head_slot;
  logic                                                          head_pop;
  logic               [    CaptureSlots-1:0]                     queued_next;
  logic               [    CaptureSlots-1:0]                     head_taken;

  // Observation input flags
  always_comb begin
    obs_in.chain = s_axis_obs_tid;
    obs_in.port = s_axis_obs_tuser.port;
    obs_in.data = s_axis_obs_tdata;
    obs_in.saturated = s_axis_obs_tuser.over_range;
    for (int l = 0; l < Lanes; l++) begin
      if (obs_in.data[l].i == FullScalePos || obs_in.data[l].i == FullScaleNeg ||
          obs_in.data[l].q == FullScalePos || obs_in.data[l].q == FullScaleNeg) begin
        obs_in.saturated = 1'b1;
      end
    end
  end

  // Input registers. The tap keeps its number only at the first register, where the trigger is
  // compared, and the DAC record is only a number and a valid.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < TapDelay; k++) begin
        tap_valid_q[k] <= '0;
      end
      for (int k = 0; k < DacDelay; k++) begin
        dac_valid_q[k] <= '0;
      end
      for (int k = 0; k < ObsDelay; k++) begin
        obs_valid_q[k] <= 1'b0;
      end
      chain_enable_q <= '0;
    end else begin
      for (int c = 0; c < NumChains; c++) begin
        tap_valid_q[0][c] <= chain_capture_tap[c].valid;
        dac_valid_q[0][c] <= chain_capture_dac[c].valid;
      end
      obs_valid_q[0] <= s_axis_obs_tvalid;
      for (int k = 1; k < TapDelay; k++) begin
        tap_valid_q[k] <= tap_valid_q[k-1];
      end
      for (int k = 1; k < DacDelay; k++) begin
        dac_valid_q[k] <= dac_valid_q[k-1];
      end
      for (int k = 1; k < ObsDelay; k++) begin
        obs_valid_q[k] <= obs_valid_q[k-1];
      end
      chain_enable_q <= regs_capture_chain_enable;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumChains; c++) begin
      if (chain_capture_tap[c].valid) begin
        tap_number_q[c]  <= chain_capture_tap[c].number;
        tap_body_q[0][c] <= '{u: chain_capture_tap[c].u, x: chain_capture_tap[c].x};
      end
      for (int k = 1; k < TapDelay; k++) begin
        if (tap_valid_q[k-1][c]) begin
          tap_body_q[k][c] <= tap_body_q[k-1][c];
        end
      end
      if (chain_capture_dac[c].valid) begin
        dac_number_q[c] <= chain_capture_dac[c].number;
      end
    end
    if (s_axis_obs_tvalid) begin
      obs_body_q[0] <= obs_in;
    end
    for (int k = 1; k < ObsDelay; k++) begin
      if (obs_valid_q[k-1]) begin
        obs_body_q[k] <= obs_body_q[k-1];
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumChains; c++) begin
      slot_tap[c].valid = tap_valid_q[TapDelay-1][c];
      slot_tap[c].u = tap_body_q[TapDelay-1][c].u;
      slot_tap[c].x = tap_body_q[TapDelay-1][c].x;
      slot_tap_ahead[c].valid = tap_valid_q[TapDelay-2][c];
      slot_tap_ahead[c].number = tap_number_q[c];
      slot_dac_valid[c] = dac_valid_q[DacDelay-1][c];
      slot_dac_ahead[c].valid = dac_valid_q[DacDelay-2][c];
      slot_dac_ahead[c].number = dac_number_q[c];
    end
    slot_obs.valid = obs_valid_q[ObsDelay-1];
    slot_obs.chain = obs_body_q[ObsDelay-1].chain;
    slot_obs.port = obs_body_q[ObsDelay-1].port;
    slot_obs.saturated = obs_body_q[ObsDelay-1].saturated;
    slot_obs.data = obs_body_q[ObsDelay-1].data;
  end

  // Execution records, stage 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_valid_s1_q <= '0;
    end else begin
      for (int c = 0; c < NumChains; c++) begin
        exec_valid_s1_q[c] <= chain_capture_exec[c].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumChains; c++) begin
      if (chain_capture_exec[c].valid) begin
        exec_s1_q[c] <= chain_capture_exec[c];
      end
    end
  end

  // Trigger, low half: start + CAP_SETTLE rounded up to a whole beat
  always_comb begin
    for (int c = 0; c < NumChains; c++) begin
      exec_s1[c] = exec_s1_q[c];
      exec_s1[c].valid = exec_valid_s1_q[c];
      trigger_low_sum[c] = {1'b0, exec_s1_q[c].start[SampleLowWidth-1:0]} +
          (SampleLowWidth + 1)'(regs_capture_settle[c]) + (SampleLowWidth + 1)'(LaneRound);
    end
  end

  // Execution records, stage 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_valid_s2_q <= '0;
    end else begin
      exec_valid_s2_q <= exec_valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumChains; c++) begin
      if (exec_valid_s1_q[c]) begin
        exec_s2_q[c] <= exec_s1_q[c];
        trigger_low_s2_q[c] <= trigger_low_sum[c][SampleLowWidth-1:0] & LaneMask;
        trigger_carry_s2_q[c] <= trigger_low_sum[c][SampleLowWidth];
        delay_s2_q[c] <= regs_capture_delay[c];
      end
    end
  end

  // Trigger, high half
  always_comb begin
    for (int c = 0; c < NumChains; c++) begin
      trigger_s2[c] = {
        exec_s2_q[c].start[SampleNumWidth-1:SampleLowWidth] +
            SampleHighWidth'(trigger_carry_s2_q[c]),
        trigger_low_s2_q[c]
      };
    end
  end

  // Execution records, stage 3, with the trigger complete. This is the clock the next-command
  // compare of the slots reaches its flop, so a slot that a next command rejects is free here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_valid_s3_q <= '0;
    end else begin
      exec_valid_s3_q <= exec_valid_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumChains; c++) begin
      if (exec_valid_s2_q[c]) begin
        request_s3_q[c] <= '{
            capture: exec_s2_q[c].capture,
            beam: exec_s2_q[c].beam,
            slot: exec_s2_q[c].slot,
            generation: exec_s2_q[c].generation,
            trigger: trigger_s2[c],
            delay: delay_s2_q[c]
        };
      end
    end
  end

  // Requests. A TX-off command has no dwell to capture, so its flag is declined.
  always_comb begin
    for (int c = 0; c < NumChains; c++) begin
      request[c] = exec_valid_s3_q[c] && request_s3_q[c].capture && regs_capture_chain_enable[c] &&
          (request_s3_q[c].beam != BeamTxOff);
      for (int b = 0; b < NumBeams; b++) begin
        if (request_s3_q[c].beam == BeamIdWidth'(b) && adapt_capture_decline[c][b]) begin
          request[c] = 1'b0;
        end
      end
    end
  end

  // Only registered state frees a slot. A slot that its next command rejects or that is
  // released in this clock can be allocated in the same clock.
  always_comb begin
    for (int s = 0; s < CaptureSlots; s++) begin
      slot_free[s] = !alloc_q[s] && ((slot_state[s] == CapIdle) || slot_next_reject[s] ||
          ((slot_state[s] == CapComplete) && slot_release[s]));
    end
  end

  // Lowest free slot to the lowest requesting chain
  always_comb begin
    logic [CaptureSlots-1:0] free;
    logic granted;
    free = slot_free;
    alloc = '0;
    alloc_chain = '0;
    decline = '0;
    for (int c = 0; c < NumChains; c++) begin
      granted = 1'b0;
      for (int s = 0; s < CaptureSlots; s++) begin
        if (request[c] && !granted && free[s]) begin
          granted = 1'b1;
          free[s] = 1'b0;
          alloc[s] = 1'b1;
          alloc_chain[s] = ChainIdWidth'(c);
        end
      end
      decline[c] = exec_valid_s3_q[c] && request_s3_q[c].capture && !granted;
    end
  end

  // Registered grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= '0;
      alloc_chain_q <= '0;
    end else begin
      alloc_q <= alloc;
      for (int s = 0; s < CaptureSlots; s++) begin
        if (alloc[s]) begin
          alloc_chain_q[s] <= alloc_chain[s];
        end
      end
    end
  end

  // The slot loads the granted request one clock after the grant. The stage-3 registers still
  // hold it then, because records of one chain are at least 4 clocks apart.
  always_comb begin
    alloc_rec = '0;
    alloc_trigger = '0;
    alloc_delay = '0;
    for (int s = 0; s < CaptureSlots; s++) begin
      for (int c = 0; c < NumChains; c++) begin
        if (alloc_chain_q[s] == ChainIdWidth'(c)) begin
          alloc_rec[s].chain = ChainIdWidth'(c);
          alloc_rec[s].beam = request_s3_q[c].beam;
          alloc_rec[s].beam_slot = request_s3_q[c].slot;
          alloc_rec[s].generation = request_s3_q[c].generation;
          alloc_trigger[s] = request_s3_q[c].trigger;
          alloc_delay[s] = request_s3_q[c].delay;
        end
      end
    end
  end

  // Slots
  for (genvar s = 0; s < CaptureSlots; s++) begin : g_slot
    lbg_capture_slot u_slot (
        .clk                        (clk),
        .rst_n                      (rst_n),
        .capture_slot_tap           (slot_tap),
        .capture_slot_tap_ahead     (slot_tap_ahead),
        .capture_slot_dac_valid     (slot_dac_valid),
        .capture_slot_dac_ahead     (slot_dac_ahead),
        .capture_slot_obs           (slot_obs),
        .capture_slot_chain_enable  (chain_enable_q),
        .capture_slot_exec          (exec_s1),
        .capture_slot_alloc         (alloc_q[s]),
        .capture_slot_alloc_rec     (alloc_rec[s]),
        .capture_slot_alloc_trigger (alloc_trigger[s]),
        .capture_slot_alloc_delay   (alloc_delay[s]),
        .capture_slot_alloc_watchdog(cfg_core_watchdog),
        .capture_slot_release       (slot_release[s]),
        .capture_slot_read          (cfg_slot_read[s]),
        .capture_slot_read_buffer   (cfg_slot_read_buffer),
        .capture_slot_read_word     (cfg_slot_read_word),
        .slot_capture_tx_word       (slot_tx_word[s]),
        .slot_capture_obs_word      (slot_obs_word[s]),
        .slot_capture_state         (slot_state[s]),
        .slot_capture_rec           (slot_rec[s]),
        .slot_capture_trigger       (slot_trigger[s]),
        .slot_capture_last_reason   (slot_last_reason[s]),
        .slot_capture_reject        (slot_reject[s]),
        .slot_capture_next_reject   (slot_next_reject[s]),
        .slot_capture_reject_reason (slot_reject_reason[s]),
        .slot_capture_complete      (slot_complete[s])
    );
  end

  // A firmware release of a slot the engine is measuring is dropped. The engine's busy bit rises
  // only after its take, so a release of the head in the take clock is dropped as well.
  always_comb begin
    head_taken = '0;
    head_taken[head_slot] = head_pop;
  end

  assign slot_release = (cfg_core_release & ~adapt_capture_busy & ~head_taken)
      | adapt_capture_release;

  // Completion queue, two entries in completion order, lower slot first on a tie
  assign head_slot = (queued_q[0] && queued_q[1]) ? older_q : queued_q[1];
  assign head_pop = (queued_q != '0) && adapt_capture_head_ready;

  always_comb begin
    for (int s = 0; s < CaptureSlots; s++) begin
      queued_next[s] = queued_q[s];
      if (head_taken[s]) begin
        queued_next[s] = 1'b0;
      end
      if ((slot_state[s] == CapComplete) && slot_release[s]) begin
        queued_next[s] = 1'b0;
      end
      if (slot_complete[s]) begin
        queued_next[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
      older_q  <= 1'b0;
    end else begin
      queued_q <= queued_next;
      if (slot_complete[0] && slot_complete[1]) begin
        older_q <= 1'b0;
      end else if (slot_complete[0] && queued_next[1]) begin
        older_q <= 1'b1;
      end else if (slot_complete[1] && queued_next[0]) begin
        older_q <= 1'b0;
      end
    end
  end

  always_comb begin
    capture_adapt_head.valid = (queued_q != '0);
    capture_adapt_head.slot  = head_slot;
    capture_adapt_head.rec   = slot_rec[head_slot];
  end

  // Register window, buffer reads and counters
  lbg_capture_regs u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_capture_win_req  (regs_capture_win_req),
      .capture_regs_win_rsp  (capture_regs_win_rsp),
      .capture_regs_event    (capture_regs_event),
      .slot_cfg_state        (slot_state),
      .slot_cfg_rec          (slot_rec),
      .slot_cfg_trigger      (slot_trigger),
      .slot_cfg_last_reason  (slot_last_reason),
      .slot_cfg_reject       (slot_reject),
      .slot_cfg_reject_reason(slot_reject_reason),
      .slot_cfg_complete     (slot_complete),
      .slot_cfg_tx_word      (slot_tx_word),
      .slot_cfg_obs_word     (slot_obs_word),
      .cfg_slot_read         (cfg_slot_read),
      .cfg_slot_read_buffer  (cfg_slot_read_buffer),
      .cfg_slot_read_word    (cfg_slot_read_word),
      .core_cfg_alloc        (alloc_q),
      .core_cfg_decline      (decline),
      .core_cfg_queued       (queued_q),
      .core_cfg_head_slot    (head_slot),
      .cfg_core_watchdog     (cfg_core_watchdog),
      .cfg_core_release      (cfg_core_release),
      .adapt_capture_busy    (adapt_capture_busy),
      .adapt_capture_rd_req  (adapt_capture_rd_req),
      .capture_adapt_rd_ready(capture_adapt_rd_ready),
      .capture_adapt_rd_rsp  (capture_adapt_rd_rsp)
  );

endmodule
