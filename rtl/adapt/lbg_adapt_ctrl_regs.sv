// Registers, counters and beam readback of the adaptation control
module lbg_adapt_ctrl_regs
  import lbg_pkg::*;
  import lbg_adapt_pkg::*;
  import lbg_adapt_ctrl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  lbg_win_req_t regs_ctrl_win_req,
    output lbg_win_rsp_t ctrl_regs_win_rsp,

    output lbg_loop_cfg_t cfg_ctrl_loop,
    output logic          cfg_ctrl_abort,

    input  lbg_beam_view_t   [    NumChains-1:0][ NumBeams-1:0] ctrl_regs_view,
    input  lbg_trial_rec_t   [    NumChains-1:0][NumSpares-1:0] ctrl_regs_trial,
    output logic                                                regs_ctrl_ref_read,
    output logic             [RefIndexWidth-1:0]                regs_ctrl_ref_index,
    input  lbg_ref_figures_t                                    ctrl_regs_ref,
    input  lbg_loop_status_t                                    ctrl_regs_status,
    input  lbg_loop_event_t                                     ctrl_regs_event
);

  localparam int unsigned DataWidth = ApbDataWidth;
  localparam int unsigned OffsetWidth = AdaptBlockLsb;
  localparam int unsigned ChainBits = (NumChains > 1) ? $clog2(NumChains) : 1;
  localparam int unsigned BeamBits = $clog2(NumBeams);

  // Register offsets from 0x08000
  localparam logic [OffsetWidth-1:0] LoopCtrlOffset = 12'h040;
  localparam logic [OffsetWidth-1:0] CapturesOffset = 12'h044;
  localparam logic [OffsetWidth-1:0] MarginOffset = 12'h048;
  localparam logic [OffsetWidth-1:0] AcpTolOffset = 12'h04C;
  localparam logic [OffsetWidth-1:0] FloorOffset = 12'h050;
  localparam logic [OffsetWidth-1:0] IterTimeoutOffset = 12'h054;
  localparam logic [OffsetWidth-1:0] TrialTimeoutOffset = 12'h058;
  localparam logic [OffsetWidth-1:0] StatusOffset = 12'h05C;
  localparam logic [OffsetWidth-1:0] BeamEnableOffset = 12'h060;
  localparam logic [OffsetWidth-1:0] CountClearOffset = 12'h070;
  localparam logic [OffsetWidth-1:0] TrialCapturesOffset = 12'h074;
  localparam logic [OffsetWidth-1:0] SolveStatusOffset = 12'h078;
  localparam logic [OffsetWidth-1:0] CounterOffset = 12'h080;
  localparam logic [OffsetWidth-1:0] TrialSumOffset = 12'h0C0;
  localparam int unsigned CounterWordLsb = 2;
  localparam int unsigned GroupLsb = 6;

  // Trial sums from 0x0C0: chain in bits 5:4, record in 3, word in 2
  localparam int unsigned SumChainLsb = 4;
  localparam int unsigned SumRecordBit = 3;
  localparam int unsigned SumWordBit = 2;

  // Beam states from 0x800: chain in bits 10:7, beam in 6:3, word in 2
  localparam int unsigned ViewTopBit = 11;
  localparam int unsigned ViewChainLsb = 7;
  localparam int unsigned ViewBeamLsb = 3;
  localparam int unsigned ViewWordBit = 2;

  // References from 0xC00: chain in bits 9:8, beam in 7:4, port in 3:2
  localparam int unsigned RefTopBit = 10;
  localparam int unsigned RefChainLsb = 8;
  localparam int unsigned RefBeamLsb = 4;
  localparam int unsigned RefPortLsb = 2;

  // Fields of BEAM_STATE, SOLVE_STATUS and LOOP_STATUS
  localparam int unsigned ViewValidLsb = 4;
  localparam int unsigned ViewPredecessorLsb = 8;
  localparam int unsigned ViewGenerationLsb = 16;
  localparam int unsigned ViewJudgedLsb = 24;
  localparam int unsigned ViewRecordLsb = 27;
  localparam int unsigned StatusChainCleanupLsb = 16;
  localparam int unsigned PositiveBit = LogWidth - 1;

  // Counter order follows the offsets from 0x080
  typedef enum logic [3:0] {
    CountRollback,
    CountIterTimeout,
    CountTrialTimeout,
    CountPivotFail,
    CountSaturation,
    CountLowPower,
    CountDiscard,
    CountDecline,
    CountTrial,
    CountAccept,
    CountTrialNoref,
    CountNonfinite,
    CountEdgeLag,
    CountRefused
  } counter_e;

  localparam int unsigned NumCounters = 14;

  logic                                  req_valid;
  logic                                  req_write;
  logic           [     OffsetWidth-1:0] req_offset;
  logic           [       DataWidth-1:0] req_wdata;
  logic                                  req_aligned;
  logic                                  view_hit;
  logic           [       ChainBits-1:0] view_chain_field;
  logic           [        BeamBits-1:0] view_beam_field;
  logic                                  ref_hit;
  logic                                  sum_hit;
  logic           [       ChainBits-1:0] sum_chain_field;
  logic                                  sum_record_field;
  logic                                  counter_hit;
  logic           [                 3:0] counter_index;
  logic                                  enable_hit;
  logic           [       ChainBits-1:0] enable_index;
  logic                                  reg_known;
  logic                                  reg_writable;
  logic                                  value_ok;
  logic           [       DataWidth-1:0] reg_rdata;

  logic                                  enable_q;
  logic                                  abort_q;
  logic           [   CapturesWidth-1:0] captures_q;
  logic           [   CapturesWidth-1:0] trial_captures_q;
  logic                                  solve_pivot_q;
  logic                                  solve_nonfinite_q;
  lbg_log2_t                             margin_q;
  lbg_log2_t                             acp_tol_q;
  lbg_log2_t                             floor_q;
  logic           [      TimerWidth-1:0] iter_timeout_q;
  logic           [      TimerWidth-1:0] trial_timeout_q;
  logic           [        NumBeams-1:0] beam_enable_q     [  NumChains];
  logic           [LoopCounterWidth-1:0] counter_q         [NumCounters];
  logic           [     NumCounters-1:0] counter_event;
  logic                                  count_clear;

  lbg_win_rsp_t                          rsp_q;
  logic                                  view_pending_q;
  logic                                  ref_pending_q;
  lbg_beam_view_t                        view_q;

  // Decode
  assign req_valid = regs_ctrl_win_req.valid;
  assign req_write = regs_ctrl_win_req.write;
  assign req_offset = regs_ctrl_win_req.addr[OffsetWidth-1:0];
  assign req_wdata = regs_ctrl_win_req.wdata;
  assign req_aligned = req_offset[1:0] == 2'b00;

  assign view_hit = req_offset[ViewTopBit] && !req_offset[ViewWordBit]
      && 32'(req_offset[ViewChainLsb+:4]) < NumChains
      && 32'(req_offset[ViewBeamLsb+:4]) < NumBeams;
  assign view_chain_field = view_hit ? req_offset[ViewChainLsb+:ChainBits] : '0;
  assign view_beam_field = view_hit ? req_offset[ViewBeamLsb+:BeamBits] : '0;

  assign ref_hit = req_offset[ViewTopBit] && req_offset[RefTopBit]
      && 32'(req_offset[RefChainLsb+:2]) < NumChains && 32'(req_offset[RefBeamLsb+:4]) < NumBeams;

  assign sum_hit = req_offset[OffsetWidth-1:GroupLsb] == TrialSumOffset[OffsetWidth-1:GroupLsb]
      && 32'(req_offset[SumChainLsb+:2]) < NumChains;
  assign sum_chain_field = sum_hit ? req_offset[SumChainLsb+:ChainBits] : '0;
  assign sum_record_field = req_offset[SumRecordBit];

  assign counter_hit = req_offset[OffsetWidth-1:GroupLsb] == CounterOffset[OffsetWidth-1:GroupLsb]
      && 32'(req_offset[CounterWordLsb+:4]) < NumCounters;
  assign counter_index = counter_hit ? req_offset[CounterWordLsb+:4] : '0;
  assign enable_hit = req_offset[OffsetWidth-1:4] == BeamEnableOffset[OffsetWidth-1:4]
      && 32'(req_offset[3:2]) < NumChains;
  assign enable_index = enable_hit ? req_offset[2+:ChainBits] : '0;

  always_comb begin
    reg_known = 1'b1;
    reg_writable = 1'b1;
    reg_rdata = '0;
    if (enable_hit) begin
      reg_rdata[NumBeams-1:0] = beam_enable_q[enable_index];
    end else if (counter_hit) begin
      reg_writable = 1'b0;
      for (int i = 0; i < NumCounters; i++) begin
        if (counter_index == 4'(i)) begin
          reg_rdata[LoopCounterWidth-1:0] = counter_q[i];
        end
      end
    end else if (sum_hit) begin
      reg_writable = 1'b0;
      for (int t = 0; t < NumSpares; t++) begin
        if (sum_record_field == 1'(t)) begin
          reg_rdata[TrialSumWidth-1:0] = req_offset[SumWordBit]
              ? ctrl_regs_trial[sum_chain_field][t].acp_sum
              : ctrl_regs_trial[sum_chain_field][t].nmse_sum;
        end
      end
    end else begin
      unique case (req_offset)
        LoopCtrlOffset: reg_rdata[0] = enable_q;
        CapturesOffset: reg_rdata[CapturesWidth-1:0] = captures_q;
        TrialCapturesOffset: reg_rdata[CapturesWidth-1:0] = trial_captures_q;
        SolveStatusOffset: begin
          reg_writable = 1'b0;
          reg_rdata[0] = solve_pivot_q;
          reg_rdata[1] = solve_nonfinite_q;
        end
        MarginOffset: reg_rdata[LogWidth-1:0] = margin_q;
        AcpTolOffset: reg_rdata[LogWidth-1:0] = acp_tol_q;
        FloorOffset: reg_rdata[LogWidth-1:0] = floor_q;
        IterTimeoutOffset: reg_rdata = iter_timeout_q;
        TrialTimeoutOffset: reg_rdata = trial_timeout_q;
        StatusOffset: begin
          reg_writable = 1'b0;
          reg_rdata[0] = ctrl_regs_status.job;
          reg_rdata[1] = ctrl_regs_status.open;
          reg_rdata[3:2] = ctrl_regs_status.chain;
          reg_rdata[8:4] = ctrl_regs_status.beam;
          reg_rdata[11:9] = ctrl_regs_status.captures;
          reg_rdata[12] = ctrl_regs_status.cleanup;
          reg_rdata[StatusChainCleanupLsb+:NumChains] = ctrl_regs_status.chain_cleanup;
        end
        CountClearOffset: ;
        default: reg_known = 1'b0;
      endcase
    end
  end

  // Capture counts must be 1 to 4, and the margin and the tolerance must not be negative
  always_comb begin
    value_ok = 1'b1;
    if (req_write) begin
      unique case (req_offset)
        CapturesOffset, TrialCapturesOffset: begin
          value_ok = req_wdata[CapturesWidth-1:0] != '0
              && req_wdata[CapturesWidth-1:0] <= CapturesWidth'(MaxCapturesPerIter);
        end
        MarginOffset, AcpTolOffset: value_ok = !req_wdata[PositiveBit];
        default: value_ok = 1'b1;
      endcase
    end
  end

  // The reference RAM is read in the request clock
  assign regs_ctrl_ref_read = req_valid && req_aligned && ref_hit && !req_write;
  assign regs_ctrl_ref_index = RefIndexWidth'(
      (32'(req_offset[RefChainLsb+:2]) * NumBeams + 32'(req_offset[RefBeamLsb+:4]))
      * PortsPerChain + 32'(req_offset[RefPortLsb+:PortWidth]));

  // Answers: registers in the next clock, beam states and references one clock later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
      view_pending_q <= 1'b0;
      ref_pending_q <= 1'b0;
      view_q <= '0;
    end else begin
      rsp_q <= '0;
      view_pending_q <= 1'b0;
      ref_pending_q <= regs_ctrl_ref_read;
      if (view_pending_q) begin
        rsp_q.valid <= 1'b1;
        rsp_q.rdata[1:0] <= view_q.state;
        rsp_q.rdata[ViewValidLsb+:PortsPerChain] <= view_q.ref_valid;
        rsp_q.rdata[ViewPredecessorLsb+:SlotIdWidth] <= view_q.predecessor;
        rsp_q.rdata[ViewGenerationLsb+:GenWidth] <= view_q.generation;
        rsp_q.rdata[ViewJudgedLsb+:CapturesWidth] <= view_q.trial_judged;
        rsp_q.rdata[ViewRecordLsb+:$bits(view_q.trial_record)] <= view_q.trial_record;
      end
      if (ref_pending_q) begin
        rsp_q.valid <= 1'b1;
        rsp_q.rdata <= ctrl_regs_ref;
      end
      if (req_valid) begin
        if (req_aligned && view_hit && !req_write) begin
          view_pending_q <= 1'b1;
          view_q <= ctrl_regs_view[view_chain_field][view_beam_field];
        end else if (!regs_ctrl_ref_read) begin
          rsp_q.valid <= 1'b1;
          rsp_q.err <= !req_aligned || view_hit || ref_hit || !reg_known
              || (req_write && (!reg_writable || !value_ok));
          rsp_q.rdata <= (req_aligned && reg_known && !req_write) ? reg_rdata : '0;
        end
      end
    end
  end

  assign ctrl_regs_win_rsp = rsp_q;

  // Writes
  logic write_ok;
  assign write_ok = req_valid && req_write && req_aligned && reg_known && reg_writable && value_ok;
  assign count_clear = write_ok && req_offset == CountClearOffset && req_wdata[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      abort_q <= 1'b0;
      captures_q <= CapturesReset;
      trial_captures_q <= CapturesReset;
      margin_q <= '0;
      acp_tol_q <= '0;
      floor_q <= EnergyFloorReset;
      iter_timeout_q <= TimeoutReset;
      trial_timeout_q <= TimeoutReset;
      for (int c = 0; c < NumChains; c++) begin
        beam_enable_q[c] <= '0;
      end
    end else begin
      abort_q <= write_ok && req_offset == LoopCtrlOffset && req_wdata[1];
      if (write_ok) begin
        if (enable_hit) begin
          beam_enable_q[enable_index] <= req_wdata[NumBeams-1:0];
        end
        unique case (req_offset)
          LoopCtrlOffset: enable_q <= req_wdata[0];
          CapturesOffset: captures_q <= req_wdata[CapturesWidth-1:0];
          TrialCapturesOffset: trial_captures_q <= req_wdata[CapturesWidth-1:0];
          MarginOffset: margin_q <= req_wdata[LogWidth-1:0];
          AcpTolOffset: acp_tol_q <= req_wdata[LogWidth-1:0];
          FloorOffset: floor_q <= req_wdata[LogWidth-1:0];
          IterTimeoutOffset: iter_timeout_q <= req_wdata;
          TrialTimeoutOffset: trial_timeout_q <= req_wdata;
          default: ;
        endcase
      end
    end
  end

  // Counters saturate, and a clear wins over an event of the same clock
  assign counter_event[CountRollback] = ctrl_regs_event.rollback;
  assign counter_event[CountIterTimeout] = ctrl_regs_event.iteration_timeout;
  assign counter_event[CountTrialTimeout] = ctrl_regs_event.trial_timeout;
  assign counter_event[CountPivotFail] = ctrl_regs_event.pivot_fail;
  assign counter_event[CountSaturation] = ctrl_regs_event.saturation;
  assign counter_event[CountLowPower] = ctrl_regs_event.low_power;
  assign counter_event[CountDiscard] = ctrl_regs_event.discard;
  assign counter_event[CountDecline] = ctrl_regs_event.decline;
  assign counter_event[CountTrial] = ctrl_regs_event.trial;
  assign counter_event[CountAccept] = ctrl_regs_event.accept;
  assign counter_event[CountTrialNoref] = ctrl_regs_event.trial_noref;
  assign counter_event[CountNonfinite] = ctrl_regs_event.nonfinite;
  assign counter_event[CountEdgeLag] = ctrl_regs_event.edge_lag;
  assign counter_event[CountRefused] = ctrl_regs_event.refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NumCounters; i++) begin
        counter_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NumCounters; i++) begin
        if (count_clear) begin
          counter_q[i] <= '0;
        end else if (counter_event[i] && counter_q[i] != '1) begin
          counter_q[i] <= counter_q[i] + 1'b1;
        end
      end
    end
  end

  // Outcome of the last solve, cleared when a solve starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_pivot_q <= 1'b0;
      solve_nonfinite_q <= 1'b0;
    end else if (ctrl_regs_event.solve_start) begin
      solve_pivot_q <= 1'b0;
      solve_nonfinite_q <= 1'b0;
    end else begin
      if (ctrl_regs_event.pivot_fail) begin
        solve_pivot_q <= 1'b1;
      end
      if (ctrl_regs_event.nonfinite) begin
        solve_nonfinite_q <= 1'b1;
      end
    end
  end

  always_comb begin
    cfg_ctrl_loop.enable = enable_q;
    cfg_ctrl_loop.captures = captures_q;
    cfg_ctrl_loop.trial_captures = trial_captures_q;
    cfg_ctrl_loop.margin = margin_q;
    cfg_ctrl_loop.acp_tolerance = acp_tol_q;
    cfg_ctrl_loop.energy_floor = floor_q;
    cfg_ctrl_loop.iteration_timeout = iter_timeout_q;
    cfg_ctrl_loop.trial_timeout = trial_timeout_q;
    for (int c = 0; c < NumChains; c++) begin
      cfg_ctrl_loop.beam_enable[c] = beam_enable_q[c];
    end
  end

  assign cfg_ctrl_abort = abort_q;

endmodule
