// Adaptation control
//
// The job machine decides what happens to every capture the engine takes: it classifies the
// record, reserves a spare when the capture opens an iteration, waits for the measurement and
// the accumulator, judges trial captures against the reference of their port, and runs the
// solver, the compiler and MapTrial. A second machine handles what happens between jobs (timer
// expiries, abort and chain disable cleanup) and shares the one table-op port with the job
// machine. The per (chain, beam) records, the trial records and the references sit in a table
// that both machines update once their op is answered.
module lbg_adapt_ctrl
  import lbg_pkg::*;
  import lbg_capture_pkg::*;
  import lbg_adapt_pkg::*;
  import lbg_adapt_ctrl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Settings
    input lbg_loop_cfg_t                 regs_ctrl_cfg,
    input logic                          regs_ctrl_abort,
    input logic          [NumChains-1:0] regs_ctrl_chain_enable,

    // Engine sequencer
    input  lbg_capture_head_t capture_ctrl_head,
    input  logic              engine_ctrl_take,
    output logic              ctrl_engine_take_allow,
    output logic              ctrl_engine_go,
    output logic              ctrl_engine_drop,
    output logic              ctrl_engine_accumulate,
    input  logic              engine_ctrl_quality_done,
    input  lbg_quality_t      engine_ctrl_quality,
    input  logic              engine_ctrl_edge,

    // Capture engine
    output lbg_slot_mask_t ctrl_capture_release,
    output lbg_slot_mask_t ctrl_capture_busy,
    output lbg_beam_mask_t ctrl_capture_decline,

    // Accumulator, solver and compiler
    output logic          ctrl_accum_clear,
    input  logic          accum_ctrl_done,
    input  logic          accum_ctrl_saturated,
    output lbg_chain_id_t ctrl_accum_chain,
    output logic          ctrl_solver_start,
    output logic          ctrl_solver_abort,
    input  logic          solver_ctrl_done,
    input  logic          solver_ctrl_pivot_fail,
    input  logic          solver_ctrl_nonfinite,
    input  logic          solver_ctrl_busy,
    output logic          ctrl_compiler_start,
    output logic          ctrl_compiler_abort,
    output lbg_chain_id_t ctrl_compiler_chain,
    output lbg_slot_id_t  ctrl_compiler_source,
    output lbg_slot_id_t  ctrl_compiler_target,
    input  logic          compiler_ctrl_done,
    input  logic          compiler_ctrl_error,
    input  logic          compiler_ctrl_saturated,
    input  logic          compiler_ctrl_busy,

    // Table ops toward the store ports
    output lbg_ctrl_op_t   ctrl_store_op,
    input  logic           store_ctrl_op_taken,
    input  lbg_store_rsp_t store_ctrl_rsp,

    // Beam-store windows and flags
    input  lbg_win_req_t [NumChains-1:0]               regs_store_win_req,
    input  lbg_win_rsp_t [NumChains-1:0]               store_regs_win_rsp,
    output logic         [NumChains-1:0][NumBeams-1:0] ctrl_store_beam_busy,
    output logic         [NumChains-1:0]               ctrl_store_job_idle,
    output logic         [NumChains-1:0]               ctrl_chain_hold,

    // Readback and events
    output lbg_beam_view_t   [    NumChains-1:0][ NumBeams-1:0] ctrl_regs_view,
    output lbg_trial_rec_t   [    NumChains-1:0][NumSpares-1:0] ctrl_regs_trial,
    input  logic                                                regs_ctrl_ref_read,
    input  logic             [RefIndexWidth-1:0]                regs_ctrl_ref_index,
    output lbg_ref_figures_t                                    ctrl_regs_ref,
    output lbg_loop_status_t                                    ctrl_regs_status,
    output lbg_loop_event_t                                     ctrl_regs_event
);

  localparam int unsigned ChainBits = (NumChains > 1) ? $clog2(NumChains) : 1;
  localparam int unsigned BeamBits = $clog2(NumBeams);
  localparam int unsigned DiffWidth = LogWidth + 1;

  typedef enum logic [3:0] {
    JobIdle,
    JobClassify,
    JobWait,
    JobStart,
    JobMeasure,
    JobDecide,
    JobSolve,
    JobCompile,
    JobEnd
  } job_state_e;

  // What a table op of the job machine is for
  typedef enum logic [2:0] {
    PurposeOpen,
    PurposeAccept,
    PurposeReopen,
    PurposeRollback,
    PurposeDrop,
    PurposeMap
  } op_purpose_e;

  // Beam records
  lbg_beam_view_t                          table_job_view;
  lbg_trial_rec_t                          table_job_trial;
  lbg_ref_figures_t                        table_job_ref;
  logic                                    table_iter_collecting;
  lbg_trial_rec_t                          table_trial               [NumChains] [NumSpares];

  // Table updates
  logic                                    job_table_open;
  logic                                    job_table_reopen_fail;
  logic                                    job_table_accept;
  logic                                    job_table_rollback;
  logic                                    job_table_drop;
  logic                                    job_table_map;
  logic                                    job_table_use;
  logic                                    job_table_judge;
  logic                                    job_table_ref_read;

  // Open iteration
  logic                                    iter_open_q;
  lbg_chain_id_t                           iter_chain_q;
  lbg_beam_id_t                            iter_beam_q;
  lbg_slot_id_t                            iter_target_q;
  logic             [   CapturesWidth-1:0] iter_captures_q;
  logic             [   CapturesWidth-1:0] iter_need_q;
  logic             [      TimerWidth-1:0] iter_count_q;

  // Job
  job_state_e                              job_state_q;
  logic                                    job_active_q;
  logic                                    job_kill_q;
  logic                                    job_kill_now;
  logic                                    job_killed;
  logic                                    job_live;
  lbg_ctrl_op_t                            job_op_send;
  logic                                    job_started_q;
  logic                                    job_loop_q;
  logic                                    job_clear_q;
  logic                                    job_trial_q;
  logic             [CaptureSlotWidth-1:0] job_slot_q;
  lbg_capture_rec_t                        job_rec_q;
  logic                                    job_quality_done_q;
  logic                                    job_edge_q;
  logic                                    job_accum_done_q;
  lbg_quality_t                            job_quality_q;
  op_purpose_e                             job_purpose_q;
  lbg_ctrl_op_t                            job_op_q;
  logic                                    solver_start_q;
  logic                                    solver_abort_sent_q;
  logic                                    compiler_start_q;
  logic                                    accumulate_q;
  logic                                    accum_clear_q;
  logic                                    release_q;

  // Trial judgment pipeline: differences and products in R, sums and limits in R+1, compare in
  // R+2 from flops
  logic                                    judge_diff_valid_q;
  logic signed      [       DiffWidth-1:0] judge_nmse_diff_q;
  logic signed      [       DiffWidth-1:0] judge_acp_diff_q;
  logic             [   TrialSumWidth-1:0] judge_margin_product_q;
  logic             [   TrialSumWidth-1:0] judge_tolerance_product_q;
  logic signed      [   TrialSumWidth-1:0] judge_nmse_sum_q;
  logic signed      [   TrialSumWidth-1:0] judge_acp_sum_q;
  logic signed      [   TrialSumWidth-1:0] judge_nmse_limit_q;
  logic signed      [   TrialSumWidth-1:0] judge_acp_limit_q;
  logic                                    judge_last_q;
  logic             [   TrialSumWidth-1:0] margin_product;
  logic             [   TrialSumWidth-1:0] tolerance_product;

  // Background ops
  logic                                    job_op_taken;
  logic                                    job_rsp;
  logic                                    op_busy;
  logic                                    bg_want;
  logic                                    bg_idle;
  logic                                    bg_rsp;
  lbg_bg_purpose_e                         bg_purpose;
  lbg_chain_id_t                           bg_chain;
  lbg_beam_id_t                            bg_beam;
  logic                                    cleanup;
  logic                                    chain_cleanup             [NumChains];
  logic             [       NumChains-1:0] chain_cleanup_held;
  logic                                    iter_counting;
  logic                                    iter_expired;
  logic                                    trial_held                [NumChains] [NumSpares];
  logic                                    trial_expired             [NumChains] [NumSpares];

  // Flag flops
  lbg_beam_mask_t                          decline_q;
  lbg_beam_mask_t                          beam_busy_q;
  logic                                    job_idle_q;
  logic             [       NumChains-1:0] chain_work_q;
  lbg_loop_event_t                         event_q;
  lbg_loop_event_t                         event_next;

  // Current record of the job
  lbg_chain_id_t                           job_chain;
  lbg_beam_id_t                            job_beam;
  logic             [       ChainBits-1:0] jc;
  logic             [        BeamBits-1:0] jb;
  logic             [       ChainBits-1:0] hc;
  logic             [        BeamBits-1:0] hb;
  lbg_beam_state_e                         job_beam_state;
  logic                                    job_stale;
  logic                                    job_low_power;
  logic                                    job_rejected;
  logic                                    job_ref_valid;
  logic                                    job_accept;
  logic                                    job_on_iteration;
  logic             [   CapturesWidth-1:0] captures_next;
  logic                                    take_loop;
  logic                                    job_measured_only;

  assign job_chain = job_rec_q.chain;
  assign job_beam = job_rec_q.beam;
  assign jc = ChainBits'(job_chain);
  assign jb = BeamBits'(job_beam);
  assign hc = ChainBits'(capture_ctrl_head.rec.chain);
  assign hb = BeamBits'(capture_ctrl_head.rec.beam);
  assign job_beam_state = table_job_view.state;
  assign job_on_iteration = iter_open_q && iter_chain_q == job_chain && iter_beam_q == job_beam;

  // A trial capture whose beam a FORCE took off trial during the take is stale as well
  assign job_stale = job_rec_q.generation != table_job_view.generation
      || (job_trial_q && job_beam_state != BeamTrial);
  assign job_low_power = $signed(job_quality_q.ref_energy) < $signed(regs_ctrl_cfg.energy_floor);
  assign job_rejected = job_stale || job_edge_q || job_low_power;
  assign job_ref_valid = table_job_view.ref_valid[job_rec_q.port];
  assign job_accept = judge_nmse_sum_q <= judge_nmse_limit_q
      && judge_acp_sum_q <= judge_acp_limit_q;
  assign captures_next = iter_captures_q + CapturesWidth'(1);
  assign take_loop = engine_ctrl_take && regs_ctrl_cfg.enable && regs_ctrl_cfg.beam_enable[hc][hb];

  // Adapted only with the loop and the beam enabled in both the take clock and the next
  assign job_measured_only = !job_loop_q || !regs_ctrl_cfg.enable
      || !regs_ctrl_cfg.beam_enable[jc][jb];

  // Kill from the first clock of an abort or a disable. A killed job sends no op it has not sent
  // yet, and outside its compile it no longer touches the store.
  assign job_kill_now = job_active_q && job_loop_q
      && (cleanup || regs_ctrl_abort || !regs_ctrl_cfg.enable || chain_cleanup[jc]);
  assign job_killed = job_kill_q || job_kill_now;
  assign job_live = job_active_q && job_loop_q && (!job_kill_q || job_state_q == JobCompile);

  always_comb begin
    job_op_send = job_op_q;
    job_op_send.valid = job_op_q.valid && !job_killed;
  end

  // K times the margin and the tolerance, with K from 1 to 4
  always_comb begin
    logic [CapturesWidth-1:0] captures;
    captures = table_job_trial.captures;
    if (captures[2]) begin
      margin_product = TrialSumWidth'($unsigned(regs_ctrl_cfg.margin)) << 2;
      tolerance_product = TrialSumWidth'($unsigned(regs_ctrl_cfg.acp_tolerance)) << 2;
    end else begin
      margin_product = (captures[0] ? TrialSumWidth'($unsigned(regs_ctrl_cfg.margin)) : '0) +
          (captures[1] ? TrialSumWidth'($unsigned(regs_ctrl_cfg.margin)) << 1 : '0);
      tolerance_product = (captures[0] ? TrialSumWidth'($unsigned(regs_ctrl_cfg.acp_tolerance)) : '0
          ) + (captures[1] ? TrialSumWidth'($unsigned(regs_ctrl_cfg.acp_tolerance)) << 1 : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judge_diff_valid_q <= 1'b0;
    end else begin
      judge_diff_valid_q <= engine_ctrl_quality_done && job_trial_q;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_ctrl_quality_done && job_trial_q) begin
      judge_nmse_diff_q <= DiffWidth'(engine_ctrl_quality.nmse) - DiffWidth'(table_job_ref.nmse);
      judge_acp_diff_q <= DiffWidth'(engine_ctrl_quality.acp) - DiffWidth'(table_job_ref.acp);
      judge_margin_product_q <= margin_product;
      judge_tolerance_product_q <= tolerance_product;
    end
    if (judge_diff_valid_q) begin
      judge_nmse_sum_q <= table_job_trial.nmse_sum + TrialSumWidth'(judge_nmse_diff_q);
      judge_acp_sum_q <= table_job_trial.acp_sum + TrialSumWidth'(judge_acp_diff_q);
      judge_nmse_limit_q <= -$signed(judge_margin_product_q);
      judge_acp_limit_q <= $signed(judge_tolerance_product_q);
      judge_last_q <= table_job_trial.judged + CapturesWidth'(1) >= table_job_trial.captures;
    end
  end

  // Background ops and the op port
  lbg_adapt_ctrl_bg u_bg (
      .clk(clk),
      .rst_n(rst_n),
      .regs_ctrl_cfg(regs_ctrl_cfg),
      .regs_ctrl_abort(regs_ctrl_abort),
      .regs_ctrl_chain_enable(regs_ctrl_chain_enable),
      .iter_open(iter_open_q),
      .iter_chain(iter_chain_q),
      .iter_beam(iter_beam_q),
      .iter_target(iter_target_q),
      .iter_count(iter_count_q),
      .iter_collecting(table_iter_collecting),
      .trial(table_trial),
      .job_active(job_active_q),
      .job_loop(job_loop_q),
      .job_live(job_live),
      .job_chain(job_chain),
      .job_beam(job_beam),
      .job_op(job_op_send),
      .job_op_taken(job_op_taken),
      .job_rsp(job_rsp),
      .ctrl_store_op(ctrl_store_op),
      .store_ctrl_op_taken(store_ctrl_op_taken),
      .store_ctrl_rsp_valid(store_ctrl_rsp.valid),
      .op_busy(op_busy),
      .bg_want(bg_want),
      .bg_idle(bg_idle),
      .bg_rsp(bg_rsp),
      .bg_purpose(bg_purpose),
      .bg_chain(bg_chain),
      .bg_beam(bg_beam),
      .cleanup(cleanup),
      .chain_cleanup(chain_cleanup),
      .chain_cleanup_held(chain_cleanup_held),
      .iter_counting(iter_counting),
      .iter_expired(iter_expired),
      .trial_held(trial_held),
      .trial_expired(trial_expired)
  );

  // Take gate. The abort pulse holds the take too, because the cleanup flop only follows it.
  assign ctrl_engine_take_allow = job_state_q == JobIdle && !release_q && bg_idle
      && !bg_want && !cleanup && !regs_ctrl_abort && chain_cleanup_held == '0;

  // Engine controls
  assign ctrl_engine_go = (job_state_q == JobClassify && job_measured_only)
      || job_state_q == JobStart;
  assign ctrl_engine_drop = job_state_q == JobEnd && !job_started_q;
  assign ctrl_engine_accumulate = accumulate_q;
  assign ctrl_accum_clear = accum_clear_q;
  assign ctrl_accum_chain = job_chain;
  assign ctrl_solver_start = solver_start_q;
  assign ctrl_solver_abort = job_state_q == JobSolve && job_kill_q && solver_ctrl_busy
      && !solver_abort_sent_q;
  assign ctrl_compiler_start = compiler_start_q;
  assign ctrl_compiler_abort = job_state_q == JobCompile && job_kill_q && compiler_ctrl_busy;
  assign ctrl_compiler_chain = job_chain;
  assign ctrl_compiler_source = job_rec_q.beam_slot;
  assign ctrl_compiler_target = iter_target_q;

  always_comb begin
    ctrl_capture_release = '0;
    ctrl_capture_release[job_slot_q] = release_q;
    ctrl_capture_busy = '0;
    ctrl_capture_busy[job_slot_q] = (job_active_q && job_loop_q) || release_q;
  end

  // Job machine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_state_q <= JobIdle;
      job_active_q <= 1'b0;
      job_kill_q <= 1'b0;
      job_started_q <= 1'b0;
      job_loop_q <= 1'b0;
      job_clear_q <= 1'b0;
      job_trial_q <= 1'b0;
      job_slot_q <= '0;
      job_rec_q <= '0;
      job_quality_done_q <= 1'b0;
      job_edge_q <= 1'b0;
      job_accum_done_q <= 1'b0;
      job_quality_q <= '0;
      job_purpose_q <= PurposeOpen;
      job_op_q <= '0;
      solver_start_q <= 1'b0;
      solver_abort_sent_q <= 1'b0;
      compiler_start_q <= 1'b0;
      accumulate_q <= 1'b0;
      accum_clear_q <= 1'b0;
      release_q <= 1'b0;
    end else begin
      if (ctrl_solver_abort) begin
        solver_abort_sent_q <= 1'b1;
      end else if (solver_start_q) begin
        solver_abort_sent_q <= 1'b0;
      end
      solver_start_q <= 1'b0;
      compiler_start_q <= 1'b0;
      accum_clear_q <= 1'b0;
      release_q <= 1'b0;
      if (job_op_taken) begin
        job_op_q.valid <= 1'b0;
      end

      if (job_kill_now && !job_kill_q) begin
        job_kill_q <= 1'b1;
        if (accumulate_q) begin
          accumulate_q  <= 1'b0;
          accum_clear_q <= 1'b1;
        end
      end

      if (engine_ctrl_quality_done) begin
        job_quality_done_q <= 1'b1;
        job_edge_q <= engine_ctrl_edge;
        job_quality_q <= engine_ctrl_quality;
      end
      if (accum_ctrl_done && accumulate_q) begin
        job_accum_done_q <= 1'b1;
      end

      unique case (job_state_q)
        JobIdle: begin
          if (engine_ctrl_take) begin
            job_state_q <= JobClassify;
            job_active_q <= 1'b1;
            job_loop_q <= take_loop;
            job_kill_q <= 1'b0;
            job_started_q <= 1'b0;
            job_clear_q <= 1'b0;
            job_trial_q <= 1'b0;
            job_slot_q <= capture_ctrl_head.slot;
            job_rec_q <= capture_ctrl_head.rec;
            job_quality_done_q <= 1'b0;
            job_edge_q <= 1'b0;
            job_accum_done_q <= 1'b0;
          end
        end

        JobClassify: begin
          if (job_measured_only) begin
            job_state_q  <= JobIdle;
            job_active_q <= 1'b0;
            job_loop_q   <= 1'b0;
          end else if (!regs_ctrl_chain_enable[jc] || job_stale
                       || (iter_open_q && !job_on_iteration)
                       || job_beam_state == BeamSolving) begin
            job_state_q <= JobEnd;
          end else if (job_beam_state == BeamIdle) begin
            job_state_q <= JobWait;
            job_purpose_q <= PurposeOpen;
            job_op_q <= '{
                valid: 1'b1,
                chain: job_chain,
                op: StoreOpReserve,
                beam: job_beam,
                slot: '0
            };
          end else begin
            job_state_q <= JobStart;
            job_trial_q <= job_beam_state == BeamTrial;
          end
        end

        JobWait: begin
          if (job_killed && job_op_q.valid) begin
            job_state_q <= JobEnd;
            job_op_q.valid <= 1'b0;
          end else if (job_rsp) begin
            unique case (job_purpose_q)
              PurposeOpen: begin
                if (store_ctrl_rsp.ok && !job_killed) begin
                  job_state_q <= JobStart;
                  job_clear_q <= 1'b1;
                end else begin
                  job_state_q <= JobEnd;
                end
              end
              PurposeAccept: begin
                if (store_ctrl_rsp.ok && !job_killed) begin
                  job_purpose_q <= PurposeReopen;
                  job_op_q <= '{
                      valid: 1'b1,
                      chain: job_chain,
                      op: StoreOpReserve,
                      beam: job_beam,
                      slot: '0
                  };
                end else begin
                  job_state_q <= JobEnd;
                end
              end
              PurposeReopen: begin
                // The next iteration opens with no capture, its accumulator cleared at the end
                job_state_q <= JobEnd;
                job_clear_q <= store_ctrl_rsp.ok;
              end
              PurposeMap: begin
                if (!store_ctrl_rsp.ok && !job_killed) begin
                  job_purpose_q <= PurposeDrop;
                  job_op_q <= '{
                      valid: 1'b1,
                      chain: job_chain,
                      op: StoreOpFree,
                      beam: job_beam,
                      slot: iter_target_q
                  };
                end else begin
                  job_state_q <= JobEnd;
                end
              end
              default: job_state_q <= JobEnd;
            endcase
          end
        end

        JobStart: begin
          job_state_q   <= JobMeasure;
          job_started_q <= 1'b1;
          accumulate_q  <= !job_killed && !job_trial_q;
          accum_clear_q <= job_clear_q;
          job_clear_q   <= 1'b0;
        end

        JobMeasure: begin
          // An edge capture ends at the alignment's done and sends no error stream
          if (job_quality_done_q && (job_accum_done_q || !accumulate_q || job_edge_q)) begin
            job_state_q  <= job_killed ? JobEnd : JobDecide;
            accumulate_q <= 1'b0;
          end
        end

        JobDecide: begin
          if (job_killed) begin
            job_state_q <= JobEnd;
          end else if (job_edge_q && !job_stale) begin
            // Nothing of an edge capture reached the accumulator, so the iteration or the
            // trial goes on as it was
            job_state_q <= JobEnd;
          end else if (job_stale || job_low_power) begin
            if (job_on_iteration) begin
              job_state_q <= JobWait;
              job_purpose_q <= PurposeDrop;
              job_op_q <= '{
                  valid: 1'b1,
                  chain: job_chain,
                  op: StoreOpFree,
                  beam: job_beam,
                  slot: iter_target_q
              };
            end else begin
              job_state_q <= JobEnd;
            end
          end else if (job_trial_q) begin
            if (job_ref_valid && judge_last_q) begin
              job_state_q <= JobWait;
              job_purpose_q <= job_accept ? PurposeAccept : PurposeRollback;
              job_op_q <= '{
                  valid: 1'b1,
                  chain: job_chain,
                  op: job_accept ? StoreOpAccept : StoreOpRollback,
                  beam: job_beam,
                  slot: '0
              };
            end else begin
              job_state_q <= JobEnd;
            end
          end else if (job_beam_state == BeamCollecting && captures_next >= iter_need_q) begin
            job_state_q <= JobSolve;
            solver_start_q <= 1'b1;
          end else begin
            job_state_q <= JobEnd;
          end
        end

        JobSolve: begin
          if (job_killed) begin
            if (!solver_ctrl_busy && !solver_start_q) begin
              job_state_q <= JobEnd;
            end
          end else if (solver_ctrl_done) begin
            if (solver_ctrl_pivot_fail || solver_ctrl_nonfinite) begin
              job_state_q <= JobWait;
              job_purpose_q <= PurposeDrop;
              job_op_q <= '{
                  valid: 1'b1,
                  chain: job_chain,
                  op: StoreOpFree,
                  beam: job_beam,
                  slot: iter_target_q
              };
            end else begin
              job_state_q <= JobCompile;
              compiler_start_q <= 1'b1;
            end
          end
        end

        JobCompile: begin
          if (job_killed) begin
            if (!compiler_ctrl_busy && !compiler_start_q) begin
              job_state_q <= JobEnd;
            end
          end else if (compiler_ctrl_done) begin
            job_state_q <= JobWait;
            job_purpose_q <= compiler_ctrl_error ? PurposeDrop : PurposeMap;
            job_op_q <= '{
                valid: 1'b1,
                chain: job_chain,
                op: compiler_ctrl_error ? StoreOpFree : StoreOpMapTrial,
                beam: job_beam,
                slot: iter_target_q
            };
          end
        end

        JobEnd: begin
          job_state_q   <= JobIdle;
          job_active_q  <= 1'b0;
          job_loop_q    <= 1'b0;
          job_clear_q   <= 1'b0;
          job_trial_q   <= 1'b0;
          release_q     <= 1'b1;
          accumulate_q  <= 1'b0;
          accum_clear_q <= job_clear_q;
        end

        default: job_state_q <= JobIdle;
      endcase
    end
  end

  // Table updates, one per answered op
  assign job_table_open = job_state_q == JobWait && job_rsp
      && (job_purpose_q == PurposeOpen || job_purpose_q == PurposeReopen) && store_ctrl_rsp.ok;
  assign job_table_reopen_fail = job_state_q == JobWait && job_rsp
      && job_purpose_q == PurposeReopen && !store_ctrl_rsp.ok;
  assign job_table_accept = job_state_q == JobWait && job_rsp && job_purpose_q == PurposeAccept;
  assign job_table_rollback = job_state_q == JobWait && job_rsp && job_purpose_q == PurposeRollback;
  assign job_table_drop = job_state_q == JobWait && job_rsp && job_purpose_q == PurposeDrop
      && job_on_iteration;
  assign job_table_map = job_state_q == JobWait && job_rsp && job_purpose_q == PurposeMap
      && store_ctrl_rsp.ok;
  assign job_table_use = job_state_q == JobDecide && !job_killed && !job_rejected
      && !job_trial_q && job_beam_state == BeamCollecting;
  assign job_table_judge = job_state_q == JobDecide && !job_killed && !job_rejected
      && job_trial_q && job_ref_valid;
  assign job_table_ref_read = job_state_q == JobClassify && regs_ctrl_cfg.enable
      && regs_ctrl_cfg.beam_enable[jc][jb] && job_beam_state == BeamTrial;

  // Beam records, trial records and references
  lbg_adapt_ctrl_table u_table (
      .clk(clk),
      .rst_n(rst_n),
      .regs_ctrl_enable(regs_ctrl_cfg.enable),
      .regs_ctrl_chain_enable(regs_ctrl_chain_enable),
      .regs_ctrl_trial_captures(regs_ctrl_cfg.trial_captures),
      .cleanup(cleanup || regs_ctrl_abort),
      .regs_store_win_req(regs_store_win_req),
      .store_regs_win_rsp(store_regs_win_rsp),
      .job_chain(job_chain),
      .job_beam(job_beam),
      .job_port(job_rec_q.port),
      .job_source(job_rec_q.beam_slot),
      .job_figures('{acp: job_quality_q.acp, nmse: job_quality_q.nmse}),
      .job_view(table_job_view),
      .job_trial(table_job_trial),
      .job_open(job_table_open),
      .job_reopen_fail(job_table_reopen_fail),
      .job_accept(job_table_accept),
      .job_rollback(job_table_rollback),
      .job_drop(job_table_drop),
      .job_map(job_table_map),
      .job_use(job_table_use),
      .job_use_solving(captures_next >= iter_need_q),
      .job_judge(job_table_judge),
      .job_judge_nmse_sum(judge_nmse_sum_q),
      .job_judge_acp_sum(judge_acp_sum_q),
      .job_ref_read(job_table_ref_read),
      .job_ref(table_job_ref),
      .store_ctrl_rsp_ok(store_ctrl_rsp.ok),
      .store_ctrl_rsp_generation(store_ctrl_rsp.generation),
      .bg_rsp(bg_rsp),
      .bg_purpose(bg_purpose),
      .bg_chain(bg_chain),
      .bg_beam(bg_beam),
      .iter_chain(iter_chain_q),
      .iter_beam(iter_beam_q),
      .iter_collecting(table_iter_collecting),
      .trial_held(trial_held),
      .trial_expired(trial_expired),
      .trial(table_trial),
      .regs_ref_read(regs_ctrl_ref_read),
      .regs_ref_index(regs_ctrl_ref_index),
      .ref_regs_figures(ctrl_regs_ref),
      .ctrl_regs_view(ctrl_regs_view),
      .ctrl_regs_trial(ctrl_regs_trial)
  );

  // Open iteration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iter_open_q <= 1'b0;
      iter_chain_q <= '0;
      iter_beam_q <= '0;
      iter_target_q <= '0;
      iter_captures_q <= '0;
      iter_need_q <= '0;
      iter_count_q <= '0;
    end else begin
      if (iter_counting && !iter_expired) begin
        iter_count_q <= iter_count_q + TimerWidth'(1);
      end

      if (job_table_open) begin
        iter_open_q <= 1'b1;
        iter_chain_q <= job_chain;
        iter_beam_q <= job_beam;
        iter_target_q <= store_ctrl_rsp.slot;
        iter_captures_q <= '0;
        iter_need_q <= regs_ctrl_cfg.captures;
        iter_count_q <= '0;
      end else if (job_table_drop || job_table_map) begin
        iter_open_q <= 1'b0;
      end

      // A used capture joins the iteration
      if (job_table_use) begin
        iter_captures_q <= captures_next;
      end

      // The iteration timer restarts when a job of the iteration ends
      if (job_state_q == JobEnd && job_on_iteration) begin
        iter_count_q <= '0;
      end

      if (bg_rsp && (bg_purpose == BgFreeIteration || bg_purpose == BgIterationTimeout)) begin
        iter_open_q <= 1'b0;
      end
    end
  end

  // Events
  always_comb begin
    event_next = '0;
    event_next.discard = (job_state_q == JobClassify && regs_ctrl_cfg.enable
        && regs_ctrl_cfg.beam_enable[jc][jb] && !regs_ctrl_abort
        && (!regs_ctrl_chain_enable[jc] || job_stale || (iter_open_q && !job_on_iteration)
            || job_beam_state == BeamSolving))
        || (job_state_q == JobDecide && !job_killed && job_stale);
    event_next.decline = job_state_q == JobWait && job_rsp && job_purpose_q == PurposeOpen
        && !store_ctrl_rsp.ok && !job_killed;
    event_next.edge_lag = job_state_q == JobDecide && !job_killed && !job_stale && job_edge_q;
    event_next.low_power = job_state_q == JobDecide && !job_killed && !job_stale && !job_edge_q
        && job_low_power;
    event_next.trial_noref = job_state_q == JobDecide && !job_killed && !job_rejected
        && job_trial_q && !job_ref_valid;
    event_next.accept = job_state_q == JobWait && job_rsp && job_purpose_q == PurposeAccept
        && store_ctrl_rsp.ok && !job_killed;
    event_next.rollback = job_state_q == JobWait && job_rsp && job_purpose_q == PurposeRollback
        && store_ctrl_rsp.ok && !job_killed;
    event_next.trial = job_state_q == JobWait && job_rsp && job_purpose_q == PurposeMap
        && store_ctrl_rsp.ok && !job_killed;
    event_next.refused = (job_state_q == JobWait && job_rsp && job_purpose_q == PurposeMap
        && !store_ctrl_rsp.ok && !job_killed)
        || (job_state_q == JobCompile && !job_killed && compiler_ctrl_done && compiler_ctrl_error);
    event_next.pivot_fail = job_state_q == JobSolve && !job_killed && solver_ctrl_done
        && solver_ctrl_pivot_fail;
    event_next.nonfinite = job_state_q == JobSolve && !job_killed && solver_ctrl_done
        && !solver_ctrl_pivot_fail && solver_ctrl_nonfinite;
    event_next.solve_start = solver_start_q;
    event_next.saturation = (solver_start_q && !job_killed && accum_ctrl_saturated)
        || (job_state_q == JobCompile && !job_killed && compiler_ctrl_done
            && !compiler_ctrl_error && compiler_ctrl_saturated);
    event_next.iteration_timeout = bg_rsp && bg_purpose == BgIterationTimeout;
    event_next.trial_timeout = bg_rsp && bg_purpose == BgTrialTimeout && store_ctrl_rsp.ok;
  end

  // Flags toward the capture engine and the stores, all from flops. A take of an adapting beam
  // counts as a job from T+1 on, so a REMAP or FORCE that would meet it is refused.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decline_q <= '0;
      beam_busy_q <= '0;
      job_idle_q <= 1'b1;
      chain_work_q <= '0;
      event_q <= '0;
    end else begin
      event_q <= event_next;
      job_idle_q <= !job_active_q && !take_loop && !op_busy && !job_op_q.valid && bg_idle;
      for (int c = 0; c < NumChains; c++) begin
        chain_work_q[c] <= (iter_open_q && iter_chain_q == lbg_chain_id_t'(c))
            || (job_live && job_chain == lbg_chain_id_t'(c))
            || (op_busy && ctrl_store_op.chain == lbg_chain_id_t'(c));
        for (int t = 0; t < NumSpares; t++) begin
          if (table_trial[c][t].valid) begin
            chain_work_q[c] <= 1'b1;
          end
        end
        for (int b = 0; b < NumBeams; b++) begin
          decline_q[c][b] <= regs_ctrl_cfg.enable && regs_ctrl_cfg.beam_enable[c][b]
              && iter_open_q
              && (iter_chain_q != lbg_chain_id_t'(c) || iter_beam_q != lbg_beam_id_t'(b)
                  || ctrl_regs_view[c][b].state == BeamSolving);
          beam_busy_q[c][b] <= ctrl_regs_view[c][b].state == BeamCollecting
              || ctrl_regs_view[c][b].state == BeamSolving
              || (job_active_q && job_loop_q && !job_kill_q && job_chain == lbg_chain_id_t'(c)
                  && job_beam == lbg_beam_id_t'(b))
              || (take_loop && hc == ChainBits'(c) && hb == BeamBits'(b));
        end
      end
    end
  end

  assign ctrl_capture_decline = decline_q;
  assign ctrl_store_beam_busy = beam_busy_q;
  assign ctrl_store_job_idle = {NumChains{job_idle_q}};
  assign ctrl_regs_event = event_q;

  // Window hold of a disabled chain: its iteration, trials, ops and a job that may still write
  // its store. A killed job that only finishes its measurement is left out, because it
  // touches no slot and would hold the window for up to a whole measurement.
  always_comb begin
    for (int c = 0; c < NumChains; c++) begin
      ctrl_chain_hold[c] = !regs_ctrl_chain_enable[c] && chain_work_q[c];
    end
  end

  // Status
  always_comb begin
    ctrl_regs_status.job = job_active_q && job_loop_q;
    ctrl_regs_status.open = iter_open_q;
    ctrl_regs_status.chain = iter_open_q ? iter_chain_q : '0;
    ctrl_regs_status.beam = iter_open_q ? iter_beam_q : '0;
    ctrl_regs_status.captures = iter_open_q ? iter_captures_q : '0;
    ctrl_regs_status.cleanup = cleanup;
    ctrl_regs_status.chain_cleanup = chain_cleanup_held;
  end

  // The head's valid is the take, answers carry no data for table ops, and the job machine
  // reads neither the predecessor, the trial fields of its view nor the trial timer
  logic unused_ctrl;
  assign unused_ctrl = ^{
    capture_ctrl_head.valid,
    store_ctrl_rsp.rdata,
    table_job_view.predecessor,
    table_job_view.trial_judged,
    table_job_view.trial_record,
    table_job_trial.valid,
    table_job_trial.beam,
    table_job_trial.count
  };

endmodule
