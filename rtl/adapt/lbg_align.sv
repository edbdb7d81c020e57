// Time and gain alignment of one capture against the actuator output u
//
// Four correlation passes on 16 complex MACs give c(k) for 64 lags, and six refinement passes
// compare the correlation of two Farrow-delayed copies of the observation with the best so
// far, halving the step from 32/64 to 1/64 sample. A gain pass then accumulates G and E for
// the gain fit, and after the apply pulse a last pass streams the delayed observation beside
// x and u to the observation model through a credited FIFO, with ApplyMargin samples either
// side of the processed ones for the error low-pass.
module lbg_align
  import lbg_pkg::*;
  import lbg_capture_pkg::*;
  import lbg_adapt_pkg::*;
  import lbg_farrow_coeffs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        adapt_align_start,
    input logic [CaptureSlotWidth-1:0] adapt_align_slot,
    input logic [  ProcCountWidth-1:0] adapt_align_count,
    input logic                        adapt_align_apply,
    input logic                        adapt_align_abort,

    output logic              align_adapt_done,
    output lbg_align_result_t align_adapt_result,
    output logic              align_adapt_no_peak,
    output logic              align_adapt_no_gain,
    output logic              align_adapt_edge,
    output logic              align_adapt_busy,

    output lbg_pass_req_t  align_reader_req,
    input  logic           reader_align_req_ready,
    input  lbg_pass_beat_t reader_align_beat,
    output logic           align_reader_beat_ready,

    output lbg_pass_beat_t align_model_beat,
    input  logic           model_align_beat_ready
);

  localparam int unsigned SearchSamples = 1024;
  localparam int unsigned CorrMacs = 16;
  localparam int unsigned CorrPasses = AlignLags / CorrMacs;
  localparam int unsigned CorrPassWidth = $clog2(CorrPasses);
  localparam int unsigned CorrMacWidth = $clog2(CorrMacs);
  localparam int unsigned RefineSteps = 6;
  localparam int unsigned StepWidth = $clog2(RefineSteps);
  localparam int unsigned SelectEntries = CorrMacs + 1;
  localparam int unsigned SelectIndexWidth = $clog2(SelectEntries);
  localparam int unsigned CorrWidth = 45;
  localparam int unsigned FineBits = 2;
  localparam int unsigned MacAWidth = SampleWidth + FineBits;
  localparam int unsigned PositionWidth = LagWidth + FracWidth;
  localparam int unsigned FillBeats = FarrowTaps - 1;
  localparam int unsigned FarrowLatency = $clog2(FarrowTaps) + 4;
  localparam int unsigned ApplyFifoDepth = 16;
  localparam int unsigned CreditWidth = $clog2(ApplyFifoDepth + 1);

  // Clocks from the last beat of a pass to settled MAC sums. The correlation passes keep the
  // drain that the timing of the specification states for them, five clocks more than needed.
  localparam int unsigned FarrowDrainClocks = FarrowLatency + 6;
  localparam int unsigned CorrDrainClocks = 11;
  localparam int unsigned DrainWidth = $clog2(FarrowDrainClocks + 1);

  // A Farrow output is paired with the reference of the beat before the one that completes it,
  // so the apply pass can start at reference sample 0
  localparam int unsigned FarrowRefStart = ProcRefStart - FillBeats + 1;
  localparam int unsigned FarrowObsStart = ProcRefStart - FarrowCentre;
  localparam logic [SampleIndexWidth-1:0] CorrRefFirst = SampleIndexWidth'(ProcRefStart);
  localparam logic [SampleIndexWidth-1:0] FarrowRefFirst = SampleIndexWidth'(FarrowRefStart);
  localparam logic [SampleIndexWidth-1:0] FarrowObsFirst = SampleIndexWidth'(FarrowObsStart);
  localparam logic [SampleIndexWidth-1:0] ApplyRefFirst =
      SampleIndexWidth'(FarrowRefStart - ApplyMargin);
  localparam logic [SampleIndexWidth-1:0] ApplyObsFirst =
      SampleIndexWidth'(FarrowObsStart - ApplyMargin);
  localparam logic [ProcCountWidth-1:0] CorrBeats = ProcCountWidth'(SearchSamples + CorrMacs - 1);
  localparam logic [ProcCountWidth-1:0] RefineBeats = ProcCountWidth'(SearchSamples + FillBeats);
  localparam logic [ProcCountWidth-1:0] ApplyExtraBeats =
      ProcCountWidth'(2 * ApplyMargin + FillBeats);
  localparam logic [LagWidth-1:0] LastLag = LagWidth'(AlignLags - 1);
  localparam logic [ProcCountWidth-1:0] SearchLimit = ProcCountWidth'(SearchSamples);
  localparam logic [ProcCountWidth-1:0] FillLimit = ProcCountWidth'(FillBeats);
  localparam logic [PositionWidth-1:0] FirstStep = PositionWidth'(1 << (FracWidth - 1));
  localparam logic [SelectIndexWidth-1:0] CorrLast = SelectIndexWidth'(CorrMacs);
  localparam logic [SelectIndexWidth-1:0] RefineLast = SelectIndexWidth'(2);
  localparam logic [CreditWidth-1:0] CreditsFull = CreditWidth'(ApplyFifoDepth);

  typedef enum logic [3:0] {
    AlignIdle    = 4'd0,
    AlignSetup   = 4'd1,
    AlignRequest = 4'd2,
    AlignStream  = 4'd3,
    AlignDrain   = 4'd4,
    AlignSelect  = 4'd5,
    AlignFit     = 4'd6,
    AlignWait    = 4'd7,
    AlignFlush   = 4'd8
  } align_state_e;

  typedef enum logic [1:0] {
    PassCorr   = 2'd0,
    PassRefine = 2'd1,
    PassGain   = 2'd2,
    PassApply  = 2'd3
  } align_pass_e;

  typedef logic signed [CorrWidth-1:0] corr_t;

  // Apply-pass beat as it waits in the FIFO
  typedef struct packed {
    logic    first;
    logic    last;
    lbg_iq_t x;
    lbg_iq_t u;
    lbg_iq_t o;
  } apply_beat_t;

  // Control
  align_state_e                             state_q;
  align_pass_e                              kind_q;
  logic              [   CorrPassWidth-1:0] pass_q;
  logic              [       StepWidth-1:0] step_q;
  logic              [CaptureSlotWidth-1:0] slot_q;
  logic              [  ProcCountWidth-1:0] count_q;
  lbg_pass_req_t                            req_q;
  logic              [  ProcCountWidth-1:0] beats_q;
  logic              [  ProcCountWidth-1:0] beat_index_q;
  logic                                     beat_ready_q;
  logic              [      DrainWidth-1:0] drain_q;
  logic              [     CreditWidth-1:0] credit_q;
  logic                                     done_q;

  // Search results
  logic              [   PositionWidth-1:0] position_q;
  corr_t                                    best_re_q;
  corr_t                                    best_im_q;
  logic              [   PositionWidth-1:0] candidate_low_q;
  logic              [   PositionWidth-1:0] candidate_high_q;
  logic                                     low_member_q;
  logic                                     straddle_q;
  logic              [       FracWidth-1:0] frac_low_q;
  logic              [       FracWidth-1:0] frac_high_q;
  lbg_align_result_t                        result_q;
  logic                                     no_peak_q;
  logic                                     no_gain_q;
  logic                                     edge_q;

  logic                                     beat_accept;
  logic                                     beat_final;
  logic                                     select_start;
  logic                                     select_done;
  logic              [SelectIndexWidth-1:0] select_winner;
  logic                                     gain_start;
  logic                                     gain_done;
  lbg_cgain_t                               gain_value;
  lbg_cgain_t                               gain_inverse;
  logic                                     gain_zero;
  logic                                     fifo_push;
  logic                                     fifo_pop;
  logic                                     fifo_empty;
  apply_beat_t                              fifo_head;
  logic                                     charge;
  logic              [     CreditWidth-1:0] credit_d;

  // Refinement candidates of the step in setup
  logic              [   PositionWidth-1:0] step_size;
  logic              [   PositionWidth-1:0] next_low;
  logic              [   PositionWidth-1:0] next_high;
  logic                                     next_straddle;
  logic              [        LagWidth-1:0] corr_lag;
  logic              [        LagWidth-1:0] position_lag;

  assign position_lag = position_q[PositionWidth-1-:LagWidth];
  assign step_size = FirstStep >> step_q;
  assign next_low = (position_q >= step_size) ? position_q - step_size : '0;
  assign next_high = position_q + step_size;
  assign next_straddle = next_high[PositionWidth-1-:LagWidth] != next_low[PositionWidth-1-:LagWidth];

  assign beat_accept = reader_align_beat.valid && beat_ready_q;
  assign beat_final = beat_accept && (beat_index_q == beats_q - 1'b1);

  // Accumulators and the u line are cleared in the request clock, before any beat can arrive
  logic pass_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_clear_q <= 1'b0;
    end else begin
      pass_clear_q <= (state_q == AlignSetup) || adapt_align_abort;
    end
  end

  // Pass sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= AlignIdle;
      kind_q  <= PassCorr;
      pass_q  <= '0;
      step_q  <= '0;
      slot_q  <= '0;
      count_q <= '0;
      drain_q <= '0;
      done_q  <= 1'b0;
    end else if (adapt_align_abort) begin
      state_q <= AlignIdle;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        AlignIdle, AlignWait: begin
          if (adapt_align_start) begin
            state_q <= AlignSetup;
            kind_q  <= PassCorr;
            pass_q  <= '0;
            step_q  <= '0;
            slot_q  <= adapt_align_slot;
            count_q <= adapt_align_count;
          end else if (adapt_align_apply && state_q == AlignWait) begin
            state_q <= AlignSetup;
            kind_q  <= PassApply;
          end
        end
        AlignSetup: begin
          state_q <= AlignRequest;
        end
        AlignRequest: begin
          if (reader_align_req_ready) begin
            state_q <= AlignStream;
          end
        end
        AlignStream: begin
          if (beat_final) begin
            state_q <= (kind_q == PassApply) ? AlignFlush : AlignDrain;
            drain_q <= (kind_q == PassCorr) ? DrainWidth'(CorrDrainClocks) :
                DrainWidth'(FarrowDrainClocks);
          end
        end
        AlignDrain: begin
          if (drain_q == DrainWidth'(1)) begin
            state_q <= (kind_q == PassGain) ? AlignFit : AlignSelect;
          end
          drain_q <= drain_q - 1'b1;
        end
        AlignSelect: begin
          if (select_done) begin
            state_q <= AlignSetup;
            if (kind_q == PassCorr) begin
              pass_q <= pass_q + 1'b1;
              if (pass_q == CorrPassWidth'(CorrPasses - 1)) begin
                kind_q <= PassRefine;
              end
            end else begin
              step_q <= step_q + 1'b1;
              if (step_q == StepWidth'(RefineSteps - 1)) begin
                kind_q <= PassGain;
              end
            end
          end
        end
        AlignFit: begin
          if (gain_done) begin
            state_q <= AlignWait;
            done_q  <= 1'b1;
          end
        end
        AlignFlush: begin
          if (fifo_pop && fifo_head.last) begin
            state_q <= AlignIdle;
          end
        end
        default: begin
          state_q <= AlignIdle;
        end
      endcase
    end
  end

  // Pass request and beat intake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
      beats_q <= '0;
      beat_index_q <= '0;
      beat_ready_q <= 1'b0;
    end else if (adapt_align_abort) begin
      req_q.valid  <= 1'b0;
      beat_ready_q <= 1'b0;
    end else if (state_q == AlignSetup) begin
      req_q.valid  <= 1'b1;
      req_q.slot   <= slot_q;
      beat_index_q <= '0;
      unique case (kind_q)
        PassCorr: begin
          req_q.ref_first <= CorrRefFirst;
          req_q.obs_first <= CorrRefFirst + SampleIndexWidth'({pass_q, CorrMacWidth'(0)});
          req_q.count <= CorrBeats;
          beats_q <= CorrBeats;
        end
        PassRefine: begin
          req_q.ref_first <= FarrowRefFirst - SampleIndexWidth'(next_straddle);
          req_q.obs_first <= FarrowObsFirst +
              SampleIndexWidth'(next_low[PositionWidth-1-:LagWidth]);
          req_q.count <= RefineBeats + ProcCountWidth'(next_straddle);
          beats_q <= RefineBeats + ProcCountWidth'(next_straddle);
        end
        PassGain: begin
          req_q.ref_first <= FarrowRefFirst;
          req_q.obs_first <= FarrowObsFirst + SampleIndexWidth'(position_lag);
          req_q.count <= count_q + ProcCountWidth'(FillBeats);
          beats_q <= count_q + ProcCountWidth'(FillBeats);
        end
        default: begin
          req_q.ref_first <= ApplyRefFirst;
          req_q.obs_first <= ApplyObsFirst + SampleIndexWidth'(position_lag);
          req_q.count <= count_q + ApplyExtraBeats;
          beats_q <= count_q + ApplyExtraBeats;
        end
      endcase
    end else if (state_q == AlignRequest) begin
      if (reader_align_req_ready) begin
        req_q.valid  <= 1'b0;
        beat_ready_q <= 1'b1;
      end
    end else if (state_q == AlignStream) begin
      if (beat_accept) begin
        beat_index_q <= beat_index_q + 1'b1;
      end
      beat_ready_q <= !beat_final && ((kind_q != PassApply) || (credit_d != '0));
    end
  end

  assign align_reader_req = req_q;
  assign align_reader_beat_ready = beat_ready_q;

  // Candidates and filter phases of the next pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_low_q <= '0;
      candidate_high_q <= '0;
      low_member_q <= 1'b0;
      straddle_q <= 1'b0;
      frac_low_q <= '0;
      frac_high_q <= '0;
    end else if (state_q == AlignSetup) begin
      if (kind_q == PassRefine) begin
        candidate_low_q <= next_low;
        candidate_high_q <= next_high;
        low_member_q <= (position_q >= step_size);
        straddle_q <= next_straddle;
        frac_low_q <= next_low[FracWidth-1:0];
        frac_high_q <= next_high[FracWidth-1:0];
      end else begin
        straddle_q  <= 1'b0;
        frac_low_q  <= position_q[FracWidth-1:0];
        frac_high_q <= position_q[FracWidth-1:0];
      end
    end
  end

  // Input register, loaded while ready so that its enable comes from a flop
  logic                                beat_valid_s0;
  lbg_pass_beat_t                      beat_s0;
  logic           [ProcCountWidth-1:0] index_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s0 <= 1'b0;
    end else if (adapt_align_abort) begin
      beat_valid_s0 <= 1'b0;
    end else begin
      beat_valid_s0 <= beat_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_ready_q) begin
      beat_s0  <= reader_align_beat;
      index_s0 <= beat_index_q;
    end
  end

  // Beat register, with the beat before for the lower candidate and the reference
  logic    beat_valid_s1;
  logic    use_s1;
  logic    first_s1;
  logic    last_s1;
  lbg_iq_t x_s1;
  lbg_iq_t u_s1;
  lbg_iq_t o_s1;
  lbg_iq_t x_previous_s1;
  lbg_iq_t u_previous_s1;
  lbg_iq_t o_previous_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
    end else if (adapt_align_abort) begin
      beat_valid_s1 <= 1'b0;
    end else begin
      beat_valid_s1 <= beat_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_s0) begin
      use_s1 <= index_s0 >= FillLimit + ProcCountWidth'(straddle_q);
      first_s1 <= index_s0 == FillLimit;
      last_s1 <= index_s0 == beats_q - 1'b1;
      x_s1 <= beat_s0.x;
      u_s1 <= beat_s0.u;
      o_s1 <= beat_s0.o;
      x_previous_s1 <= x_s1;
      u_previous_s1 <= u_s1;
      o_previous_s1 <= o_s1;
    end
  end

  // Farrow filters, the lower candidate one beat behind when the pair straddles a lag. The
  // refinement takes them with two more fraction bits, because their rounding noise differs
  // between candidates and would otherwise mask power differences of a 1/64 step.
  logic                        farrow_valid_s1;
  logic                        farrow_fine;
  logic                        farrow_low_valid;
  logic signed [MacAWidth-1:0] farrow_low_i;
  logic signed [MacAWidth-1:0] farrow_low_q;
  logic                        farrow_high_valid;
  logic signed [MacAWidth-1:0] farrow_high_i;
  logic signed [MacAWidth-1:0] farrow_high_q;
  lbg_iq_t                     farrow_high_sample;

  assign farrow_valid_s1 = beat_valid_s1 && (kind_q != PassCorr);
  assign farrow_fine = (kind_q == PassRefine);
  assign farrow_high_sample = '{
          i: farrow_high_i[SampleWidth-1:0],
          q: farrow_high_q[SampleWidth-1:0]
      };

  lbg_farrow u_farrow_low (
      .clk                (clk),
      .rst_n              (rst_n),
      .align_farrow_clear (adapt_align_abort),
      .align_farrow_frac  (frac_low_q),
      .align_farrow_fine  (farrow_fine),
      .align_farrow_valid (farrow_valid_s1),
      .align_farrow_sample(straddle_q ? o_previous_s1 : o_s1),
      .farrow_align_valid (farrow_low_valid),
      .farrow_align_i     (farrow_low_i),
      .farrow_align_q     (farrow_low_q)
  );

  lbg_farrow u_farrow_high (
      .clk                (clk),
      .rst_n              (rst_n),
      .align_farrow_clear (adapt_align_abort),
      .align_farrow_frac  (frac_high_q),
      .align_farrow_fine  (farrow_fine),
      .align_farrow_valid (farrow_valid_s1),
      .align_farrow_sample(o_s1),
      .farrow_align_valid (farrow_high_valid),
      .farrow_align_i     (farrow_high_i),
      .farrow_align_q     (farrow_high_q)
  );

  // Reference of the beat before beside the filters
  logic    [FarrowLatency-1:0] side_valid_q;
  logic    [FarrowLatency-1:0] side_use_q;
  logic    [FarrowLatency-1:0] side_first_q;
  logic    [FarrowLatency-1:0] side_last_q;
  lbg_iq_t [FarrowLatency-1:0] side_x_q;
  lbg_iq_t [FarrowLatency-1:0] side_u_q;
  logic                        use_s9;
  lbg_iq_t                     u_s9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q <= '0;
    end else if (adapt_align_abort) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[FarrowLatency-2:0], farrow_valid_s1};
    end
  end

  always_ff @(posedge clk) begin
    side_use_q   <= {side_use_q[FarrowLatency-2:0], use_s1};
    side_first_q <= {side_first_q[FarrowLatency-2:0], first_s1};
    side_last_q  <= {side_last_q[FarrowLatency-2:0], last_s1};
    side_x_q     <= {side_x_q[FarrowLatency-2:0], x_previous_s1};
    side_u_q     <= {side_u_q[FarrowLatency-2:0], u_previous_s1};
  end

  assign use_s9 = side_valid_q[FarrowLatency-1] && side_use_q[FarrowLatency-1];
  assign u_s9   = side_u_q[FarrowLatency-1];

  // MAC bank
  logic [CorrMacs-1:0][CorrWidth-1:0] mac_re;
  logic [CorrMacs-1:0][CorrWidth-1:0] mac_im;

  lbg_align_corr #(
      .Macs      (CorrMacs),
      .AccumWidth(CorrWidth),
      .AWidth    (MacAWidth)
  ) u_corr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .align_corr_clear    (pass_clear_q),
      .align_corr_search   (kind_q == PassCorr),
      .align_corr_refine   (kind_q == PassRefine),
      .align_corr_gain     (kind_q == PassGain),
      .align_corr_shift_s0 (beat_valid_s0),
      .align_corr_u_s0     ((index_s0 < SearchLimit) ? beat_s0.u : '0),
      .align_corr_valid_s1 (beat_valid_s1),
      .align_corr_o_s1     (o_s1),
      .align_corr_use_s9   (use_s9),
      .align_corr_u_s9     (u_s9),
      .align_corr_low_i_s9 (farrow_low_i),
      .align_corr_low_q_s9 (farrow_low_q),
      .align_corr_high_i_s9(farrow_high_i),
      .align_corr_high_q_s9(farrow_high_q),
      .corr_align_re       (mac_re),
      .corr_align_im       (mac_im)
  );

  // Selection over the best value so far and the MACs
  logic [SelectEntries-1:0]                select_member;
  logic [SelectEntries-1:0][CorrWidth-1:0] select_re;
  logic [SelectEntries-1:0][CorrWidth-1:0] select_im;

  assign select_start = (state_q == AlignDrain) && (drain_q == DrainWidth'(1)) &&
      (kind_q != PassGain);
  assign select_re = {mac_re, best_re_q};
  assign select_im = {mac_im, best_im_q};

  always_comb begin
    select_member = '0;
    if (kind_q == PassCorr) begin
      select_member = {{CorrMacs{1'b1}}, (pass_q != '0)};
    end else begin
      select_member[0] = 1'b1;
      select_member[1] = low_member_q;
      select_member[2] = 1'b1;
    end
  end

  lbg_align_select #(
      .Entries   (SelectEntries),
      .ValueWidth(CorrWidth)
  ) u_select (
      .clk                (clk),
      .rst_n              (rst_n),
      .align_select_clear (adapt_align_abort),
      .align_select_start (select_start),
      .align_select_member(select_member),
      .align_select_last  ((kind_q == PassCorr) ? CorrLast : RefineLast),
      .align_select_re    (select_re),
      .align_select_im    (select_im),
      .select_align_done  (select_done),
      .select_align_winner(select_winner)
  );

  // Best value and position
  assign corr_lag = LagWidth'({pass_q, CorrMacWidth'(0)}) + LagWidth'(select_winner - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
      best_re_q  <= '0;
      best_im_q  <= '0;
      no_peak_q  <= 1'b0;
      edge_q     <= 1'b0;
    end else if ((state_q == AlignSelect) && select_done && (select_winner != '0)) begin
      best_re_q <= mac_re[select_winner-1'b1];
      best_im_q <= mac_im[select_winner-1'b1];
      if (kind_q == PassCorr) begin
        position_q <= {corr_lag, FracWidth'(0)};
      end else begin
        position_q <= (select_winner == SelectIndexWidth'(1)) ? candidate_low_q : candidate_high_q;
      end
    end else if ((state_q == AlignSetup) && (kind_q == PassRefine) && (step_q == '0)) begin
      // The refinement correlates at four times the scale of the integer search
      best_re_q <= best_re_q <<< FineBits;
      best_im_q <= best_im_q <<< FineBits;
      no_peak_q <= (best_re_q == '0) && (best_im_q == '0);
      edge_q <= (position_lag == '0) || (position_lag == LastLag);
    end
  end

  // Gain fit
  assign gain_start = (state_q == AlignDrain) && (drain_q == DrainWidth'(1)) &&
      (kind_q == PassGain);

  lbg_align_gain #(
      .ValueWidth(CorrWidth)
  ) u_gain (
      .clk                (clk),
      .rst_n              (rst_n),
      .align_gain_clear   (adapt_align_abort),
      .align_gain_start   (gain_start),
      .align_gain_re      (mac_re[0]),
      .align_gain_im      (mac_im[0]),
      .align_gain_energy  (mac_re[1]),
      .gain_align_done    (gain_done),
      .gain_align_gain    (gain_value),
      .gain_align_gain_inv(gain_inverse),
      .gain_align_zero    (gain_zero)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q  <= '0;
      no_gain_q <= 1'b0;
    end else if ((state_q == AlignFit) && gain_done) begin
      result_q <= '{
          lag: position_q[PositionWidth-1-:LagWidth],
          frac: position_q[FracWidth-1:0],
          gain: gain_value,
          gain_inv: gain_inverse
      };
      no_gain_q <= gain_zero;
    end
  end

  assign align_adapt_done = done_q;
  assign align_adapt_result = result_q;
  assign align_adapt_no_peak = no_peak_q;
  assign align_adapt_no_gain = no_gain_q;
  assign align_adapt_edge = edge_q;
  assign align_adapt_busy = (state_q != AlignIdle);

  // Apply output, credited so that every taken beat has room in the FIFO
  apply_beat_t fifo_tail;
  logic [$clog2(ApplyFifoDepth + 1)-1:0] fifo_level;
  logic fifo_full;

  assign fifo_push = use_s9 && (kind_q == PassApply);
  assign fifo_tail = '{
          first: side_first_q[FarrowLatency-1],
          last: side_last_q[FarrowLatency-1],
          x: side_x_q[FarrowLatency-1],
          u: u_s9,
          o: farrow_high_sample
      };
  assign fifo_pop = !fifo_empty && model_align_beat_ready;
  assign charge = beat_accept && (kind_q == PassApply) && (beat_index_q >= FillLimit);
  assign credit_d = credit_q - CreditWidth'(charge) + CreditWidth'(fifo_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CreditsFull;
    end else if (adapt_align_abort || (state_q == AlignSetup)) begin
      credit_q <= CreditsFull;
    end else begin
      credit_q <= credit_d;
    end
  end

  lbg_fifo #(
      .Depth(ApplyFifoDepth),
      .Width($bits(apply_beat_t))
  ) u_apply_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (adapt_align_abort),
      .push     (fifo_push),
      .push_data(fifo_tail),
      .full     (fifo_full),
      .pop      (fifo_pop),
      .pop_data (fifo_head),
      .empty    (fifo_empty),
      .level    (fifo_level)
  );

  assign align_model_beat = '{
          valid: !fifo_empty,
          first: fifo_head.first,
          last: fifo_head.last,
          x: fifo_head.x,
          u: fifo_head.u,
          o: fifo_head.o
      };

  logic unused_status;

  assign unused_status = ^{fifo_level, fifo_full, farrow_low_valid, farrow_high_valid,
                           beat_s0.valid, beat_s0.first, beat_s0.last};

endmodule
