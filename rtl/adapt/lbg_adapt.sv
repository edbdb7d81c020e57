// Adaptation engine
//
// We take completed captures from the head of the capture queue one at a time, mark the slot
// busy and run the alignment's search and gain phases. A capture whose integer lag lies on the
// edge of the search ends there. Otherwise we read the seven x history samples for the
// accumulator stream and then run the alignment's apply pass through the observation model into
// the quality monitor, so nothing of an edge capture ever reaches the accumulator or the
// observation model's queues. The figures are stored per capture slot. The control decides in
// the clock after the take whether the measurement runs and whether its error stream feeds the
// accumulator, and it runs the solver, the compiler and the beam-store ports of the chains
// behind the measurement.
module lbg_adapt
  import lbg_pkg::*;
  import lbg_capture_pkg::*;
  import lbg_adapt_pkg::*;
  import lbg_adapt_ctrl_pkg::*;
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
    input  lbg_win_req_t                   regs_adapt_win_req,
    output lbg_win_rsp_t                   adapt_regs_win_rsp,
    input  lbg_chain_cfg_t [NumChains-1:0] regs_adapt_chain_cfg,
    input  logic           [NumChains-1:0] regs_adapt_chain_enable,
    output lbg_loop_irq_t                  adapt_regs_irq,

    // Beam stores
    output lbg_store_req_t [NumChains-1:0]               adapt_store_req,
    input  lbg_store_rsp_t [NumChains-1:0]               store_adapt_rsp,
    output logic           [NumChains-1:0][NumBeams-1:0] adapt_store_beam_busy,
    output logic           [NumChains-1:0]               adapt_store_job_idle,
    input  lbg_win_req_t   [NumChains-1:0]               regs_store_win_req,
    input  lbg_win_rsp_t   [NumChains-1:0]               store_regs_win_rsp,
    output logic           [NumChains-1:0]               adapt_chain_hold
);

  localparam logic [SampleIndexWidth-1:0] HistFirst = SampleIndexWidth'(ProcRefStart - HistSamples);
  localparam logic [ProcCountWidth-1:0] HistCount = ProcCountWidth'(HistSamples);

  typedef enum logic [2:0] {
    EngineIdle,
    EngineGo,
    EngineAlign,
    EngineHist,
    EngineApply
  } engine_state_e;

  engine_state_e state_q;
  logic take;
  logic [CaptureSlotWidth-1:0] slot_q;
  logic [CaptureSlots-1:0] busy_q;
  logic hist_req_q;
  logic hist_owner_q;
  logic align_start_q;
  logic align_apply_q;
  logic edge_end;
  logic result_write;
  lbg_quality_t result_quality;
  lbg_pass_req_t hist_req;

  // Settings
  logic cfg_engine_measure;
  logic [ProcCountWidth-1:0] cfg_engine_count;
  lbg_eq_taps_t cfg_engine_eq_taps;
  lbg_iq_t cfg_engine_weight;
  lbg_quality_taps_t cfg_engine_quality_taps;
  lbg_solve_cfg_t cfg_engine_solve;

  // Reader
  lbg_pass_req_t adapt_reader_req;
  logic reader_adapt_req_ready;
  lbg_pass_beat_t reader_adapt_beat;
  logic adapt_reader_beat_ready;
  lbg_eq_in_t reader_model_eq;
  lbg_pass_beat_t model_reader_eq;

  // Alignment
  lbg_align_result_t align_adapt_result;
  logic align_adapt_done;
  logic align_adapt_no_peak;
  logic align_adapt_no_gain;
  logic align_adapt_edge;
  logic align_adapt_busy;
  lbg_pass_req_t align_reader_req;
  logic reader_align_req_ready;
  lbg_pass_beat_t reader_align_beat;
  logic align_reader_beat_ready;
  lbg_pass_beat_t align_model_beat;
  logic model_align_beat_ready;

  // Control
  lbg_loop_cfg_t cfg_ctrl_loop;
  logic cfg_ctrl_abort;
  logic ctrl_engine_take_allow;
  logic ctrl_engine_go;
  logic ctrl_engine_drop;
  logic ctrl_engine_accumulate;
  lbg_slot_mask_t ctrl_capture_release;
  lbg_slot_mask_t ctrl_capture_busy;
  lbg_beam_mask_t ctrl_capture_decline;
  lbg_beam_view_t [NumChains-1:0][NumBeams-1:0] ctrl_regs_view;
  lbg_trial_rec_t [NumChains-1:0][NumSpares-1:0] ctrl_regs_trial;
  logic regs_ctrl_ref_read;
  logic [RefIndexWidth-1:0] regs_ctrl_ref_index;
  lbg_ref_figures_t ctrl_regs_ref;
  lbg_loop_status_t ctrl_regs_status;
  lbg_loop_event_t ctrl_regs_event;
  lbg_ctrl_op_t ctrl_store_op;
  logic store_ctrl_op_taken;
  lbg_store_rsp_t store_ctrl_rsp;
  lbg_win_req_t regs_engine_win_req;
  lbg_win_req_t regs_ctrl_win_req;
  lbg_win_rsp_t engine_regs_win_rsp;
  lbg_win_rsp_t ctrl_regs_win_rsp;
  logic win_is_ctrl;

  // Accumulator, solver, compiler and FMA
  logic ctrl_accum_clear;
  lbg_chain_id_t ctrl_accum_chain;
  lbg_xe_beat_t adapt_accum_xe;
  logic accum_adapt_xe_ready;
  lbg_accum_rd_req_t solver_accum_rd_req;
  lbg_accum_rd_rsp_t accum_solver_rd_rsp;
  logic [NumBasis-1:0][ShiftWidth-1:0] accum_solver_shift;
  logic accum_solver_saturated;
  logic [LutIndexWidth-1:0] accum_compiler_k_max;
  logic accum_adapt_clipped;
  logic accum_adapt_overflow;
  logic accum_adapt_idle;
  logic accum_adapt_done;
  logic ctrl_solver_start;
  logic ctrl_solver_abort;
  lbg_fma_req_t solver_fma_req;
  lbg_fma_rsp_t fma_solver_rsp;
  logic solver_adapt_done;
  logic solver_adapt_pivot_fail;
  logic solver_adapt_nonfinite;
  logic solver_adapt_busy;
  lbg_cfp32_t [NumBasis-1:0] solver_coef_packed;
  lbg_cfp32_t solver_compiler_coef[NumBasis];
  logic ctrl_compiler_start;
  logic ctrl_compiler_abort;
  lbg_chain_id_t ctrl_compiler_chain;
  lbg_slot_id_t ctrl_compiler_source;
  lbg_slot_id_t ctrl_compiler_target;
  lbg_fma_req_t compiler_fma_req;
  lbg_fma_rsp_t fma_compiler_rsp;
  lbg_store_req_t compiler_store_req;
  lbg_store_rsp_t store_compiler_rsp;
  lbg_chain_id_t compiler_adapt_chain;
  logic compiler_adapt_busy;
  logic compiler_adapt_done;
  logic compiler_adapt_error;
  logic [$clog2(2 * NumBranches * LutEntries):0] compiler_adapt_sat_count;
  lbg_fma_req_t adapt_fma_req;
  lbg_fma_rsp_t fma_adapt_rsp;
  logic [FmaLatency-1:0] fma_owner_solver_q;
  lbg_store_req_t [NumChains-1:0] compiler_arb_req;
  lbg_store_rsp_t [NumChains-1:0] arb_compiler_rsp;
  lbg_ctrl_op_t [NumChains-1:0] ctrl_arb_op;
  logic [NumChains-1:0] arb_ctrl_taken;
  lbg_store_rsp_t [NumChains-1:0] arb_ctrl_rsp;

  // Observation model and quality
  lbg_ml_beat_t model_quality_beat;
  lbg_xe_beat_t model_accum_beat;
  logic quality_adapt_done;
  lbg_quality_t quality_adapt_result;

  // Sequencer
  assign take = state_q == EngineIdle && cfg_engine_measure && capture_adapt_head.valid
      && ctrl_engine_take_allow;
  assign adapt_capture_head_ready = take;
  assign edge_end = state_q == EngineAlign && align_adapt_done && align_adapt_edge;
  assign result_write = (state_q == EngineApply && quality_adapt_done) || edge_end;
  assign result_quality = edge_end ? '0 : quality_adapt_result;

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
            state_q <= EngineGo;
            slot_q <= capture_adapt_head.slot;
            busy_q[capture_adapt_head.slot] <= 1'b1;
          end
        end
        // The control starts the measurement or drops the capture
        EngineGo: begin
          if (ctrl_engine_go) begin
            state_q <= EngineAlign;
            align_start_q <= 1'b1;
          end else if (ctrl_engine_drop) begin
            state_q <= EngineIdle;
            busy_q  <= '0;
          end
        end
        EngineAlign: begin
          if (edge_end) begin
            state_q <= EngineIdle;
            busy_q  <= '0;
          end else if (align_adapt_done) begin
            state_q <= EngineHist;
            hist_req_q <= 1'b1;
            hist_owner_q <= 1'b1;
          end
        end
        // The apply pass starts once the history has entered the reader, so it finds the reader
        // idle
        EngineHist: begin
          if (hist_req_q && reader_adapt_req_ready) begin
            hist_req_q <= 1'b0;
          end else if (!hist_req_q && reader_adapt_req_ready) begin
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

  assign adapt_capture_busy = busy_q | ctrl_capture_busy;
  assign adapt_capture_release = ctrl_capture_release;
  assign adapt_capture_decline = ctrl_capture_decline;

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

  // Registers and windows. The control owns 0x040 to 0x0FF and 0x800 to 0xFFF of the register
  // block.
  assign win_is_ctrl = regs_adapt_win_req.addr[AdaptBlockLsb+:AdaptBlockWidth] == AdaptBlockRegs
      && (regs_adapt_win_req.addr[11]
          || (regs_adapt_win_req.addr[10:8] == 3'b000 && regs_adapt_win_req.addr[7:6] != 2'b00));

  always_comb begin
    regs_engine_win_req = regs_adapt_win_req;
    regs_engine_win_req.valid = regs_adapt_win_req.valid && !win_is_ctrl;
    regs_ctrl_win_req = regs_adapt_win_req;
    regs_ctrl_win_req.valid = regs_adapt_win_req.valid && win_is_ctrl;
    adapt_regs_win_rsp = engine_regs_win_rsp.valid ? engine_regs_win_rsp : ctrl_regs_win_rsp;
  end

  lbg_adapt_regs u_regs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_adapt_win_req     (regs_engine_win_req),
      .adapt_regs_win_rsp     (engine_regs_win_rsp),
      .engine_cfg_take        (take),
      .engine_cfg_take_slot   (capture_adapt_head.slot),
      .engine_cfg_take_rec    (capture_adapt_head.rec),
      .engine_cfg_busy        (|busy_q),
      .engine_cfg_slot_busy   (adapt_capture_busy),
      .engine_cfg_result_write(result_write),
      .engine_cfg_result_slot (slot_q),
      .engine_cfg_align       (align_adapt_result),
      .engine_cfg_no_peak     (align_adapt_no_peak),
      .engine_cfg_no_gain     (align_adapt_no_gain),
      .engine_cfg_edge        (edge_end),
      .engine_cfg_quality     (result_quality),
      .accum_cfg_k_max        (accum_compiler_k_max),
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
      .align_adapt_edge       (align_adapt_edge),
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
      .accum_model_beat_ready(!ctrl_engine_accumulate || accum_adapt_xe_ready)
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

  // Error stream to the accumulator, dropped for a capture that is only measured
  always_comb begin
    adapt_accum_xe = model_accum_beat;
    adapt_accum_xe.valid = model_accum_beat.valid && ctrl_engine_accumulate;
  end

  lbg_neq_accum u_accum (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .adapt_accum_clear     (ctrl_accum_clear),
      .adapt_accum_xe        (adapt_accum_xe),
      .accum_adapt_xe_ready  (accum_adapt_xe_ready),
      .adapt_accum_x_delay   (regs_adapt_chain_cfg[ctrl_accum_chain].gmp_x_delay),
      .adapt_accum_mag_delay (regs_adapt_chain_cfg[ctrl_accum_chain].gmp_mag_delay),
      .adapt_accum_cfg       (cfg_engine_solve),
      .solver_accum_rd       (solver_accum_rd_req),
      .accum_solver_rd       (accum_solver_rd_rsp),
      .accum_solver_shift    (accum_solver_shift),
      .accum_solver_saturated(accum_solver_saturated),
      .accum_compiler_k_max  (accum_compiler_k_max),
      .accum_adapt_clipped   (accum_adapt_clipped),
      .accum_adapt_overflow  (accum_adapt_overflow),
      .accum_adapt_idle      (accum_adapt_idle),
      .accum_adapt_done      (accum_adapt_done)
  );

  // Solver
  lbg_solver u_solver (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .adapt_solver_start     (ctrl_solver_start),
      .adapt_solver_abort     (ctrl_solver_abort),
      .adapt_solver_cfg       (cfg_engine_solve),
      .solver_accum_rd_req    (solver_accum_rd_req),
      .accum_solver_rd_rsp    (accum_solver_rd_rsp),
      .accum_solver_shift     (accum_solver_shift),
      .solver_fma_req         (solver_fma_req),
      .fma_solver_rsp         (fma_solver_rsp),
      .solver_adapt_done      (solver_adapt_done),
      .solver_adapt_pivot_fail(solver_adapt_pivot_fail),
      .solver_adapt_nonfinite (solver_adapt_nonfinite),
      .solver_adapt_busy      (solver_adapt_busy),
      .solver_compiler_coef   (solver_coef_packed)
  );

  always_comb begin
    for (int i = 0; i < NumBasis; i++) begin
      solver_compiler_coef[i] = solver_coef_packed[i];
    end
  end

  // LUT compiler
  lbg_lut_compiler u_compiler (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .adapt_compiler_start    (ctrl_compiler_start),
      .adapt_compiler_chain    (ctrl_compiler_chain),
      .adapt_compiler_source   (ctrl_compiler_source),
      .adapt_compiler_target   (ctrl_compiler_target),
      .adapt_compiler_abort    (ctrl_compiler_abort),
      .solver_compiler_coef    (solver_compiler_coef),
      .accum_compiler_k_max    (accum_compiler_k_max),
      .compiler_fma_req        (compiler_fma_req),
      .fma_compiler_rsp        (fma_compiler_rsp),
      .compiler_store_req      (compiler_store_req),
      .store_compiler_rsp      (store_compiler_rsp),
      .compiler_adapt_chain    (compiler_adapt_chain),
      .compiler_adapt_busy     (compiler_adapt_busy),
      .compiler_adapt_done     (compiler_adapt_done),
      .compiler_adapt_error    (compiler_adapt_error),
      .compiler_adapt_sat_count(compiler_adapt_sat_count)
  );

  // Shared FMA. The solver and the compiler never run together, so the issuer is picked by the
  // solver's busy flag and each result goes back to the unit that issued it.
  assign adapt_fma_req = solver_adapt_busy ? solver_fma_req : compiler_fma_req;

  lbg_fp32_fma u_fma (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (adapt_fma_req),
      .rsp  (fma_adapt_rsp)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fma_owner_solver_q <= '0;
    end else begin
      fma_owner_solver_q <= {
        fma_owner_solver_q[FmaLatency-2:0], solver_adapt_busy && solver_fma_req.valid
      };
    end
  end

  always_comb begin
    fma_solver_rsp = fma_adapt_rsp;
    fma_solver_rsp.valid = fma_adapt_rsp.valid && fma_owner_solver_q[FmaLatency-1];
    fma_compiler_rsp = fma_adapt_rsp;
    fma_compiler_rsp.valid = fma_adapt_rsp.valid && !fma_owner_solver_q[FmaLatency-1];
  end

  // Beam-store ports, one request outstanding per chain
  for (genvar chain = 0; chain < NumChains; chain++) begin : g_store
    always_comb begin
      compiler_arb_req[chain] = compiler_store_req;
      compiler_arb_req[chain].valid = compiler_store_req.valid
          && compiler_adapt_chain == lbg_chain_id_t'(chain);
      ctrl_arb_op[chain] = ctrl_store_op;
      ctrl_arb_op[chain].valid = ctrl_store_op.valid
          && ctrl_store_op.chain == lbg_chain_id_t'(chain);
    end

    lbg_adapt_store_arb u_arb (
        .clk             (clk),
        .rst_n           (rst_n),
        .compiler_arb_req(compiler_arb_req[chain]),
        .arb_compiler_rsp(arb_compiler_rsp[chain]),
        .ctrl_arb_op     (ctrl_arb_op[chain]),
        .arb_ctrl_taken  (arb_ctrl_taken[chain]),
        .arb_ctrl_rsp    (arb_ctrl_rsp[chain]),
        .arb_store_req   (adapt_store_req[chain]),
        .store_arb_rsp   (store_adapt_rsp[chain])
    );
  end

  always_comb begin
    store_ctrl_op_taken = |arb_ctrl_taken;
    store_ctrl_rsp = '0;
    store_compiler_rsp = '0;
    for (int c = 0; c < NumChains; c++) begin
      if (arb_ctrl_rsp[c].valid) begin
        store_ctrl_rsp = arb_ctrl_rsp[c];
      end
      if (arb_compiler_rsp[c].valid) begin
        store_compiler_rsp = arb_compiler_rsp[c];
      end
    end
  end

  // Control and its registers
  lbg_adapt_ctrl u_ctrl (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_ctrl_cfg           (cfg_ctrl_loop),
      .regs_ctrl_abort         (cfg_ctrl_abort),
      .regs_ctrl_chain_enable  (regs_adapt_chain_enable),
      .capture_ctrl_head       (capture_adapt_head),
      .engine_ctrl_take        (take),
      .ctrl_engine_take_allow  (ctrl_engine_take_allow),
      .ctrl_engine_go          (ctrl_engine_go),
      .ctrl_engine_drop        (ctrl_engine_drop),
      .ctrl_engine_accumulate  (ctrl_engine_accumulate),
      .engine_ctrl_quality_done(result_write),
      .engine_ctrl_quality     (result_quality),
      .engine_ctrl_edge        (edge_end),
      .ctrl_capture_release    (ctrl_capture_release),
      .ctrl_capture_busy       (ctrl_capture_busy),
      .ctrl_capture_decline    (ctrl_capture_decline),
      .ctrl_accum_clear        (ctrl_accum_clear),
      .accum_ctrl_done         (accum_adapt_done),
      .accum_ctrl_saturated    (accum_solver_saturated),
      .ctrl_accum_chain        (ctrl_accum_chain),
      .ctrl_solver_start       (ctrl_solver_start),
      .ctrl_solver_abort       (ctrl_solver_abort),
      .solver_ctrl_done        (solver_adapt_done),
      .solver_ctrl_pivot_fail  (solver_adapt_pivot_fail),
      .solver_ctrl_nonfinite   (solver_adapt_nonfinite),
      .solver_ctrl_busy        (solver_adapt_busy),
      .ctrl_compiler_start     (ctrl_compiler_start),
      .ctrl_compiler_abort     (ctrl_compiler_abort),
      .ctrl_compiler_chain     (ctrl_compiler_chain),
      .ctrl_compiler_source    (ctrl_compiler_source),
      .ctrl_compiler_target    (ctrl_compiler_target),
      .compiler_ctrl_done      (compiler_adapt_done),
      .compiler_ctrl_error     (compiler_adapt_error),
      .compiler_ctrl_saturated (compiler_adapt_sat_count != '0),
      .compiler_ctrl_busy      (compiler_adapt_busy),
      .ctrl_store_op           (ctrl_store_op),
      .store_ctrl_op_taken     (store_ctrl_op_taken),
      .store_ctrl_rsp          (store_ctrl_rsp),
      .regs_store_win_req      (regs_store_win_req),
      .store_regs_win_rsp      (store_regs_win_rsp),
      .ctrl_store_beam_busy    (adapt_store_beam_busy),
      .ctrl_store_job_idle     (adapt_store_job_idle),
      .ctrl_chain_hold         (adapt_chain_hold),
      .ctrl_regs_view          (ctrl_regs_view),
      .ctrl_regs_trial         (ctrl_regs_trial),
      .regs_ctrl_ref_read      (regs_ctrl_ref_read),
      .regs_ctrl_ref_index     (regs_ctrl_ref_index),
      .ctrl_regs_ref           (ctrl_regs_ref),
      .ctrl_regs_status        (ctrl_regs_status),
      .ctrl_regs_event         (ctrl_regs_event)
  );

  lbg_adapt_ctrl_regs u_ctrl_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_ctrl_win_req  (regs_ctrl_win_req),
      .ctrl_regs_win_rsp  (ctrl_regs_win_rsp),
      .cfg_ctrl_loop      (cfg_ctrl_loop),
      .cfg_ctrl_abort     (cfg_ctrl_abort),
      .ctrl_regs_view     (ctrl_regs_view),
      .ctrl_regs_trial    (ctrl_regs_trial),
      .regs_ctrl_ref_read (regs_ctrl_ref_read),
      .regs_ctrl_ref_index(regs_ctrl_ref_index),
      .ctrl_regs_ref      (ctrl_regs_ref),
      .ctrl_regs_status   (ctrl_regs_status),
      .ctrl_regs_event    (ctrl_regs_event)
  );

  assign adapt_regs_irq.rollback = ctrl_regs_event.rollback;
  assign adapt_regs_irq.timeout = ctrl_regs_event.iteration_timeout
      || ctrl_regs_event.trial_timeout;
  assign adapt_regs_irq.pivot_fail = ctrl_regs_event.pivot_fail;
  assign adapt_regs_irq.saturation = ctrl_regs_event.saturation;
  assign adapt_regs_irq.trial = ctrl_regs_event.trial;
  assign adapt_regs_irq.nonfinite = ctrl_regs_event.nonfinite;

  // The alignment's busy flag and the accumulator's idle flag are watched by the binds, and the
  // two sticky flags reach the control through the saturated flag
  logic unused_adapt;
  assign unused_adapt = ^{align_adapt_busy, accum_adapt_clipped, accum_adapt_overflow,
                          accum_adapt_idle};

endmodule
