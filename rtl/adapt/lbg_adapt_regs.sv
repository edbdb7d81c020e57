// Registers and windows of the adaptation engine
//
// We answer the engine's part of the APB map: control, status and the solver settings, the
// results of every capture slot, and the equalizer, weight and channel-filter windows. The
// weights live in a RAM that the engine reads once per capture and that has priority over the
// window, so a weight access that meets the engine's read waits one clock. Everything a capture
// uses is copied in the clock after its take, so later writes go to the next capture.
module lbg_adapt_regs
  import lbg_pkg::*;
  import lbg_capture_pkg::*;
  import lbg_adapt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register bank window
    input  lbg_win_req_t regs_adapt_win_req,
    output lbg_win_rsp_t adapt_regs_win_rsp,

    // Take and results from the sequencer
    input logic                                     engine_cfg_take,
    input logic              [CaptureSlotWidth-1:0] engine_cfg_take_slot,
    input lbg_capture_rec_t                         engine_cfg_take_rec,
    input logic                                     engine_cfg_busy,
    input logic              [    CaptureSlots-1:0] engine_cfg_slot_busy,
    input logic                                     engine_cfg_result_write,
    input logic              [CaptureSlotWidth-1:0] engine_cfg_result_slot,
    input lbg_align_result_t                        engine_cfg_align,
    input logic                                     engine_cfg_no_peak,
    input logic                                     engine_cfg_no_gain,
    input logic                                     engine_cfg_edge,
    input lbg_quality_t                             engine_cfg_quality,
    input logic              [   LutIndexWidth-1:0] accum_cfg_k_max,

    // Settings
    output logic                                   cfg_engine_measure,
    output logic              [ProcCountWidth-1:0] cfg_engine_count,
    output lbg_eq_taps_t                           cfg_engine_eq_taps,
    output lbg_iq_t                                cfg_engine_weight,
    output lbg_quality_taps_t                      cfg_engine_quality_taps,
    output lbg_solve_cfg_t                         cfg_engine_solve
);

  localparam int unsigned DataWidth = ApbDataWidth;
  localparam int unsigned OffsetWidth = AdaptBlockLsb;
  localparam int unsigned WordLsb = 2;
  localparam int unsigned RegWordWidth = OffsetWidth - WordLsb;
  localparam int unsigned ChainBits = (NumChains > 1) ? $clog2(NumChains) : 1;
  localparam int unsigned WeightEntries = NumChains * NumBeams * PortsPerChain;
  localparam int unsigned WeightIndexWidth = $clog2(WeightEntries);
  localparam int unsigned TapIndexWidth = $clog2(EqTaps);
  localparam int unsigned FilterIndexWidth = $clog2(QualityTaps);
  localparam int unsigned RefineWidth = 2;
  localparam int unsigned ShiftFieldWidth = NumOrders * ShiftWidth;
  localparam int unsigned AutoShiftBit = 20;
  localparam int unsigned SlotFieldLsb = 4;
  localparam int unsigned FracFieldLsb = 8;
  localparam int unsigned StepSignBit = Fp32Width - 1;
  localparam int unsigned StepExpLsb = 23;
  localparam int unsigned StepExpWidth = 8;

  // Register words, offsets from 0x08000 in words
  localparam logic [RegWordWidth-1:0] CtrlWord = 10'h000;
  localparam logic [RegWordWidth-1:0] StatusWord = 10'h001;
  localparam logic [RegWordWidth-1:0] CountWord = 10'h002;
  localparam logic [RegWordWidth-1:0] RegularizationWord = 10'h004;
  localparam logic [RegWordWidth-1:0] StepWord = 10'h005;
  localparam logic [RegWordWidth-1:0] PivotWord = 10'h006;
  localparam logic [RegWordWidth-1:0] RefineWord = 10'h007;
  localparam logic [RegWordWidth-1:0] ShiftWord = 10'h008;
  localparam logic [RegWordWidth-1:0] AccumStatusWord = 10'h009;

  // Results of slot s from offset 0x100 + 0x20*s
  localparam int unsigned ResultLsb = 5;
  localparam int unsigned ResultWords = 8;
  localparam int unsigned ResultWordWidth = $clog2(ResultWords);
  localparam logic [OffsetWidth-1:0] ResultBase = 12'h100;
  localparam logic [OffsetWidth-1:0] ResultEnd = ResultBase + OffsetWidth'(CaptureSlots << ResultLsb);

  typedef enum logic [ResultWordWidth-1:0] {
    ResStatus  = 3'd0,
    ResAlign   = 3'd1,
    ResGainI   = 3'd2,
    ResGainQ   = 3'd3,
    ResGainExp = 3'd4,
    ResNmse    = 3'd5,
    ResAcp     = 3'd6,
    ResEnergy  = 3'd7
  } result_word_e;

  // Equalizer window: tap bits 4:2, port 6:5, chain 8:7
  localparam int unsigned EqTapLsb = 2;
  localparam int unsigned EqPortLsb = 5;
  localparam int unsigned EqChainLsb = 7;
  localparam int unsigned EqTopLsb = 9;

  // Weight window: port bits 3:2, beam 7:4, chain 9:8
  localparam int unsigned WeightPortLsb = 2;
  localparam int unsigned WeightBeamLsb = 4;
  localparam int unsigned WeightChainLsb = 8;
  localparam int unsigned WeightTopLsb = 10;
  localparam int unsigned BeamFieldWidth = WeightChainLsb - WeightBeamLsb;

  // Filter window: coefficient bits 6:2
  localparam int unsigned FilterTopLsb = WordLsb + FilterIndexWidth;

  localparam logic [ProcCountWidth-1:0] CountMin = ProcCountWidth'(ProcMinSamples);
  localparam logic [ProcCountWidth-1:0] CountMax = ProcCountWidth'(ProcMaxSamples);
  localparam lbg_iq_t UnityTap = '{q: 16'sh0000, i: 16'sh4000};

  // Suggested channel filter of the quality monitor section, h[0] to h[31]
  localparam logic signed [QualityCoefWidth-1:0] FilterReset[QualityTaps] = '{
      36,
      -46,
      -56,
      80,
      113,
      -108,
      -213,
      110,
      361,
      -53,
      -551,
      -101,
      754,
      392,
      -919,
      -850,
      970,
      1486,
      -804,
      -2283,
      295,
      3195,
      723,
      -4144,
      -2504,
      5034,
      5627,
      -5763,
      -12169,
      6242,
      41123,
      59127
  };

  typedef struct packed {
    logic                 valid;
    logic                 no_peak;
    logic                 no_gain;
    logic                 edge_lag;
    logic [LagWidth-1:0]  lag;
    logic [FracWidth-1:0] frac;
    lbg_cgain_t           gain;
    lbg_quality_t         quality;
  } result_t;

  // Request decode
  logic                                     req_write;
  logic              [    ApbAddrWidth-1:0] req_addr;
  logic              [       DataWidth-1:0] req_wdata;
  lbg_adapt_block_e                         req_block;
  logic              [     OffsetWidth-1:0] req_offset;
  logic              [    RegWordWidth-1:0] req_word;
  logic                                     req_aligned;

  logic              [       ChainBits-1:0] eq_chain;
  logic              [       PortWidth-1:0] eq_port;
  logic              [   TapIndexWidth-1:0] eq_tap;
  logic              [       ChainBits-1:0] eq_chain_index;
  logic              [   TapIndexWidth-1:0] eq_tap_index;
  logic              [       ChainBits-1:0] take_chain_index;
  logic                                     eq_hit;
  logic              [       ChainBits-1:0] weight_chain;
  logic              [  BeamFieldWidth-1:0] weight_beam;
  logic              [       PortWidth-1:0] weight_port;
  logic                                     weight_hit;
  logic              [FilterIndexWidth-1:0] filter_index;
  logic                                     filter_hit;
  logic                                     result_hit;
  logic              [CaptureSlotWidth-1:0] result_slot;
  result_word_e                             result_word;

  logic                                     reg_known;
  logic                                     reg_writable;
  logic                                     count_in_range;
  logic                                     step_valid;
  logic                                     access_ok;
  logic                                     flop_write;
  logic                                     flop_answer;
  logic              [       DataWidth-1:0] flop_rdata;

  // Weight RAM
  logic                                     weight_access;
  logic                                     weight_wait_q;
  logic                                     weight_wait_write_q;
  logic              [WeightIndexWidth-1:0] weight_wait_index_q;
  logic              [       DataWidth-1:0] weight_wait_wdata_q;
  logic              [WeightIndexWidth-1:0] weight_index;
  logic                                     window_ram_op;
  logic                                     window_ram_write;
  logic              [WeightIndexWidth-1:0] window_ram_index;
  logic              [       DataWidth-1:0] window_ram_wdata;
  logic                                     window_ram_read_q;
  logic                                     ram_en;
  logic                                     ram_write;
  logic              [WeightIndexWidth-1:0] ram_addr;
  logic              [       DataWidth-1:0] ram_wdata;
  logic              [       DataWidth-1:0] ram_rdata;
  logic              [WeightIndexWidth-1:0] take_weight_index;

  // Storage
  logic                                     measure_q;
  logic              [  ProcCountWidth-1:0] count_q;
  lbg_fp32_t                                regularization_q;
  lbg_fp32_t                                step_q;
  lbg_fp32_t                                pivot_q;
  logic              [     RefineWidth-1:0] refine_q;
  logic              [ ShiftFieldWidth-1:0] shift_q;
  logic                                     auto_shift_q;
  logic              [CaptureSlotWidth-1:0] last_slot_q;
  lbg_eq_taps_t                             eq_q                [   NumChains] [PortsPerChain];
  logic signed       [QualityCoefWidth-1:0] filter_q            [ QualityTaps];
  result_t                                  result_q            [CaptureSlots];

  // Settings of the capture under way
  logic                                     take_q;
  logic                                     weight_load_q;
  lbg_chain_id_t                            take_chain_q;
  lbg_beam_id_t                             take_beam_q;
  logic              [       PortWidth-1:0] take_port_q;
  logic              [  ProcCountWidth-1:0] job_count_q;
  lbg_eq_taps_t                             job_eq_q;
  lbg_iq_t                                  job_weight_q;
  lbg_quality_taps_t                        job_filter_q;

  lbg_win_rsp_t                             rsp_q;

  // Decode
  assign req_addr = regs_adapt_win_req.addr;
  assign req_wdata = regs_adapt_win_req.wdata;
  assign req_write = regs_adapt_win_req.valid && regs_adapt_win_req.write;
  assign req_block = lbg_adapt_block_e'(req_addr[AdaptBlockLsb+:AdaptBlockWidth]);
  assign req_offset = req_addr[OffsetWidth-1:0];
  assign req_word = req_offset[OffsetWidth-1:WordLsb];
  assign req_aligned = req_offset[WordLsb-1:0] == '0;

  assign eq_chain = ChainBits'(req_offset[EqChainLsb+:2]);
  assign eq_port = req_offset[EqPortLsb+:PortWidth];
  assign eq_tap = req_offset[EqTapLsb+:TapIndexWidth];

  // Array indices stay inside the arrays also when the access misses
  assign eq_chain_index = eq_hit ? eq_chain : '0;
  assign eq_tap_index = eq_hit ? eq_tap : '0;
  assign take_chain_index = 32'(take_chain_q) < NumChains ? ChainBits'(take_chain_q) : '0;
  assign eq_hit = req_block == AdaptBlockEq && req_offset[OffsetWidth-1:EqTopLsb] == '0 &&
      32'(req_offset[EqChainLsb+:2]) < NumChains && 32'(eq_tap) < EqTaps;

  assign weight_chain = ChainBits'(req_offset[WeightChainLsb+:2]);
  assign weight_beam = req_offset[WeightBeamLsb+:BeamFieldWidth];
  assign weight_port = req_offset[WeightPortLsb+:PortWidth];
  assign weight_hit = req_block == AdaptBlockWeight &&
      req_offset[OffsetWidth-1:WeightTopLsb] == '0 &&
      32'(req_offset[WeightChainLsb+:2]) < NumChains && 32'(weight_beam) < NumBeams;

  assign filter_index = req_offset[WordLsb+:FilterIndexWidth];
  assign filter_hit = req_block == AdaptBlockFilter && req_offset[OffsetWidth-1:FilterTopLsb] == '0;

  assign result_hit = req_block == AdaptBlockRegs && req_offset >= ResultBase &&
      req_offset < ResultEnd;
  assign result_slot = CaptureSlotWidth'((req_offset - ResultBase) >> ResultLsb);
  assign result_word = result_word_e'(req_offset[WordLsb+:ResultWordWidth]);

  always_comb begin
    reg_known = 1'b0;
    reg_writable = 1'b0;
    if (req_block == AdaptBlockRegs && !result_hit) begin
      unique case (req_word)
        CtrlWord, CountWord, RegularizationWord, StepWord, PivotWord, RefineWord, ShiftWord: begin
          reg_known = 1'b1;
          reg_writable = 1'b1;
        end
        StatusWord, AccumStatusWord: reg_known = 1'b1;
        default: reg_known = 1'b0;
      endcase
    end
  end

  assign count_in_range = req_wdata[ProcCountWidth-1:0] >= CountMin &&
      req_wdata[ProcCountWidth-1:0] <= CountMax;

  // A step must be a finite binary32 that is not negative, so -0 passes
  assign step_valid = req_wdata[StepExpLsb+:StepExpWidth] != '1
      && (!req_wdata[StepSignBit] || req_wdata[StepSignBit-1:0] == '0);

  always_comb begin
    if (!req_aligned) begin
      access_ok = 1'b0;
    end else if (eq_hit || filter_hit || weight_hit) begin
      access_ok = 1'b1;
    end else if (result_hit) begin
      access_ok = !regs_adapt_win_req.write;
    end else if (reg_known) begin
      access_ok = !regs_adapt_win_req.write ||
          (reg_writable && (req_word != CountWord || count_in_range)
           && (req_word != StepWord || step_valid));
    end else begin
      access_ok = 1'b0;
    end
  end

  assign weight_access = regs_adapt_win_req.valid && access_ok && weight_hit;
  assign flop_answer = regs_adapt_win_req.valid && !weight_access;
  assign flop_write = req_write && access_ok && !weight_hit;

  // Read data of the flop registers and windows, as in clock Q
  always_comb begin
    flop_rdata = '0;
    if (eq_hit) begin
      for (int k = 0; k < EqTaps; k++) begin
        if (eq_tap_index == TapIndexWidth'(k)) begin
          flop_rdata = eq_q[eq_chain_index][eq_port][k];
        end
      end
    end else if (filter_hit) begin
      flop_rdata[QualityCoefWidth-1:0] = filter_q[filter_index];
    end else if (result_hit) begin
      unique case (result_word)
        ResStatus: begin
          flop_rdata[0] = result_q[result_slot].valid;
          flop_rdata[1] = engine_cfg_slot_busy[result_slot];
          flop_rdata[2] = result_q[result_slot].no_peak;
          flop_rdata[3] = result_q[result_slot].no_gain;
          flop_rdata[4] = result_q[result_slot].edge_lag;
        end
        ResAlign: begin
          flop_rdata[LagWidth-1:0] = result_q[result_slot].lag;
          flop_rdata[FracFieldLsb+:FracWidth] = result_q[result_slot].frac;
        end
        ResGainI: flop_rdata[GainMantWidth-1:0] = result_q[result_slot].gain.re;
        ResGainQ: flop_rdata[GainMantWidth-1:0] = result_q[result_slot].gain.im;
        ResGainExp: flop_rdata[GainExpWidth-1:0] = result_q[result_slot].gain.exp;
        ResNmse: flop_rdata[LogWidth-1:0] = result_q[result_slot].quality.nmse;
        ResAcp: flop_rdata[LogWidth-1:0] = result_q[result_slot].quality.acp;
        ResEnergy: flop_rdata[LogWidth-1:0] = result_q[result_slot].quality.ref_energy;
        default: flop_rdata = '0;
      endcase
    end else begin
      unique case (req_word)
        CtrlWord: flop_rdata[0] = measure_q;
        StatusWord: begin
          flop_rdata[0] = engine_cfg_busy;
          flop_rdata[SlotFieldLsb+:CaptureSlotWidth] = last_slot_q;
        end
        CountWord: flop_rdata[ProcCountWidth-1:0] = count_q;
        RegularizationWord: flop_rdata = regularization_q;
        StepWord: flop_rdata = step_q;
        PivotWord: flop_rdata = pivot_q;
        RefineWord: flop_rdata[RefineWidth-1:0] = refine_q;
        ShiftWord: begin
          flop_rdata[ShiftFieldWidth-1:0] = shift_q;
          flop_rdata[AutoShiftBit] = auto_shift_q;
        end
        AccumStatusWord: flop_rdata[LutIndexWidth-1:0] = accum_cfg_k_max;
        default: flop_rdata = '0;
      endcase
    end
  end

  // Control and solver registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      measure_q <= 1'b1;
      count_q <= ProcSamplesReset;
      regularization_q <= '0;
      step_q <= StepSizeReset;
      pivot_q <= '0;
      refine_q <= RefineStepsReset;
      shift_q <= '0;
      auto_shift_q <= 1'b0;
    end else if (flop_write && req_block == AdaptBlockRegs) begin
      unique case (req_word)
        CtrlWord: measure_q <= req_wdata[0];
        CountWord: count_q <= req_wdata[ProcCountWidth-1:0];
        RegularizationWord: regularization_q <= req_wdata;
        StepWord: step_q <= req_wdata;
        PivotWord: pivot_q <= req_wdata;
        RefineWord: refine_q <= req_wdata[RefineWidth-1:0];
        ShiftWord: begin
          shift_q <= req_wdata[ShiftFieldWidth-1:0];
          auto_shift_q <= req_wdata[AutoShiftBit];
        end
        default: ;
      endcase
    end
  end

  // Equalizer taps, the identity after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumChains; c++) begin
        for (int p = 0; p < PortsPerChain; p++) begin
          for (int k = 0; k < EqTaps; k++) begin
            eq_q[c][p][k] <= (k == EqCentre) ? UnityTap : '0;
          end
        end
      end
    end else if (flop_write && eq_hit) begin
      eq_q[eq_chain_index][eq_port][eq_tap_index] <= req_wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < QualityTaps; k++) begin
        filter_q[k] <= FilterReset[k];
      end
    end else if (flop_write && filter_hit) begin
      filter_q[filter_index] <= req_wdata[QualityCoefWidth-1:0];
    end
  end

  // Weight RAM, the engine's read first
  assign weight_index = WeightIndexWidth'(
      (32'(weight_chain) * NumBeams + 32'(weight_beam)) * PortsPerChain + 32'(weight_port));
  assign take_weight_index = WeightIndexWidth'(
      (32'(take_chain_q) * NumBeams + 32'(take_beam_q)) * PortsPerChain + 32'(take_port_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_wait_q <= 1'b0;
    end else begin
      weight_wait_q <= weight_access && take_q;
    end
  end

  always_ff @(posedge clk) begin
    if (weight_access) begin
      weight_wait_write_q <= regs_adapt_win_req.write;
      weight_wait_index_q <= weight_index;
      weight_wait_wdata_q <= req_wdata;
    end
  end

  always_comb begin
    if (weight_wait_q) begin
      window_ram_op = 1'b1;
      window_ram_write = weight_wait_write_q;
      window_ram_index = weight_wait_index_q;
      window_ram_wdata = weight_wait_wdata_q;
    end else begin
      window_ram_op = weight_access && !take_q;
      window_ram_write = regs_adapt_win_req.write;
      window_ram_index = weight_index;
      window_ram_wdata = req_wdata;
    end
  end

  assign ram_en = take_q || window_ram_op;
  assign ram_write = !take_q && window_ram_write;
  assign ram_addr = take_q ? take_weight_index : window_ram_index;
  assign ram_wdata = window_ram_wdata;

  lbg_ram_1rw #(
      .Depth(WeightEntries),
      .Width(DataWidth)
  ) u_weights (
      .clk  (clk),
      .en   (ram_en),
      .write(ram_write),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_ram_read_q <= 1'b0;
    end else begin
      window_ram_read_q <= window_ram_op && !window_ram_write && !take_q;
    end
  end

  // Answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else begin
      rsp_q.valid <= (flop_answer) || (window_ram_op && window_ram_write && !take_q) ||
          window_ram_read_q;
      rsp_q.err <= flop_answer && !access_ok;
      if (window_ram_read_q) begin
        rsp_q.rdata <= ram_rdata;
      end else if (flop_answer && access_ok && !regs_adapt_win_req.write) begin
        rsp_q.rdata <= flop_rdata;
      end else begin
        rsp_q.rdata <= '0;
      end
    end
  end

  assign adapt_regs_win_rsp = rsp_q;

  // Take: the slot's results go invalid now, the settings are copied in the next clock and the
  // weight one clock later from the RAM
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= 1'b0;
      weight_load_q <= 1'b0;
      last_slot_q <= '0;
    end else begin
      take_q <= engine_cfg_take;
      weight_load_q <= take_q;
      if (engine_cfg_take) begin
        last_slot_q <= engine_cfg_take_slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (engine_cfg_take) begin
      take_chain_q <= engine_cfg_take_rec.chain;
      take_beam_q  <= engine_cfg_take_rec.beam;
      take_port_q  <= engine_cfg_take_rec.port;
    end
    if (take_q) begin
      job_count_q <= count_q;
      job_eq_q <= eq_q[take_chain_index][take_port_q];
      for (int k = 0; k < QualityTaps; k++) begin
        job_filter_q[k] <= filter_q[k];
      end
    end
    if (weight_load_q) begin
      job_weight_q <= ram_rdata;
    end
  end

  // Results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < CaptureSlots; s++) begin
        result_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < CaptureSlots; s++) begin
        if (engine_cfg_result_write && engine_cfg_result_slot == CaptureSlotWidth'(s)) begin
          result_q[s].valid <= 1'b1;
          result_q[s].no_peak <= engine_cfg_no_peak;
          result_q[s].no_gain <= engine_cfg_no_gain;
          result_q[s].edge_lag <= engine_cfg_edge;
          result_q[s].lag <= engine_cfg_align.lag;
          result_q[s].frac <= engine_cfg_align.frac;
          result_q[s].gain <= engine_cfg_align.gain;
          result_q[s].quality <= engine_cfg_quality;
        end else if (engine_cfg_take && engine_cfg_take_slot == CaptureSlotWidth'(s)) begin
          result_q[s].valid <= 1'b0;
        end
      end
    end
  end

  // Settings
  assign cfg_engine_measure = measure_q;
  assign cfg_engine_count = job_count_q;
  assign cfg_engine_eq_taps = job_eq_q;
  assign cfg_engine_weight = job_weight_q;
  assign cfg_engine_quality_taps = job_filter_q;

  always_comb begin
    cfg_engine_solve.regularization = regularization_q;
    cfg_engine_solve.step_size = step_q;
    cfg_engine_solve.pivot_threshold = pivot_q;
    cfg_engine_solve.refine_steps = refine_q;
    cfg_engine_solve.order_shift = shift_q;
    cfg_engine_solve.auto_shift = auto_shift_q;
    cfg_engine_solve.proc_samples = count_q;
  end

  // The bank forwards only this unit's range, so the upper address bits carry no choice, and
  // the results keep neither the record's slot and generation nor 1/g
  logic unused_addr;
  assign unused_addr = ^{req_addr[ApbAddrWidth-1:AdaptBlockLsb+AdaptBlockWidth],
                         engine_cfg_take_rec.beam_slot, engine_cfg_take_rec.generation,
                         engine_cfg_align.gain_inv};

endmodule
