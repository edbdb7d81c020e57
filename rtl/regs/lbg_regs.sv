// APB4 slave with the block's registers and the forwarding of memory windows.
// The address is decoded in the setup phase and registered, so a register access reads its
// registered mux on the first access cycle and completes on the second. A window access
// sends one registered request to exactly one unit and completes the clock after that unit
// answers. Register writes are applied on the completing clock through registered strobes.
module lbg_regs (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                        [lbg_pkg::ApbAddrWidth-1:0] paddr,
    input  logic                                                    psel,
    input  logic                                                    penable,
    input  logic                                                    pwrite,
    input  logic                        [                     31:0] pwdata,
    input  logic                        [                      3:0] pstrb,
    input  logic                        [                      2:0] pprot,
    output logic                        [                     31:0] prdata,
    output logic                                                    pready,
    output logic                                                    pslverr,
    output logic                                                    irq,
    output lbg_pkg::lbg_chain_cfg_t     [   lbg_pkg::NumChains-1:0] regs_chain_cfg,
    output logic                        [   lbg_pkg::NumChains-1:0] regs_chain_enable,
    input  lbg_pkg::lbg_chain_status_t  [   lbg_pkg::NumChains-1:0] chain_regs_status,
    input  lbg_pkg::lbg_chain_event_t   [   lbg_pkg::NumChains-1:0] chain_regs_event,
    output lbg_pkg::lbg_win_req_t       [   lbg_pkg::NumChains-1:0] regs_chain_win_req,
    input  lbg_pkg::lbg_win_rsp_t       [   lbg_pkg::NumChains-1:0] chain_regs_win_rsp,
    input  lbg_pkg::lbg_capture_event_t                             capture_regs_event,
    output lbg_pkg::lbg_win_req_t                                   regs_capture_win_req,
    input  lbg_pkg::lbg_win_rsp_t                                   capture_regs_win_rsp,
    output lbg_pkg::lbg_win_req_t                                   regs_adapt_win_req,
    input  lbg_pkg::lbg_win_rsp_t                                   adapt_regs_win_rsp,
    input  logic                        [lbg_reg_pkg::IrqLoopWidth-1:0] adapt_regs_irq
);

  import lbg_pkg::*;
  import lbg_reg_pkg::*;

  localparam int unsigned AddrWidth = ApbAddrWidth;
  localparam int unsigned DataWidth = ApbDataWidth;
  localparam int unsigned StrbWidth = DataWidth / 8;
  localparam int unsigned NumTargets = NumChains + 2;
  localparam int unsigned CaptureTarget = NumChains;
  localparam int unsigned AdaptTarget = NumChains + 1;

  // Adaptation engine range, 0x08000 to 0x0BFFF
  localparam logic [AddrWidth-1:0] AdaptWinBase = 20'h08000;
  localparam logic [AddrWidth-1:0] AdaptWinSize = 20'h04000;

  // Address decode positions
  localparam int unsigned GlobalLsb = RegOffsetWidth;
  localparam int unsigned ChainLsb = $clog2(ChainStride);
  localparam int unsigned ChainRegLsb = $clog2(ChainRegSize);
  localparam int unsigned SlotChainLsb = $clog2(SlotWinStride);
  localparam int unsigned CaptureRegLsb = $clog2(CaptureRegSize);
  localparam int unsigned CaptureBufLsb = $clog2(CaptureBufSize);
  localparam int unsigned AdaptLsb = $clog2(AdaptWinSize);
  localparam int unsigned BlockIndexWidth = AddrWidth - ChainLsb;
  localparam int unsigned SlotIndexWidth = AddrWidth - SlotChainLsb;

  localparam logic [DataWidth-1:0] ChainMask = DataWidth'((64'd1 << NumChains) - 64'd1);

  function automatic logic [DataWidth-1:0] irq_mask();
    logic [DataWidth-1:0] mask;
    mask = '0;
    for (int c = 0; c < NumChains; c++) begin
      mask[c*IrqChainStride+IrqLateLsb] = 1'b1;
      mask[c*IrqChainStride+IrqInvalidLsb] = 1'b1;
      mask[c*IrqChainStride+IrqCfrDropLsb] = 1'b1;
      mask[c*IrqChainStride+IrqDpdSatLsb] = 1'b1;
    end
    mask[IrqCapDoneLsb] = 1'b1;
    mask[IrqCapRejectLsb] = 1'b1;
    mask[IrqCapDeclineLsb] = 1'b1;
    mask[IrqLoopLsb+:IrqLoopWidth] = '1;
    return mask;
  endfunction

  function automatic logic [DataWidth-1:0] build_value();
    logic [DataWidth-1:0] value;
    value = '0;
    value[BuildChainsLsb+:BuildChainsWidth] = BuildChainsWidth'(NumChains);
    value[BuildLanesLsb+:BuildLanesWidth] = BuildLanesWidth'(Lanes);
    value[BuildBeamsLsb+:BuildBeamsWidth] = BuildBeamsWidth'(NumBeams);
    value[BuildSlotsLsb+:BuildSlotsWidth] = BuildSlotsWidth'(NumSlots);
    return value;
  endfunction

  localparam logic [DataWidth-1:0] IrqMask = irq_mask();
  localparam logic [DataWidth-1:0] BuildValue = build_value();

  // Register decode, address bits 1:0 ignored
  localparam int unsigned WordLsb = 2;

  typedef logic [RegOffsetWidth-1:WordLsb] reg_word_t;

  function automatic lbg_reg_sel_e decode_global(reg_word_t word);
    unique case (word)
      IdOffset[RegOffsetWidth-1:WordLsb]: return SelId;
      VersionOffset[RegOffsetWidth-1:WordLsb]: return SelVersion;
      BuildOffset[RegOffsetWidth-1:WordLsb]: return SelBuild;
      ScratchOffset[RegOffsetWidth-1:WordLsb]: return SelScratch;
      ChainEnableOffset[RegOffsetWidth-1:WordLsb]: return SelChainEnable;
      CommitOffset[RegOffsetWidth-1:WordLsb]: return SelCommit;
      CounterClearOffset[RegOffsetWidth-1:WordLsb]: return SelCounterClear;
      IrqStatusOffset[RegOffsetWidth-1:WordLsb]: return SelIrqStatus;
      IrqEnableOffset[RegOffsetWidth-1:WordLsb]: return SelIrqEnable;
      default: return SelNone;
    endcase
  endfunction

  function automatic lbg_reg_sel_e decode_chain(reg_word_t word);
    unique case (word)
      CfrCtrlOffset[RegOffsetWidth-1:WordLsb]: return SelCfrCtrl;
      CfrThresh0Offset[RegOffsetWidth-1:WordLsb]: return SelCfrThresh0;
      CfrThresh1Offset[RegOffsetWidth-1:WordLsb]: return SelCfrThresh1;
      DpdCtrlOffset[RegOffsetWidth-1:WordLsb]: return SelDpdCtrl;
      GmpXDelayOffset[RegOffsetWidth-1:WordLsb]: return SelGmpXDelay;
      GmpMagDelayOffset[RegOffsetWidth-1:WordLsb]: return SelGmpMagDelay;
      CapSettleOffset[RegOffsetWidth-1:WordLsb]: return SelCapSettle;
      CapDelayOffset[RegOffsetWidth-1:WordLsb]: return SelCapDelay;
      StatusOffset[RegOffsetWidth-1:WordLsb]: return SelStatus;
      SampleLoOffset[RegOffsetWidth-1:WordLsb]: return SelSampleLo;
      SampleHiOffset[RegOffsetWidth-1:WordLsb]: return SelSampleHi;
      SwitchCountOffset[RegOffsetWidth-1:WordLsb]: return SelSwitchCount;
      LateCountOffset[RegOffsetWidth-1:WordLsb]: return SelLateCount;
      InvalidCountOffset[RegOffsetWidth-1:WordLsb]: return SelInvalidCount;
      CfrDrop0CountOffset[RegOffsetWidth-1:WordLsb]: return SelCfrDrop0Count;
      CfrDrop1CountOffset[RegOffsetWidth-1:WordLsb]: return SelCfrDrop1Count;
      DpdSatCountOffset[RegOffsetWidth-1:WordLsb]: return SelDpdSatCount;
      default: return SelNone;
    endcase
  endfunction

  function automatic logic sel_writable(lbg_reg_sel_e sel);
    return sel inside {SelScratch, SelChainEnable, SelCommit, SelCounterClear, SelIrqStatus,
                       SelIrqEnable, [SelCfrCtrl : SelCapDelay]};
  endfunction

  function automatic logic [DataWidth-1:0] merge(
      logic [DataWidth-1:0] old, logic [DataWidth-1:0] data, logic [DataWidth-1:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  typedef enum logic [1:0] {
    PhaseIdle,
    PhaseReg,
    PhaseWindow
  } phase_e;

  logic                                     setup;
  reg_word_t                                setup_word;
  logic               [BlockIndexWidth-1:0] setup_block_index;
  logic               [ SlotIndexWidth-1:0] setup_slot_index;
  logic                                     setup_block_hit;
  logic                                     setup_global_hit;
  logic                                     setup_chain_reg_hit;
  logic                                     setup_chain_win_hit;
  logic                                     setup_slot_hit;
  logic                                     setup_capture_hit;
  logic                                     setup_adapt_hit;
  logic               [      NumChains-1:0] setup_chain_reg;
  logic               [     NumTargets-1:0] setup_target;
  logic                                     setup_window;
  lbg_reg_sel_e                             setup_sel;
  logic                                     setup_forward;
  logic                                     setup_error;

  phase_e                                   phase_q;
  lbg_reg_sel_e                             access_sel_q;
  logic               [      NumChains-1:0] access_chain_q;
  logic               [     NumTargets-1:0] access_target_q;
  logic                                     access_write_q;
  logic                                     access_error_q;
  logic               [      DataWidth-1:0] access_wdata_q;
  logic               [      StrbWidth-1:0] access_strb_q;
  logic               [      DataWidth-1:0] access_wmask;

  logic               [     NumTargets-1:0] win_valid_q;
  logic                                     win_write_q;
  logic               [      AddrWidth-1:0] win_addr_q;
  logic               [      DataWidth-1:0] win_wdata_q;
  lbg_win_rsp_t       [     NumTargets-1:0] win_rsp;
  logic                                     win_rsp_valid;
  logic                                     win_rsp_err;
  logic               [      DataWidth-1:0] win_rsp_rdata;

  logic                                     reg_access;
  logic                                     reg_write;
  logic                                     reg_read;
  logic               [      DataWidth-1:0] reg_read_data;
  logic               [      DataWidth-1:0] slice_read_data;

  logic                                     scratch_write_q;
  logic                                     chain_enable_write_q;
  logic                                     irq_enable_write_q;
  logic               [      DataWidth-1:0] irq_clear_q;
  logic               [      NumChains-1:0] slice_write_q;
  logic               [      NumChains-1:0] commit_q;
  logic               [      NumChains-1:0] counter_clear_q;

  logic               [      DataWidth-1:0] scratch_q;
  logic               [      DataWidth-1:0] chain_enable_q;
  logic               [      DataWidth-1:0] irq_enable_q;
  logic               [      DataWidth-1:0] irq_status_q;
  logic               [      DataWidth-1:0] irq_set;
  lbg_capture_event_t                       capture_event_q;
  logic               [   IrqLoopWidth-1:0] adapt_irq_q;
  logic                                     irq_q;

  logic               [      DataWidth-1:0] prdata_q;
  logic                                     pready_q;
  logic                                     pslverr_q;

  logic               [      DataWidth-1:0] slice_apb_read_data   [NumChains];
  logic               [ IrqChainStride-1:0] slice_apb_irq_set     [NumChains];
  logic               [      NumChains-1:0] apb_slice_sample_read;

  // Setup phase decode
  assign setup = psel && !penable && phase_q == PhaseIdle;
  assign setup_word = paddr[RegOffsetWidth-1:WordLsb];
  assign setup_block_index = paddr[AddrWidth-1:ChainLsb] - ChainBase[AddrWidth-1:ChainLsb];
  assign setup_slot_index = paddr[AddrWidth-1:SlotChainLsb] - SlotWinBase[AddrWidth-1:SlotChainLsb];
  assign setup_block_hit = 32'(setup_block_index) < NumChains;
  assign setup_global_hit = paddr[AddrWidth-1:GlobalLsb] == GlobalBase[AddrWidth-1:GlobalLsb];
  assign setup_chain_reg_hit = setup_block_hit && paddr[ChainLsb-1:ChainRegLsb] == '0;
  assign setup_chain_win_hit = setup_block_hit && paddr[ChainLsb-1:ChainRegLsb] != '0;
  assign setup_slot_hit = 32'(setup_slot_index) < NumChains;
  assign setup_capture_hit =
      paddr[AddrWidth-1:CaptureRegLsb] == CaptureRegBase[AddrWidth-1:CaptureRegLsb] ||
      paddr[AddrWidth-1:CaptureBufLsb] == CaptureBufBase[AddrWidth-1:CaptureBufLsb];
  assign setup_adapt_hit = paddr[AddrWidth-1:AdaptLsb] == AdaptWinBase[AddrWidth-1:AdaptLsb];

  always_comb begin
    for (int c = 0; c < NumChains; c++) begin
      setup_chain_reg[c] = setup_chain_reg_hit && 32'(setup_block_index) == c;
      setup_target[c] = (setup_chain_win_hit && 32'(setup_block_index) == c) ||
                        (setup_slot_hit && 32'(setup_slot_index) == c);
    end
    setup_target[CaptureTarget] = setup_capture_hit;
    setup_target[AdaptTarget]   = setup_adapt_hit;
  end

  assign setup_window = |setup_target;

  always_comb begin
    if (setup_global_hit) begin
      setup_sel = decode_global(setup_word);
    end else if (setup_chain_reg_hit) begin
      setup_sel = decode_chain(setup_word);
    end else begin
      setup_sel = SelNone;
    end
  end

  // Window writes need every byte because the units take whole words
  assign setup_forward = setup_window && !(pwrite && pstrb != '1);
  assign setup_error = setup_window ? !setup_forward :
                       setup_sel == SelNone || (pwrite && !sel_writable(
      setup_sel
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_sel_q <= SelNone;
      access_chain_q <= '0;
      access_target_q <= '0;
      access_write_q <= 1'b0;
      access_error_q <= 1'b0;
      access_wdata_q <= '0;
      access_strb_q <= '0;
    end else if (setup) begin
      access_sel_q <= setup_error ? SelNone : setup_sel;
      access_chain_q <= setup_chain_reg;
      access_target_q <= setup_target;
      access_write_q <= pwrite;
      access_error_q <= setup_error;
      access_wdata_q <= pwdata;
      access_strb_q <= pstrb;
    end
  end

  always_comb begin
    for (int b = 0; b < StrbWidth; b++) begin
      access_wmask[b*8+:8] = {8{access_strb_q[b]}};
    end
  end

  // Transfer phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PhaseIdle;
    end else begin
      unique case (phase_q)
        PhaseIdle: begin
          if (setup) begin
            phase_q <= setup_forward ? PhaseWindow : PhaseReg;
          end
        end
        PhaseReg: phase_q <= PhaseIdle;
        PhaseWindow: begin
          if (win_rsp_valid) begin
            phase_q <= PhaseIdle;
          end
        end
        default:  phase_q <= PhaseIdle;
      endcase
    end
  end

  // Window request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_q <= '0;
      win_write_q <= 1'b0;
      win_addr_q  <= '0;
      win_wdata_q <= '0;
    end else begin
      win_valid_q <= setup && setup_forward ? setup_target : '0;
      if (setup && setup_forward) begin
        win_write_q <= pwrite;
        win_addr_q  <= paddr;
        win_wdata_q <= pwdata;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumChains; c++) begin
      regs_chain_win_req[c].valid = win_valid_q[c];
      regs_chain_win_req[c].write = win_write_q;
      regs_chain_win_req[c].addr = win_addr_q;
      regs_chain_win_req[c].wdata = win_wdata_q;
      win_rsp[c] = chain_regs_win_rsp[c];
    end
    regs_capture_win_req.valid = win_valid_q[CaptureTarget];
    regs_capture_win_req.write = win_write_q;
    regs_capture_win_req.addr = win_addr_q;
    regs_capture_win_req.wdata = win_wdata_q;
    win_rsp[CaptureTarget] = capture_regs_win_rsp;
    regs_adapt_win_req.valid = win_valid_q[AdaptTarget];
    regs_adapt_win_req.write = win_write_q;
    regs_adapt_win_req.addr = win_addr_q;
    regs_adapt_win_req.wdata = win_wdata_q;
    win_rsp[AdaptTarget] = adapt_regs_win_rsp;
  end

  // Only the addressed unit may complete the access
  always_comb begin
    win_rsp_valid = 1'b0;
    win_rsp_err   = 1'b0;
    win_rsp_rdata = '0;
    for (int t = 0; t < NumTargets; t++) begin
      if (access_target_q[t] && win_rsp[t].valid) begin
        win_rsp_valid = phase_q == PhaseWindow;
        win_rsp_err   = win_rsp[t].err;
        win_rsp_rdata = win_rsp[t].rdata;
      end
    end
  end

  // Register access on the first access cycle
  assign reg_access = phase_q == PhaseReg && !access_error_q;
  assign reg_write  = reg_access && access_write_q;
  assign reg_read   = reg_access && !access_write_q;

  always_comb begin
    slice_read_data = '0;
    for (int c = 0; c < NumChains; c++) begin
      if (access_chain_q[c]) begin
        slice_read_data = slice_apb_read_data[c];
      end
    end
  end

  always_comb begin
    unique case (access_sel_q)
      SelId: reg_read_data = IdReset;
      SelVersion: reg_read_data = VersionReset;
      SelBuild: reg_read_data = BuildValue;
      SelScratch: reg_read_data = scratch_q;
      SelChainEnable: reg_read_data = chain_enable_q;
      SelCommit: reg_read_data = '0;
      SelCounterClear: reg_read_data = '0;
      SelIrqStatus: reg_read_data = irq_status_q;
      SelIrqEnable: reg_read_data = irq_enable_q;
      SelNone: reg_read_data = '0;
      default: reg_read_data = slice_read_data;
    endcase
  end

  always_comb begin
    for (int c = 0; c < NumChains; c++) begin
      apb_slice_sample_read[c] = reg_read && access_sel_q == SelSampleLo && access_chain_q[c];
    end
  end

  // Completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= phase_q == PhaseReg || win_rsp_valid;
      pslverr_q <= (phase_q == PhaseReg && access_error_q) || (win_rsp_valid && win_rsp_err);
      if (reg_read) begin
        prdata_q <= reg_read_data;
      end else if (win_rsp_valid && !access_write_q) begin
        prdata_q <= win_rsp_rdata;
      end else begin
        prdata_q <= '0;
      end
    end
  end

  assign prdata  = prdata_q;
  assign pready  = pready_q;
  assign pslverr = pslverr_q;

  // Write strobes, applied on the completing clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch_write_q <= 1'b0;
      chain_enable_write_q <= 1'b0;
      irq_enable_write_q <= 1'b0;
      irq_clear_q <= '0;
      slice_write_q <= '0;
      commit_q <= '0;
      counter_clear_q <= '0;
    end else begin
      scratch_write_q <= reg_write && access_sel_q == SelScratch;
      chain_enable_write_q <= reg_write && access_sel_q == SelChainEnable;
      irq_enable_write_q <= reg_write && access_sel_q == SelIrqEnable;
      irq_clear_q <= reg_write && access_sel_q == SelIrqStatus ?
          access_wdata_q & access_wmask & IrqMask : '0;
      slice_write_q <= reg_write ? access_chain_q : '0;
      commit_q <= reg_write && access_sel_q == SelCommit ?
          NumChains'(access_wdata_q & access_wmask & ChainMask) : '0;
      counter_clear_q <= reg_write && access_sel_q == SelCounterClear ?
          NumChains'(access_wdata_q & access_wmask & ChainMask) : '0;
    end
  end

  // Global registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch_q <= ScratchReset;
    end else if (scratch_write_q) begin
      scratch_q <= merge(scratch_q, access_wdata_q, access_wmask);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_enable_q <= ChainEnableReset;
    end else if (chain_enable_write_q) begin
      chain_enable_q <= merge(chain_enable_q, access_wdata_q, access_wmask) & ChainMask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= IrqEnableReset;
    end else if (irq_enable_write_q) begin
      irq_enable_q <= merge(irq_enable_q, access_wdata_q, access_wmask) & IrqMask;
    end
  end

  assign regs_chain_enable = chain_enable_q[NumChains-1:0];

  // Interrupt status, a set on the clock of a clear wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_event_q <= '0;
      adapt_irq_q <= '0;
    end else begin
      capture_event_q <= capture_regs_event;
      adapt_irq_q <= adapt_regs_irq;
    end
  end

  always_comb begin
    irq_set = '0;
    for (int c = 0; c < NumChains; c++) begin
      irq_set[c*IrqChainStride+:IrqChainStride] = slice_apb_irq_set[c];
    end
    irq_set[IrqCapDoneLsb] = capture_event_q.complete;
    irq_set[IrqCapRejectLsb] = capture_event_q.rejected;
    irq_set[IrqCapDeclineLsb] = capture_event_q.declined;
    irq_set[IrqLoopLsb+:IrqLoopWidth] = adapt_irq_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= IrqStatusReset;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= ((irq_status_q & ~irq_clear_q) | irq_set) & IrqMask;
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // Chain slices
  for (genvar c = 0; c < NumChains; c++) begin : g_chain
    lbg_regs_chain u_chain_regs (
        .clk(clk),
        .rst_n(rst_n),
        .apb_slice_write_q(slice_write_q[c]),
        .apb_slice_write_sel_q(access_sel_q),
        .apb_slice_write_data_q(access_wdata_q),
        .apb_slice_write_mask_q(access_wmask),
        .apb_slice_commit_q(commit_q[c]),
        .apb_slice_clear_q(counter_clear_q[c]),
        .apb_slice_read_sel_q(access_sel_q),
        .apb_slice_sample_read(apb_slice_sample_read[c]),
        .slice_apb_read_data(slice_apb_read_data[c]),
        .slice_apb_irq_set(slice_apb_irq_set[c]),
        .regs_chain_cfg(regs_chain_cfg[c]),
        .chain_regs_status(chain_regs_status[c]),
        .chain_regs_event(chain_regs_event[c])
    );
  end

  // Protection bits carry no meaning for this slave
  logic unused_pprot;
  assign unused_pprot = ^pprot;

endmodule
