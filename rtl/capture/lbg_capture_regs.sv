// Register window, buffer readout and counters of the capture engine
//
// We answer the capture part of the APB map: the watchdog, release and counter-clear words,
// the state and record of every slot, the queue and the event counters, and the buffer window
// that reads one sample of a slot's RAMs. The same RAM port serves the adaptation engine's
// reads, which are taken on every clock without a window buffer read.
module lbg_capture_regs
  import lbg_pkg::*;
  import lbg_capture_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register bank window
    input  lbg_win_req_t       regs_capture_win_req,
    output lbg_win_rsp_t       capture_regs_win_rsp,
    output lbg_capture_event_t capture_regs_event,

    // Slots
    input lbg_capture_state_e [CaptureSlots-1:0]                slot_cfg_state,
    input lbg_capture_rec_t   [CaptureSlots-1:0]                slot_cfg_rec,
    input lbg_sample_num_t    [CaptureSlots-1:0]                slot_cfg_trigger,
    input lbg_reject_reason_e [CaptureSlots-1:0]                slot_cfg_last_reason,
    input logic               [CaptureSlots-1:0]                slot_cfg_reject,
    input lbg_reject_reason_e [CaptureSlots-1:0]                slot_cfg_reject_reason,
    input logic               [CaptureSlots-1:0]                slot_cfg_complete,
    input logic               [CaptureSlots-1:0][WordWidth-1:0] slot_cfg_tx_word,
    input logic               [CaptureSlots-1:0][WordWidth-1:0] slot_cfg_obs_word,

    output logic         [    CaptureSlots-1:0] cfg_slot_read,
    output lbg_cap_buf_e                        cfg_slot_read_buffer,
    output logic         [CapReadAddrWidth-1:0] cfg_slot_read_word,

    // Allocation and completion queue
    input logic [    CaptureSlots-1:0] core_cfg_alloc,
    input logic [       NumChains-1:0] core_cfg_decline,
    input logic [    CaptureSlots-1:0] core_cfg_queued,
    input logic [CaptureSlotWidth-1:0] core_cfg_head_slot,

    output logic [WatchdogWidth-1:0] cfg_core_watchdog,
    output logic [ CaptureSlots-1:0] cfg_core_release,

    // Adaptation engine
    input  logic            [CaptureSlots-1:0] adapt_capture_busy,
    input  lbg_cap_rd_req_t                    adapt_capture_rd_req,
    output logic                               capture_adapt_rd_ready,
    output lbg_cap_rd_rsp_t                    capture_adapt_rd_rsp
);

  localparam int unsigned CounterWidth = 32;
  localparam logic [CounterWidth-1:0] CounterMax = '1;
  localparam int unsigned NumCounters = NumRejectReasons + 2;
  // Per-clock event sums: every slot can complete or be rejected, and every chain declined, in
  // one clock
  localparam int unsigned MaxEvents = (NumChains > CaptureSlots) ? NumChains : CaptureSlots;
  localparam int unsigned CountAddWidth = $clog2(MaxEvents + 1);
  localparam int unsigned ObsSampleSelWidth = $clog2(WordSamples);
  localparam int unsigned TxSampleSelWidth = $clog2(TxWordSamples);
  localparam int unsigned BufSelWidth = 2;

  // Register offsets from 0x00400, in words
  localparam int unsigned RegWordWidth = 8;
  localparam logic [RegWordWidth-1:0] RegWatchdog = 8'h00;
  localparam logic [RegWordWidth-1:0] RegRelease = 8'h01;
  localparam logic [RegWordWidth-1:0] RegCounterClear = 8'h02;
  localparam logic [RegWordWidth-1:0] RegQueue = 8'h03;
  localparam logic [RegWordWidth-1:0] RegSlotBase = 8'h04;
  localparam int unsigned SlotRegs = 4;
  localparam logic [RegWordWidth-1:0] RegCounterBase = 8'h10;

  // Address decode. Buffer b of a slot is 0 x, 1 u or 2 observation, and 3 is a hole.
  localparam logic [9:0] RegBlock = 10'h001;
  localparam logic [1:0] BufBlock = 2'b10;
  localparam int unsigned BufSlotBit = 17;
  localparam int unsigned BufSelLsb = 15;
  localparam int unsigned SampleLsb = 2;
  localparam int unsigned TxWordLsb = SampleLsb + TxSampleSelWidth;
  localparam int unsigned ObsWordLsb = SampleLsb + ObsSampleSelWidth;
  localparam logic [BufSelWidth-1:0] BufU = 2'd1;
  localparam logic [BufSelWidth-1:0] BufObs = 2'd2;

  // Window
  logic               [     CaptureSlots-1:0]                    slot_read;
  logic                                                          req_reg;
  logic                                                          req_buf;
  logic                                                          req_aligned;
  logic               [     RegWordWidth-1:0]                    req_word;
  logic                                                          req_slot;
  logic               [      BufSelWidth-1:0]                    req_buf_sel;
  lbg_cap_buf_e                                                  req_buffer;
  logic               [ CapReadAddrWidth-1:0]                    req_buf_word;
  logic                                                          req_buf_ok;
  logic                                                          reg_known;
  logic                                                          reg_writable;
  logic               [     ApbDataWidth-1:0]                    reg_rdata;
  logic               [    WatchdogWidth-1:0]                    watchdog_q;
  logic               [     CaptureSlots-1:0]                    release_q;
  logic                                                          counter_clear_q;
  logic                                                          buf_read_s1_q;
  logic                                                          buf_read_s2_q;
  logic                                                          buf_slot_s1_q;
  logic                                                          buf_slot_s2_q;
  logic               [      BufSelWidth-1:0]                    buf_sel_s1_q;
  logic               [      BufSelWidth-1:0]                    buf_sel_s2_q;
  logic               [ObsSampleSelWidth-1:0]                    buf_sample_s1_q;
  logic               [ObsSampleSelWidth-1:0]                    buf_sample_s2_q;
  logic               [        WordWidth-1:0]                    buf_word;
  logic               [     ApbDataWidth-1:0]                    buf_rdata;
  lbg_win_rsp_t                                                  rsp_q;

  // Read port of the adaptation engine
  logic                                                          engine_take;
  logic               [     CaptureSlots-1:0]                    engine_read;
  logic                                                          engine_s1_q;
  logic                                                          engine_s2_q;
  logic                                                          engine_data_s1_q;
  logic                                                          engine_data_s2_q;
  logic                                                          engine_slot_s1_q;
  logic                                                          engine_slot_s2_q;
  lbg_cap_buf_e                                                  engine_buffer_s1_q;
  lbg_cap_buf_e                                                  engine_buffer_s2_q;
  logic                                                          engine_rsp_valid_q;
  logic               [        WordWidth-1:0]                    engine_rsp_data_q;

  // Events and counters
  logic               [    CountAddWidth-1:0]                    complete_add;
  logic               [    CountAddWidth-1:0]                    decline_add;
  logic               [ NumRejectReasons-1:0][CountAddWidth-1:0] reject_add;
  logic               [      NumCounters-1:0][CountAddWidth-1:0] counter_add;
  logic               [      NumCounters-1:0][CountAddWidth-1:0] counter_add_q;
  logic               [      NumCounters-1:0][   CounterWidth:0] counter_sum;
  logic               [      NumCounters-1:0][ CounterWidth-1:0] counter_q;
  lbg_capture_event_t                                            event_q;

  // Window decode
  assign req_reg = regs_capture_win_req.addr[ApbAddrWidth-1:10] == RegBlock;
  assign req_buf = regs_capture_win_req.addr[ApbAddrWidth-1:BufSlotBit+1] == BufBlock;
  assign req_aligned = regs_capture_win_req.addr[1:0] == 2'b00;
  assign req_word = regs_capture_win_req.addr[RegWordWidth+1:2];
  assign req_slot = regs_capture_win_req.addr[BufSlotBit];
  assign req_buf_sel = regs_capture_win_req.addr[BufSelLsb+:BufSelWidth];
  assign req_buffer = (req_buf_sel == BufObs) ? CapBufObs : CapBufTx;
  assign req_buf_word = (req_buf_sel == BufObs) ?
      CapReadAddrWidth'(regs_capture_win_req.addr[BufSelLsb-1:ObsWordLsb]) :
      regs_capture_win_req.addr[BufSelLsb-1:TxWordLsb];

  // A buffer read needs its slot neither armed nor filling, nor loaded in this clock
  assign req_buf_ok = req_buf && req_aligned && !regs_capture_win_req.write &&
      (req_buf_sel != 2'd3) &&
      ((slot_cfg_state[req_slot] == CapIdle) || (slot_cfg_state[req_slot] == CapComplete)) &&
      !core_cfg_alloc[req_slot];

  always_comb begin
    for (int s = 0; s < CaptureSlots; s++) begin
      slot_read[s] = regs_capture_win_req.valid && req_buf_ok && (req_slot == CaptureSlotWidth'(s));
    end
  end

  // Engine reads, taken on any clock without a window read. A slot that is not COMPLETE is not
  // read, and its answer is zero.
  assign capture_adapt_rd_ready = (slot_read == '0);
  assign engine_take = adapt_capture_rd_req.valid && capture_adapt_rd_ready;

  always_comb begin
    for (int s = 0; s < CaptureSlots; s++) begin
      engine_read[s] = engine_take && (adapt_capture_rd_req.slot == CaptureSlotWidth'(s)) &&
          (slot_cfg_state[s] == CapComplete);
    end
  end

  // RAM requests of the two readers, which never meet on one clock
  always_comb begin
    cfg_slot_read = slot_read | engine_read;
    if (slot_read != '0) begin
      cfg_slot_read_buffer = req_buffer;
      cfg_slot_read_word   = req_buf_word;
    end else begin
      cfg_slot_read_buffer = adapt_capture_rd_req.buffer;
      cfg_slot_read_word   = adapt_capture_rd_req.addr;
    end
  end

  // Register read mux
  always_comb begin
    reg_known = 1'b1;
    reg_writable = 1'b0;
    reg_rdata = '0;
    if (req_word == RegWatchdog) begin
      reg_writable = 1'b1;
      reg_rdata = watchdog_q;
    end else if (req_word == RegRelease || req_word == RegCounterClear) begin
      reg_writable = 1'b1;
    end else if (req_word == RegQueue) begin
      reg_rdata[1:0] = core_cfg_queued;
      reg_rdata[4]   = (core_cfg_queued != '0);
      reg_rdata[5]   = core_cfg_head_slot;
    end else if (req_word >= RegSlotBase &&
                 req_word < RegSlotBase + RegWordWidth'(CaptureSlots * SlotRegs)) begin
      for (int s = 0; s < CaptureSlots; s++) begin
        if (req_word == RegSlotBase + RegWordWidth'(s * SlotRegs)) begin
          reg_rdata[1:0] = slot_cfg_state[s];
          reg_rdata[6:4] = slot_cfg_last_reason[s];
          reg_rdata[8]   = core_cfg_queued[s];
          reg_rdata[9]   = adapt_capture_busy[s];
        end else if (req_word == RegSlotBase + RegWordWidth'(s * SlotRegs + 1)) begin
          reg_rdata[1:0]   = slot_cfg_rec[s].chain;
          reg_rdata[3:2]   = slot_cfg_rec[s].port;
          reg_rdata[8:4]   = slot_cfg_rec[s].beam;
          reg_rdata[16:12] = slot_cfg_rec[s].beam_slot;
          reg_rdata[31:24] = slot_cfg_rec[s].generation;
        end else if (req_word == RegSlotBase + RegWordWidth'(s * SlotRegs + 2)) begin
          reg_rdata = slot_cfg_trigger[s][31:0];
        end else if (req_word == RegSlotBase + RegWordWidth'(s * SlotRegs + 3)) begin
          reg_rdata[SampleNumWidth-33:0] = slot_cfg_trigger[s][SampleNumWidth-1:32];
        end
      end
    end else if (req_word >= RegCounterBase && req_word < RegCounterBase + RegWordWidth'(NumCounters)) begin
      for (int n = 0; n < NumCounters; n++) begin
        if (req_word == RegCounterBase + RegWordWidth'(n)) begin
          reg_rdata = counter_q[n];
        end
      end
    end else begin
      reg_known = 1'b0;
    end
  end

  // Register writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watchdog_q <= WatchdogReset;
      release_q <= '0;
      counter_clear_q <= 1'b0;
    end else begin
      release_q <= '0;
      counter_clear_q <= 1'b0;
      if (regs_capture_win_req.valid && regs_capture_win_req.write && req_reg && req_aligned) begin
        if (req_word == RegWatchdog) begin
          watchdog_q <= regs_capture_win_req.wdata;
        end
        if (req_word == RegRelease) begin
          release_q <= regs_capture_win_req.wdata[CaptureSlots-1:0];
        end
        if (req_word == RegCounterClear) begin
          counter_clear_q <= regs_capture_win_req.wdata[0];
        end
      end
    end
  end

  assign cfg_core_watchdog = watchdog_q;
  assign cfg_core_release  = release_q;

  // Window read pipeline: RAM in clock Q, collect register in Q+1, sample select in Q+2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_read_s1_q <= 1'b0;
      buf_read_s2_q <= 1'b0;
    end else begin
      buf_read_s1_q <= slot_read != '0;
      buf_read_s2_q <= buf_read_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_read != '0) begin
      buf_slot_s1_q   <= req_slot;
      buf_sel_s1_q    <= req_buf_sel;
      buf_sample_s1_q <= regs_capture_win_req.addr[SampleLsb+:ObsSampleSelWidth];
    end
    if (buf_read_s1_q) begin
      buf_slot_s2_q   <= buf_slot_s1_q;
      buf_sel_s2_q    <= buf_sel_s1_q;
      buf_sample_s2_q <= buf_sample_s1_q;
    end
  end

  // x and u sit side by side in the transmit word, four samples a word
  always_comb begin
    logic [TxSampleSelWidth-1:0] tx_sample;
    tx_sample = buf_sample_s2_q[TxSampleSelWidth-1:0];
    if (buf_sel_s2_q == BufObs) begin
      buf_word  = slot_cfg_obs_word[buf_slot_s2_q];
      buf_rdata = buf_word[buf_sample_s2_q*IqWidth+:IqWidth];
    end else begin
      buf_word  = slot_cfg_tx_word[buf_slot_s2_q];
      buf_rdata = buf_word[(2*tx_sample+((buf_sel_s2_q==BufU)?1 : 0))*IqWidth+:IqWidth];
    end
  end

  // Window answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= '0;
      if (buf_read_s2_q) begin
        rsp_q.valid <= 1'b1;
        rsp_q.rdata <= buf_rdata;
      end else if (regs_capture_win_req.valid && !(slot_read != '0)) begin
        rsp_q.valid <= 1'b1;
        if (req_reg && req_aligned && reg_known &&
            (!regs_capture_win_req.write || reg_writable)) begin
          rsp_q.rdata <= regs_capture_win_req.write ? '0 : reg_rdata;
        end else begin
          rsp_q.err <= 1'b1;
        end
      end
    end
  end

  assign capture_regs_win_rsp = rsp_q;

  // Engine read pipeline, the same three clocks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_s1_q <= 1'b0;
      engine_s2_q <= 1'b0;
      engine_rsp_valid_q <= 1'b0;
    end else begin
      engine_s1_q <= engine_take;
      engine_s2_q <= engine_s1_q;
      engine_rsp_valid_q <= engine_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_take) begin
      engine_data_s1_q   <= engine_read != '0;
      engine_slot_s1_q   <= adapt_capture_rd_req.slot;
      engine_buffer_s1_q <= adapt_capture_rd_req.buffer;
    end
    if (engine_s1_q) begin
      engine_data_s2_q   <= engine_data_s1_q;
      engine_slot_s2_q   <= engine_slot_s1_q;
      engine_buffer_s2_q <= engine_buffer_s1_q;
    end
    if (engine_s2_q) begin
      if (!engine_data_s2_q) begin
        engine_rsp_data_q <= '0;
      end else if (engine_buffer_s2_q == CapBufObs) begin
        engine_rsp_data_q <= slot_cfg_obs_word[engine_slot_s2_q];
      end else begin
        engine_rsp_data_q <= slot_cfg_tx_word[engine_slot_s2_q];
      end
    end
  end

  assign capture_adapt_rd_rsp = '{valid: engine_rsp_valid_q, data: engine_rsp_data_q};

  // The read port's latency is set by the pipeline above: RAM, collect register, response
  if (CapReadLatency != 3) begin : g_read_latency
    $error("lbg_capture: the read pipeline gives 3 clocks, not CapReadLatency");
  end

  // Events of this clock
  always_comb begin
    complete_add = '0;
    decline_add  = '0;
    reject_add   = '0;
    for (int s = 0; s < CaptureSlots; s++) begin
      complete_add += CountAddWidth'(slot_cfg_complete[s]);
      for (int r = 0; r < NumRejectReasons; r++) begin
        if (slot_cfg_reject[s] && (slot_cfg_reject_reason[s] == lbg_reject_reason_e'(r + 1))) begin
          reject_add[r] += CountAddWidth'(1);
        end
      end
    end
    for (int c = 0; c < NumChains; c++) begin
      decline_add += CountAddWidth'(core_cfg_decline[c]);
    end
    counter_add[0] = complete_add;
    counter_add[1] = decline_add;
    for (int r = 0; r < NumRejectReasons; r++) begin
      counter_add[r+2] = reject_add[r];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
      counter_add_q <= '0;
    end else begin
      event_q.complete <= slot_cfg_complete != '0;
      event_q.rejected <= slot_cfg_reject != '0;
      event_q.declined <= core_cfg_decline != '0;
      counter_add_q <= counter_add;
    end
  end

  assign capture_regs_event = event_q;

  // Saturating counters, one clock behind the events
  always_comb begin
    for (int n = 0; n < NumCounters; n++) begin
      counter_sum[n] = {1'b0, counter_q[n]} + (CounterWidth + 1)'(counter_add_q[n]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_q <= '0;
    end else begin
      for (int n = 0; n < NumCounters; n++) begin
        if (counter_clear_q) begin
          counter_q[n] <= '0;
        end else if (counter_sum[n][CounterWidth]) begin
          counter_q[n] <= CounterMax;
        end else begin
          counter_q[n] <= counter_sum[n][CounterWidth-1:0];
        end
      end
    end
  end

endmodule
