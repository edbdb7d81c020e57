// Adaptation engine sizes, number formats and the records that pass between its units
package lbg_adapt_pkg;

  import lbg_pkg::*;
  import lbg_capture_pkg::*;

  // The package is the contract of every unit of the engine, and each unit uses only part of it
  /* verilator lint_off UNUSEDPARAM */

  // Processing window of a capture: processed sample i pairs reference sample
  // ProcRefStart + i with observation sample ProcRefStart + i + lag. The apply pass also
  // delivers the ApplyMargin processed samples on either side of 0 to N-1, which the error
  // low-pass needs.
  localparam int unsigned ProcMinSamples = 1024;
  localparam int unsigned ProcMaxSamples = 8064;
  localparam int unsigned ProcRefStart = 32;
  localparam int unsigned ApplyMargin = 18;
  localparam int unsigned SampleIndexWidth = $clog2(CaptureSamples);
  localparam int unsigned ProcCountWidth = SampleIndexWidth + 1;

  // Alignment
  localparam int unsigned AlignLags = 64;
  localparam int unsigned LagWidth = $clog2(AlignLags);
  localparam int unsigned FracWidth = 6;

  // Observation model
  localparam int unsigned PortsPerChain = 1 << PortWidth;
  localparam int unsigned EqTaps = 5;

  // Basis function (b, p), p = 1..5, is column b*NumOrders + p-1
  localparam int unsigned NumOrders = 5;
  localparam int unsigned NumBasis = NumBranches * NumOrders;
  localparam int unsigned BasisIndexWidth = $clog2(NumBasis);
  localparam int unsigned ShiftWidth = 4;

  // Normal equations. Matrix entry (r, c) with r <= c is accumulator entry
  // r*NumBasis - r*(r-1)/2 + (c - r) and holds sum(conj(phi_r) * phi_c), vector entry r is
  // entry MatrixEntries + r and holds sum(conj(phi_r) * e).
  localparam int unsigned MatrixEntries = NumBasis * (NumBasis + 1) / 2;
  localparam int unsigned AccumEntries = MatrixEntries + NumBasis;
  localparam int unsigned AccumIndexWidth = $clog2(AccumEntries);
  localparam int unsigned AccumWidth = 48;
  localparam int unsigned AccumMacs = 32;
  localparam int unsigned AccumClocksPerSample = 27;
  localparam int unsigned MaxCapturesPerIter = 4;

  // Clocks from an accepted accumulator read to its data, set by lbg_neq_accum
  localparam int unsigned AccumReadLatency = 3;

  // binary32 FMA, result = a*b + c, set by lbg_fp32_fma
  localparam int unsigned Fp32Width = 32;
  localparam int unsigned FmaTagWidth = 8;
  localparam int unsigned FmaLatency = 13;

  // Quality figures are base-2 logarithms in signed Q8.8. The channel filter is a symmetric
  // real FIR of 2*QualityTaps-1 taps given by its QualityTaps unique coefficients.
  localparam int unsigned LogWidth = 16;
  localparam int unsigned QualityTaps = 32;
  localparam int unsigned QualityCoefWidth = 18;

  typedef logic signed [LogWidth-1:0] lbg_log2_t;
  typedef logic [Fp32Width-1:0] lbg_fp32_t;

  typedef struct packed {
    lbg_fp32_t im;
    lbg_fp32_t re;
  } lbg_cfp32_t;

  // Complex block-floating value (re + j*im) * 2^exp, with max(|re|, |im|) in [2^16, 2^17)
  // unless the value is zero
  localparam int unsigned GainMantWidth = 18;
  localparam int unsigned GainExpWidth = 8;

  typedef struct packed {
    logic signed [GainExpWidth-1:0]  exp;
    logic signed [GainMantWidth-1:0] im;
    logic signed [GainMantWidth-1:0] re;
  } lbg_cgain_t;

  // What the alignment found in a capture
  typedef struct packed {
    logic [LagWidth-1:0]  lag;
    logic [FracWidth-1:0] frac;
    lbg_cgain_t           gain;
    lbg_cgain_t           gain_inv;
  } lbg_align_result_t;

  // Pass request to the capture reader: count samples from reference sample ref_first and
  // observation sample obs_first of one capture slot, taken on valid and ready
  typedef struct packed {
    logic                        valid;
    logic [CaptureSlotWidth-1:0] slot;
    logic [SampleIndexWidth-1:0] ref_first;
    logic [SampleIndexWidth-1:0] obs_first;
    logic [ProcCountWidth-1:0]   count;
  } lbg_pass_req_t;

  // One sample of a pass, x and u of the reference sample and o of the observation sample,
  // moved on valid and ready
  typedef struct packed {
    logic    valid;
    logic    first;
    logic    last;
    lbg_iq_t x;
    lbg_iq_t u;
    lbg_iq_t o;
  } lbg_pass_beat_t;

  // Main-lobe model output per processed sample, toward the quality monitor and accumulator
  typedef struct packed {
    logic    valid;
    logic    first;
    logic    last;
    lbg_iq_t x;
    lbg_iq_t ml;
    lbg_iq_t e;
  } lbg_ml_beat_t;

  // Accumulator input: x of reference samples ProcRefStart-7 on, the first seven beats are
  // history only (hist set, e unused), moved on valid and ready
  typedef struct packed {
    logic    valid;
    logic    hist;
    logic    last;
    lbg_iq_t x;
    lbg_iq_t e;
  } lbg_xe_beat_t;

  // Accumulator read port of the solver
  typedef struct packed {
    logic                       valid;
    logic [AccumIndexWidth-1:0] index;
  } lbg_accum_rd_req_t;

  typedef struct packed {
    logic                         valid;
    logic signed [AccumWidth-1:0] im;
    logic signed [AccumWidth-1:0] re;
  } lbg_accum_rd_rsp_t;

  // FMA issue port, result = a*b + c after FmaLatency clocks with the tag carried along
  typedef struct packed {
    logic                   valid;
    logic [FmaTagWidth-1:0] tag;
    lbg_fp32_t              a;
    lbg_fp32_t              b;
    lbg_fp32_t              c;
  } lbg_fma_req_t;

  typedef struct packed {
    logic                   valid;
    logic [FmaTagWidth-1:0] tag;
    lbg_fp32_t              result;
  } lbg_fma_rsp_t;

  // Quality of one capture
  typedef struct packed {
    lbg_log2_t nmse;
    lbg_log2_t acp;
    lbg_log2_t ref_energy;
  } lbg_quality_t;

  // Solver and accumulator configuration from the adaptation registers
  typedef struct packed {
    lbg_fp32_t                            regularization;
    lbg_fp32_t                            step_size;
    lbg_fp32_t                            pivot_threshold;
    logic [1:0]                           refine_steps;
    logic [NumOrders-1:0][ShiftWidth-1:0] order_shift;
    logic                                 auto_shift;
    logic [ProcCountWidth-1:0]            proc_samples;
  } lbg_solve_cfg_t;

  // Equalizer taps of one (chain, port), Q2.14. Tap k multiplies observation sample n+2-k.
  localparam int unsigned EqCentre = 2;
  typedef lbg_iq_t [EqTaps-1:0] lbg_eq_taps_t;

  // Reader to equalizer: the five observation samples of one beat (entry k is sample n+2-k)
  // with x and u. The equalized beat comes back EqLatency clocks later.
  typedef struct packed {
    logic                 valid;
    logic                 first;
    logic                 last;
    lbg_iq_t              x;
    lbg_iq_t              u;
    lbg_iq_t [EqTaps-1:0] o;
  } lbg_eq_in_t;

  localparam int unsigned EqLatency = 7;

  // Flags of an error-stage beat beside its raw error: the beat completes a filter span, that
  // span is the pass's first, and the beat is the pass's last
  typedef struct packed {
    logic output_beat;
    logic output_first;
    logic last;
  } lbg_obs_tag_t;

  // Clocks from taking the beat that completes a filter span (processed sample i + 18) to the
  // main-lobe beat of processed sample i
  localparam int unsigned ErrorLatency = 19;

  // Pass of the seven x history samples that precede processed sample 0
  localparam int unsigned HistSamples = 7;

  typedef logic signed [QualityTaps-1:0][QualityCoefWidth-1:0] lbg_quality_taps_t;

  // One bit per capture slot, and one per chain and beam, toward the capture engine
  typedef logic [CaptureSlots-1:0] lbg_slot_mask_t;
  typedef logic [NumChains-1:0][NumBeams-1:0] lbg_beam_mask_t;

  // Register window of the engine, 0x08000 to 0x0BFFF. Address bits 13:12 pick the block.
  localparam logic [ApbAddrWidth-1:0] AdaptWinBase = 20'h08000;
  localparam logic [ApbAddrWidth-1:0] AdaptWinSize = 20'h04000;
  localparam int unsigned AdaptBlockLsb = 12;
  localparam int unsigned AdaptBlockWidth = 2;

  typedef enum logic [AdaptBlockWidth-1:0] {
    AdaptBlockRegs   = 2'd0,
    AdaptBlockEq     = 2'd1,
    AdaptBlockWeight = 2'd2,
    AdaptBlockFilter = 2'd3
  } lbg_adapt_block_e;

  // Defaults of the adaptation registers
  localparam logic [ProcCountWidth-1:0] ProcSamplesReset = ProcCountWidth'(ProcMaxSamples);
  localparam lbg_fp32_t StepSizeReset = 32'h3F80_0000;
  localparam logic [1:0] RefineStepsReset = 2'd2;

  /* verilator lint_on UNUSEDPARAM */

  // Leading zeros of a byte, 8 when it is empty, shared by the FMA stages
  function automatic logic [3:0] lead_zeros_8(input logic [7:0] value);
    logic [2:0] nibble_high;
    logic [2:0] nibble_low;
    casez (value[7:4])
      4'b1???: nibble_high = 3'd0;
      4'b01??: nibble_high = 3'd1;
      4'b001?: nibble_high = 3'd2;
      4'b0001: nibble_high = 3'd3;
      default: nibble_high = 3'd4;
    endcase
    casez (value[3:0])
      4'b1???: nibble_low = 3'd0;
      4'b01??: nibble_low = 3'd1;
      4'b001?: nibble_low = 3'd2;
      4'b0001: nibble_low = 3'd3;
      default: nibble_low = 3'd4;
    endcase
    if (value[7:4] != '0) begin
      lead_zeros_8 = {1'b0, nibble_high};
    end else begin
      lead_zeros_8 = 4'd4 + {1'b0, nibble_low};
    end
  endfunction

  // Leading zeros of a nonzero 16-bit group
  function automatic logic [3:0] lead_zeros_16(input logic [15:0] value);
    if (value[15:8] != '0) begin
      lead_zeros_16 = lead_zeros_8(value[15:8]);
    end else begin
      lead_zeros_16 = 4'd8 | lead_zeros_8(value[7:0]);
    end
  endfunction

endpackage
