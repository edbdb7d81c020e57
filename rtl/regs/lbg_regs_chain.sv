// Configuration, status and counters of one chain in the register bank.
// Writes from the bank land in the shadow copy, and a commit strobe copies the whole shadow
// to the active copy that the chain sees. Events are registered once and then feed the
// saturating counters and the interrupt set strobes on the same clock.
module lbg_regs_chain (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         apb_slice_write_q,
    input  lbg_reg_pkg::lbg_reg_sel_e                                    apb_slice_write_sel_q,
    input  logic                       [                           31:0] apb_slice_write_data_q,
    input  logic                       [                           31:0] apb_slice_write_mask_q,
    input  logic                                                         apb_slice_commit_q,
    input  logic                                                         apb_slice_clear_q,
    input  lbg_reg_pkg::lbg_reg_sel_e                                    apb_slice_read_sel_q,
    input  logic                                                         apb_slice_sample_read,
    output logic                       [                           31:0] slice_apb_read_data,
    output logic                       [lbg_reg_pkg::IrqChainStride-1:0] slice_apb_irq_set,
    output lbg_pkg::lbg_chain_cfg_t                                      regs_chain_cfg,
    input  lbg_pkg::lbg_chain_status_t                                   chain_regs_status,
    input  lbg_pkg::lbg_chain_event_t                                    chain_regs_event
);

  import lbg_pkg::*;
  import lbg_reg_pkg::*;

  localparam int unsigned CountWidth = 32;
  localparam int unsigned IncrementWidth = 2;
  localparam int unsigned SampleHiWidth = SampleNumWidth - CountWidth;

  typedef enum logic [2:0] {
    CountSwitch,
    CountLate,
    CountInvalid,
    CountCfrDrop0,
    CountCfrDrop1,
    CountDpdSat
  } counter_e;

  localparam int unsigned NumCounters = 6;

  typedef logic [CountWidth-1:0] count_t;

  // Register views of the configuration
  function automatic logic [31:0] cfg_view(lbg_chain_cfg_t cfg, lbg_reg_sel_e sel);
    logic [31:0] view;
    view = '0;
    unique case (sel)
      SelCfrCtrl: view[CfrCtrlEnableLsb+:CfrCtrlEnableWidth] = cfg.cfr_enable;
      SelCfrThresh0: view[CfrThreshValueLsb+:CfrThreshValueWidth] = cfg.cfr_threshold[0];
      SelCfrThresh1: view[CfrThreshValueLsb+:CfrThreshValueWidth] = cfg.cfr_threshold[1];
      SelDpdCtrl: view[DpdCtrlBypassLsb+:DpdCtrlBypassWidth] = cfg.dpd_bypass;
      SelGmpXDelay: begin
        for (int b = 0; b < NumBranches; b++) begin
          view[GmpDelayLsb+b*GmpDelayStride+:GmpDelayWidth] = cfg.gmp_x_delay[b];
        end
      end
      SelGmpMagDelay: begin
        for (int b = 0; b < NumBranches; b++) begin
          view[GmpDelayLsb+b*GmpDelayStride+:GmpDelayWidth] = cfg.gmp_mag_delay[b];
        end
      end
      SelCapSettle: view[CapSettleValueLsb+:CapSettleValueWidth] = cfg.capture_settle;
      SelCapDelay: view[CapDelayValueLsb+:CapDelayValueWidth] = cfg.capture_delay;
      default: view = '0;
    endcase
    return view;
  endfunction

  function automatic lbg_chain_cfg_t cfg_load(lbg_chain_cfg_t cfg, lbg_reg_sel_e sel,
                                              logic [31:0] value);
    lbg_chain_cfg_t next;
    next = cfg;
    unique case (sel)
      SelCfrCtrl: next.cfr_enable = value[CfrCtrlEnableLsb+:CfrCtrlEnableWidth];
      SelCfrThresh0: next.cfr_threshold[0] = value[CfrThreshValueLsb+:CfrThreshValueWidth];
      SelCfrThresh1: next.cfr_threshold[1] = value[CfrThreshValueLsb+:CfrThreshValueWidth];
      SelDpdCtrl: next.dpd_bypass = value[DpdCtrlBypassLsb];
      SelGmpXDelay: begin
        for (int b = 0; b < NumBranches; b++) begin
          next.gmp_x_delay[b] = value[GmpDelayLsb+b*GmpDelayStride+:GmpDelayWidth];
        end
      end
      SelGmpMagDelay: begin
        for (int b = 0; b < NumBranches; b++) begin
          next.gmp_mag_delay[b] = value[GmpDelayLsb+b*GmpDelayStride+:GmpDelayWidth];
        end
      end
      SelCapSettle: next.capture_settle = value[CapSettleValueLsb+:CapSettleValueWidth];
      SelCapDelay: next.capture_delay = value[CapDelayValueLsb+:CapDelayValueWidth];
      default: next = cfg;
    endcase
    return next;
  endfunction

  function automatic lbg_chain_cfg_t cfg_reset();
    lbg_chain_cfg_t cfg;
    cfg = '0;
    cfg = cfg_load(cfg, SelCfrCtrl, CfrCtrlReset);
    cfg = cfg_load(cfg, SelCfrThresh0, CfrThresh0Reset);
    cfg = cfg_load(cfg, SelCfrThresh1, CfrThresh1Reset);
    cfg = cfg_load(cfg, SelDpdCtrl, DpdCtrlReset);
    cfg = cfg_load(cfg, SelGmpXDelay, GmpXDelayReset);
    cfg = cfg_load(cfg, SelGmpMagDelay, GmpMagDelayReset);
    cfg = cfg_load(cfg, SelCapSettle, CapSettleReset);
    cfg = cfg_load(cfg, SelCapDelay, CapDelayReset);
    return cfg;
  endfunction

  localparam lbg_chain_cfg_t CfgReset = cfg_reset();

  logic                                  shadow_write;
  logic             [              31:0] shadow_merged;
  lbg_chain_cfg_t                        shadow_q;
  lbg_chain_cfg_t                        active_q;
  lbg_chain_event_t                      event_q;
  logic             [IncrementWidth-1:0] count_increment[NumCounters];
  count_t                                count_d        [NumCounters];
  logic             [   NumCounters-1:0] count_en;
  count_t                                count_q        [NumCounters];
  logic             [ SampleHiWidth-1:0] sample_hi_q;
  logic             [              31:0] status_view;

  // Shadow write with byte strobes
  assign shadow_write = apb_slice_write_q && apb_slice_write_sel_q inside {[SelCfrCtrl : SelCapDelay]};
  assign shadow_merged = (cfg_view(
      shadow_q, apb_slice_write_sel_q
  ) & ~apb_slice_write_mask_q) | (apb_slice_write_data_q & apb_slice_write_mask_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= CfgReset;
    end else if (shadow_write) begin
      shadow_q <= cfg_load(shadow_q, apb_slice_write_sel_q, shadow_merged);
    end
  end

  // Commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= CfgReset;
    end else if (apb_slice_commit_q) begin
      active_q <= shadow_q;
    end
  end

  assign regs_chain_cfg = active_q;

  // Event register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q <= chain_regs_event;
    end
  end

  // Saturating counters
  assign count_increment[CountSwitch] = IncrementWidth'(event_q.switched);
  assign count_increment[CountLate] = IncrementWidth'(event_q.late);
  assign count_increment[CountInvalid] = IncrementWidth'(event_q.invalid_beam);
  assign count_increment[CountCfrDrop0] = event_q.cfr_drop_count[0];
  assign count_increment[CountCfrDrop1] = event_q.cfr_drop_count[1];
  assign count_increment[CountDpdSat] = event_q.dpd_sat_count;

  // A clear on the clock of an increment wins and the increment is lost
  always_comb begin
    for (int i = 0; i < NumCounters; i++) begin
      logic [CountWidth:0] sum;
      sum = {1'b0, count_q[i]} + (CountWidth + 1)'(count_increment[i]);
      count_en[i] = apb_slice_clear_q || count_increment[i] != '0;
      if (apb_slice_clear_q) begin
        count_d[i] = '0;
      end else if (sum[CountWidth]) begin
        count_d[i] = '1;
      end else begin
        count_d[i] = sum[CountWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NumCounters; i++) begin
        count_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NumCounters; i++) begin
        if (count_en[i]) begin
          count_q[i] <= count_d[i];
        end
      end
    end
  end

  // Interrupt set strobes
  always_comb begin
    slice_apb_irq_set = '0;
    slice_apb_irq_set[IrqLateLsb] = event_q.late;
    slice_apb_irq_set[IrqInvalidLsb] = event_q.invalid_beam;
    slice_apb_irq_set[IrqCfrDropLsb] = |event_q.cfr_drop_count;
    slice_apb_irq_set[IrqDpdSatLsb] = |event_q.dpd_sat_count;
  end

  // Upper sample bits latched by a SAMPLE_LO read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_hi_q <= SampleHiReset[SampleHiWidth-1:0];
    end else if (apb_slice_sample_read) begin
      sample_hi_q <= chain_regs_status.sample_num[SampleNumWidth-1:CountWidth];
    end
  end

  always_comb begin
    status_view = '0;
    status_view[StatusActiveBeamLsb+:StatusActiveBeamWidth] = chain_regs_status.active_beam;
    status_view[StatusActiveValidLsb] = chain_regs_status.active_valid;
    status_view[StatusActiveHalfLsb] = chain_regs_status.active_half;
    status_view[StatusQueueLevelLsb+:StatusQueueLevelWidth] = chain_regs_status.queue_level;
    status_view[StatusPreloadBusyLsb] = chain_regs_status.preload_busy;
    status_view[StatusActiveSlotLsb+:StatusActiveSlotWidth] = chain_regs_status.active_slot;
  end

  // Read mux
  always_comb begin
    unique case (apb_slice_read_sel_q)
      SelStatus: slice_apb_read_data = status_view;
      SelSampleLo: slice_apb_read_data = chain_regs_status.sample_num[CountWidth-1:0];
      SelSampleHi: slice_apb_read_data = 32'(sample_hi_q);
      SelSwitchCount: slice_apb_read_data = count_q[CountSwitch];
      SelLateCount: slice_apb_read_data = count_q[CountLate];
      SelInvalidCount: slice_apb_read_data = count_q[CountInvalid];
      SelCfrDrop0Count: slice_apb_read_data = count_q[CountCfrDrop0];
      SelCfrDrop1Count: slice_apb_read_data = count_q[CountCfrDrop1];
      SelDpdSatCount: slice_apb_read_data = count_q[CountDpdSat];
      default: slice_apb_read_data = cfg_view(shadow_q, apb_slice_read_sel_q);
    endcase
  end

endmodule
