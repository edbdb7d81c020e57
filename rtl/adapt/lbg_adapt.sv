// Adaptation engine
//
// We take completed captures from the head of the capture queue one at a time, mark the slot
// busy, read the seven x history samples for the accumulator stream, then run the alignment's
// search and gain phases and its apply pass through the observation model into the quality
// monitor. The figures are stored per capture slot and the slot is left COMPLETE for firmware.
// The adaptation control will sit on the take, release and decline signals of this sequencer.
module lbg_adapt
  import lbg_pkg::*;
  import lbg_capture_pkg::*;
  import lbg_adapt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Capture engine
    input  lbg_capture_head_t                                  capture_adapt_head,
    output logic                                               adapt_capture_head_ready,
    output logic              [CaptureSlots-1:0]               adapt_capture_busy,
    output logic              [CaptureSlots-1:0]               adapt_capture_release,
    output logic              [   NumChains-1:0][NumBeams-1:0] adapt_capture_decline,
    output lbg_cap_rd_req_t                                    adapt_capture_rd_req,
    input  logic                                               capture_adapt_rd_ready,
    input  lbg_cap_rd_rsp_t                                    capture_adapt_rd_rsp,

    // Register bank
    input  lbg_win_req_t regs_adapt_win_req,
    output lbg_win_rsp_t adapt_regs_win_rsp
);

  localparam logic [SampleIndexWidth-1:0] HistFirst = SampleIndexWidth'(ProcRefStart - HistSamples);
  localparam logic [ProcCountWidth-1:0] HistCount = ProcCountWidth'(HistSamples);

  typedef enum logic [2:0] {
    EngineIdle,
    EngineHist,
    EngineHistWait,
    EngineAlign,
    EngineApply
  } engine_state_e;

  engine_state_e                            state_q;
  logic                                     take;
  logic              [CaptureSlotWidth-1:0] slot_q;
  logic              [    CaptureSlots-1:0] busy_q;
  logic                                     hist_req_q;
  logic                                     hist_owner_q;
  logic                                     align_start_q;
  logic                                     align_apply_q;
  logic                                     result_write;
  lbg_pass_req_t                            hist_req;

  // Settings
  logic                                     cfg_engine_measure;
  logic              [  ProcCountWidth-1:0] cfg_engine_count;
  lbg_eq_taps_t                             cfg_engine_eq_taps;
  lbg_iq_t                                  cfg_engine_weight;
  lbg_quality_taps_t                        cfg_engine_quality_taps;
  lbg_solve_cfg_t                           cfg_engine_solve;

  // Reader
  lbg_pass_req_t                            adapt_reader_req;
  logic                                     reader_adapt_req_ready;
  lbg_pass_beat_t                           reader_adapt_beat;
  logic                                     adapt_reader_beat_ready;
  lbg_eq_in_t                               reader_model_eq;
  lbg_pass_beat_t                           model_reader_eq;

  // Alignment
  lbg_align_result_t                        align_adapt_result;
  logic                                     align_adapt_done;
  logic                                     align_adapt_no_peak;
  logic                                     align_adapt_no_gain;
  logic                                     align_adapt_busy;
  lbg_pass_req_t                            align_reader_req;
  logic                                     reader_align_req_ready;
  lbg_pass_beat_t                           reader_align_beat;
  logic                                     align_reader_beat_ready;
  lbg_pass_beat_t                           align_model_beat;
  logic                                     model_align_beat_ready;

  // Observation model and quality
  lbg_ml_beat_t                             model_quality_beat;
  lbg_xe_beat_t                             model_accum_beat;
  logic                                     quality_adapt_done;
  lbg_quality_t                             quality_adapt_result;

  // Sequencer
  assign take = state_q == EngineIdle && cfg_engine_measure && capture_adapt_head.valid;
  assign adapt_capture_head_ready = take;
  assign result_write = state_q == EngineApply && quality_adapt_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= EngineIdle;
      slot_q <= '0;
      busy_q <= '0;
      hist_req_q <= 1'b0;
      hist_owner_q <= 1'b0;
      align_start_q <= 1'b0;
      align_apply_q <= 1'b0;
    end else begin
      align_start_q <= 1'b0;
      align_apply_q <= 1'b0;
      unique case (state_q)
        EngineIdle: begin
          if (take) begin
            state_q <= EngineHist;
            slot_q <= capture_adapt_head.slot;
            busy_q[capture_adapt_head.slot] <= 1'b1;
          end
        end
        EngineHist: begin
          state_q <= EngineHistWait;
          hist_req_q <= 1'b1;
          hist_owner_q <= 1'b1;
        end
        // The search starts once the history has entered the reader, so every alignment pass
        // finds the reader idle
        EngineHistWait: begin
          if (hist_req_q && reader_adapt_req_ready) begin
            hist_req_q <= 1'b0;
          end else if (!hist_req_q && reader_adapt_req_ready) begin
            state_q <= EngineAlign;
            align_start_q <= 1'b1;
          end
        end
        EngineAlign: begin
          if (align_adapt_done) begin
            state_q <= EngineApply;
            align_apply_q <= 1'b1;
          end
        end
        EngineApply: begin
          if (quality_adapt_done) begin
            state_q <= EngineIdle;
            busy_q  <= '0;
          end
        end
        default: state_q <= EngineIdle;
      endcase
      if (hist_owner_q && reader_adapt_beat.valid && reader_adapt_beat.last) begin
        hist_owner_q <= 1'b0;
      end
    end
  end

  assign adapt_capture_busy = busy_q;

  // Measurement only: captures are left to firmware and every request is served
  assign adapt_capture_release = '0;
  assign adapt_capture_decline = '0;

  // Reader requests, the history first
  always_comb begin
    hist_req.valid = 1'b1;
    hist_req.slot = slot_q;
    hist_req.ref_first = HistFirst;
    hist_req.obs_first = HistFirst;
    hist_req.count = HistCount;
  end

  assign adapt_reader_req = hist_req_q ? hist_req : align_reader_req;
  assign reader_align_req_ready = !hist_req_q && reader_adapt_req_ready;

  // History beats go to the observation model, which always has room for them
  always_comb begin
    reader_align_beat = reader_adapt_beat;
    reader_align_beat.valid = reader_adapt_beat.valid && !hist_owner_q;
  end

  assign adapt_reader_beat_ready = hist_owner_q || align_reader_beat_ready;

  // Registers and windows
  lbg_adapt_regs u_regs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_adapt_win_req     (regs_adapt_win_req),
      .adapt_regs_win_rsp     (adapt_regs_win_rsp),
      .engine_cfg_take        (take),
      .engine_cfg_take_slot   (capture_adapt_head.slot),
      .engine_cfg_take_rec    (capture_adapt_head.rec),
      .engine_cfg_busy        (|busy_q),
      .engine_cfg_slot_busy   (busy_q),
      .engine_cfg_result_write(result_write),
      .engine_cfg_result_slot (slot_q),
      .engine_cfg_align       (align_adapt_result),
      .engine_cfg_no_peak     (align_adapt_no_peak),
      .engine_cfg_no_gain     (align_adapt_no_gain),
      .engine_cfg_quality     (quality_adapt_result),
      .cfg_engine_measure     (cfg_engine_measure),
      .cfg_engine_count       (cfg_engine_count),
      .cfg_engine_eq_taps     (cfg_engine_eq_taps),
      .cfg_engine_weight      (cfg_engine_weight),
      .cfg_engine_quality_taps(cfg_engine_quality_taps),
      .cfg_engine_solve       (cfg_engine_solve)
  );

  // Capture reader
  lbg_adapt_reader u_reader (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .adapt_reader_req       (adapt_reader_req),
      .reader_adapt_req_ready (reader_adapt_req_ready),
      .reader_capture_rd_req  (adapt_capture_rd_req),
      .capture_reader_rd_ready(capture_adapt_rd_ready),
      .capture_reader_rd_rsp  (capture_adapt_rd_rsp),
      .reader_model_eq        (reader_model_eq),
      .model_reader_eq        (model_reader_eq),
      .reader_adapt_beat      (reader_adapt_beat),
      .adapt_reader_beat_ready(adapt_reader_beat_ready)
  );

  // Time and gain alignment
  lbg_align u_align (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .adapt_align_start      (align_start_q),
      .adapt_align_slot       (slot_q),
      .adapt_align_count      (cfg_engine_count),
      .adapt_align_apply      (align_apply_q),
      .adapt_align_abort      (1'b0),
      .align_adapt_done       (align_adapt_done),
      .align_adapt_result     (align_adapt_result),
      .align_adapt_no_peak    (align_adapt_no_peak),
      .align_adapt_no_gain    (align_adapt_no_gain),
      .align_adapt_busy       (align_adapt_busy),
      .align_reader_req       (align_reader_req),
      .reader_align_req_ready (reader_align_req_ready),
      .reader_align_beat      (reader_align_beat),
      .align_reader_beat_ready(align_reader_beat_ready),
      .align_model_beat       (align_model_beat),
      .model_align_beat_ready (model_align_beat_ready)
  );

  // Equalizer and error stage
  lbg_obs_model u_model (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .adapt_model_eq_taps   (cfg_engine_eq_taps),
      .reader_model_eq       (reader_model_eq),
      .model_reader_eq       (model_reader_eq),
      .adapt_model_weight    (cfg_engine_weight),
      .align_model_done      (align_adapt_done),
      .align_model_gain_inv  (align_adapt_result.gain_inv),
      .align_model_beat      (align_model_beat),
      .model_align_beat_ready(model_align_beat_ready),
      .model_quality_beat    (model_quality_beat),
      .adapt_model_hist_valid(hist_owner_q && reader_adapt_beat.valid),
      .adapt_model_hist_x    (reader_adapt_beat.x),
      .model_accum_beat      (model_accum_beat),
      .accum_model_beat_ready(1'b1)
  );

  // Quality monitor
  lbg_quality u_quality (
      .clk                 (clk),
      .rst_n               (rst_n),
      .model_quality_beat  (model_quality_beat),
      .regs_quality_taps   (cfg_engine_quality_taps),
      .quality_adapt_done  (quality_adapt_done),
      .quality_adapt_result(quality_adapt_result)
  );

  // The accumulator and the solver are not built yet, so their stream and settings end here.
  // The alignment's busy flag is watched by the binds.
  logic unused_adapt;
  assign unused_adapt = ^{model_accum_beat, cfg_engine_solve, align_adapt_busy};

endmodule
