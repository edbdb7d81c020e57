// Register map of lbg_regs, mirrored by sw/include/lbg_regs.h
package lbg_reg_pkg;

  // The map is shared with the C header and the testbenches, so the RTL leaves some of it unused
  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned RegOffsetWidth = 10;

  typedef logic [lbg_pkg::ApbAddrWidth-1:0] lbg_addr_t;
  typedef logic [RegOffsetWidth-1:0] lbg_reg_offset_t;

  // Address map
  localparam lbg_addr_t GlobalBase = 20'h00000;
  localparam lbg_addr_t GlobalSize = 20'h00100;
  localparam lbg_addr_t CaptureRegBase = 20'h00400;
  localparam lbg_addr_t CaptureRegSize = 20'h00400;
  localparam lbg_addr_t ChainBase = 20'h01000;
  localparam lbg_addr_t ChainStride = 20'h01000;
  localparam lbg_addr_t ChainRegSize = 20'h00400;
  localparam lbg_addr_t BeamWinOffset = 20'h00400;
  localparam lbg_addr_t BeamWinSize = 20'h00400;
  localparam lbg_addr_t PulseWinOffset = 20'h00800;
  localparam lbg_addr_t PulseWinSize = 20'h00200;
  localparam lbg_addr_t SlotWinBase = 20'h40000;
  localparam lbg_addr_t SlotWinStride = 20'h10000;
  localparam lbg_addr_t SlotSize = 20'h00800;
  localparam lbg_addr_t CaptureBufBase = 20'h80000;
  localparam lbg_addr_t CaptureBufSize = 20'h40000;

  // Global register offsets
  localparam lbg_reg_offset_t IdOffset = 10'h000;
  localparam lbg_reg_offset_t VersionOffset = 10'h004;
  localparam lbg_reg_offset_t BuildOffset = 10'h008;
  localparam lbg_reg_offset_t ScratchOffset = 10'h00C;
  localparam lbg_reg_offset_t ChainEnableOffset = 10'h010;
  localparam lbg_reg_offset_t CommitOffset = 10'h014;
  localparam lbg_reg_offset_t CounterClearOffset = 10'h018;
  localparam lbg_reg_offset_t IrqStatusOffset = 10'h020;
  localparam lbg_reg_offset_t IrqEnableOffset = 10'h024;

  // Chain register offsets, from ChainBase + c * ChainStride
  localparam lbg_reg_offset_t CfrCtrlOffset = 10'h000;
  localparam lbg_reg_offset_t CfrThresh0Offset = 10'h004;
  localparam lbg_reg_offset_t CfrThresh1Offset = 10'h008;
  localparam lbg_reg_offset_t DpdCtrlOffset = 10'h00C;
  localparam lbg_reg_offset_t GmpXDelayOffset = 10'h010;
  localparam lbg_reg_offset_t GmpMagDelayOffset = 10'h014;
  localparam lbg_reg_offset_t CapSettleOffset = 10'h018;
  localparam lbg_reg_offset_t CapDelayOffset = 10'h01C;
  localparam lbg_reg_offset_t StatusOffset = 10'h100;
  localparam lbg_reg_offset_t SampleLoOffset = 10'h104;
  localparam lbg_reg_offset_t SampleHiOffset = 10'h108;
  localparam lbg_reg_offset_t SwitchCountOffset = 10'h110;
  localparam lbg_reg_offset_t LateCountOffset = 10'h114;
  localparam lbg_reg_offset_t InvalidCountOffset = 10'h118;
  localparam lbg_reg_offset_t CfrDrop0CountOffset = 10'h11C;
  localparam lbg_reg_offset_t CfrDrop1CountOffset = 10'h120;
  localparam lbg_reg_offset_t DpdSatCountOffset = 10'h124;

  // Reset values
  localparam logic [31:0] IdReset = 32'h4C42_4744;
  localparam logic [31:0] VersionReset = 32'h0001_0000;
  localparam logic [31:0] ScratchReset = 32'h0000_0000;
  localparam logic [31:0] ChainEnableReset = 32'h0000_0000;
  localparam logic [31:0] CommitReset = 32'h0000_0000;
  localparam logic [31:0] CounterClearReset = 32'h0000_0000;
  localparam logic [31:0] IrqStatusReset = 32'h0000_0000;
  localparam logic [31:0] IrqEnableReset = 32'h0000_0000;
  localparam logic [31:0] CfrCtrlReset = 32'h0000_0000;
  localparam logic [31:0] CfrThresh0Reset = 32'h0000_7FFF;
  localparam logic [31:0] CfrThresh1Reset = 32'h0000_7FFF;
  localparam logic [31:0] DpdCtrlReset = 32'h0000_0000;
  localparam logic [31:0] GmpXDelayReset = 32'h2100_3210;
  localparam logic [31:0] GmpMagDelayReset = 32'h0021_3210;
  localparam logic [31:0] CapSettleReset = 32'h0000_0000;
  localparam logic [31:0] CapDelayReset = 32'h0000_0000;
  localparam logic [31:0] StatusReset = 32'h0000_001F;
  localparam logic [31:0] SampleLoReset = 32'h0000_0000;
  localparam logic [31:0] SampleHiReset = 32'h0000_0000;
  localparam logic [31:0] SwitchCountReset = 32'h0000_0000;
  localparam logic [31:0] LateCountReset = 32'h0000_0000;
  localparam logic [31:0] InvalidCountReset = 32'h0000_0000;
  localparam logic [31:0] CfrDrop0CountReset = 32'h0000_0000;
  localparam logic [31:0] CfrDrop1CountReset = 32'h0000_0000;
  localparam logic [31:0] DpdSatCountReset = 32'h0000_0000;

  // VERSION fields
  localparam int unsigned VersionMinorLsb = 0;
  localparam int unsigned VersionMinorWidth = 16;
  localparam int unsigned VersionMajorLsb = 16;
  localparam int unsigned VersionMajorWidth = 16;

  // BUILD fields
  localparam int unsigned BuildChainsLsb = 0;
  localparam int unsigned BuildChainsWidth = 4;
  localparam int unsigned BuildLanesLsb = 4;
  localparam int unsigned BuildLanesWidth = 4;
  localparam int unsigned BuildBeamsLsb = 8;
  localparam int unsigned BuildBeamsWidth = 8;
  localparam int unsigned BuildSlotsLsb = 16;
  localparam int unsigned BuildSlotsWidth = 8;

  // IRQ_STATUS and IRQ_ENABLE bits, chain bits repeat every IrqChainStride
  localparam int unsigned IrqChainStride = 4;
  localparam int unsigned IrqLateLsb = 0;
  localparam int unsigned IrqLateWidth = 1;
  localparam int unsigned IrqInvalidLsb = 1;
  localparam int unsigned IrqInvalidWidth = 1;
  localparam int unsigned IrqCfrDropLsb = 2;
  localparam int unsigned IrqCfrDropWidth = 1;
  localparam int unsigned IrqDpdSatLsb = 3;
  localparam int unsigned IrqDpdSatWidth = 1;
  localparam int unsigned IrqCapDoneLsb = 16;
  localparam int unsigned IrqCapDoneWidth = 1;
  localparam int unsigned IrqCapRejectLsb = 17;
  localparam int unsigned IrqCapRejectWidth = 1;
  localparam int unsigned IrqCapDeclineLsb = 18;
  localparam int unsigned IrqCapDeclineWidth = 1;
  // Adaptation control bits 19 to 24: rollback, timeout, pivot failure, saturation, trial and
  // non-finite solve
  localparam int unsigned IrqLoopLsb = 19;
  localparam int unsigned IrqLoopWidth = 6;
  localparam int unsigned IrqLoopRollbackLsb = 19;
  localparam int unsigned IrqLoopRollbackWidth = 1;
  localparam int unsigned IrqLoopTimeoutLsb = 20;
  localparam int unsigned IrqLoopTimeoutWidth = 1;
  localparam int unsigned IrqLoopPivotLsb = 21;
  localparam int unsigned IrqLoopPivotWidth = 1;
  localparam int unsigned IrqLoopSaturationLsb = 22;
  localparam int unsigned IrqLoopSaturationWidth = 1;
  localparam int unsigned IrqLoopTrialLsb = 23;
  localparam int unsigned IrqLoopTrialWidth = 1;
  localparam int unsigned IrqLoopNonfiniteLsb = 24;
  localparam int unsigned IrqLoopNonfiniteWidth = 1;

  // Chain configuration fields
  localparam int unsigned CfrCtrlEnableLsb = 0;
  localparam int unsigned CfrCtrlEnableWidth = 2;
  localparam int unsigned CfrThreshValueLsb = 0;
  localparam int unsigned CfrThreshValueWidth = 16;
  localparam int unsigned DpdCtrlBypassLsb = 0;
  localparam int unsigned DpdCtrlBypassWidth = 1;
  localparam int unsigned GmpDelayLsb = 0;
  localparam int unsigned GmpDelayWidth = 3;
  localparam int unsigned GmpDelayStride = 4;
  localparam int unsigned CapSettleValueLsb = 0;
  localparam int unsigned CapSettleValueWidth = 16;
  localparam int unsigned CapDelayValueLsb = 0;
  localparam int unsigned CapDelayValueWidth = 16;

  // STATUS fields
  localparam int unsigned StatusActiveBeamLsb = 0;
  localparam int unsigned StatusActiveBeamWidth = 5;
  localparam int unsigned StatusActiveValidLsb = 5;
  localparam int unsigned StatusActiveValidWidth = 1;
  localparam int unsigned StatusActiveHalfLsb = 6;
  localparam int unsigned StatusActiveHalfWidth = 1;
  localparam int unsigned StatusQueueLevelLsb = 8;
  localparam int unsigned StatusQueueLevelWidth = 4;
  localparam int unsigned StatusPreloadBusyLsb = 12;
  localparam int unsigned StatusPreloadBusyWidth = 1;
  localparam int unsigned StatusActiveSlotLsb = 16;
  localparam int unsigned StatusActiveSlotWidth = 5;

  // SAMPLE_HI field
  localparam int unsigned SampleHiValueLsb = 0;
  localparam int unsigned SampleHiValueWidth = 16;

  // Every register of the bank, as decoded in the setup phase
  typedef enum logic [4:0] {
    SelNone,
    SelId,
    SelVersion,
    SelBuild,
    SelScratch,
    SelChainEnable,
    SelCommit,
    SelCounterClear,
    SelIrqStatus,
    SelIrqEnable,
    SelCfrCtrl,
    SelCfrThresh0,
    SelCfrThresh1,
    SelDpdCtrl,
    SelGmpXDelay,
    SelGmpMagDelay,
    SelCapSettle,
    SelCapDelay,
    SelStatus,
    SelSampleLo,
    SelSampleHi,
    SelSwitchCount,
    SelLateCount,
    SelInvalidCount,
    SelCfrDrop0Count,
    SelCfrDrop1Count,
    SelDpdSatCount
  } lbg_reg_sel_e;

  /* verilator lint_on UNUSEDPARAM */

endpackage
