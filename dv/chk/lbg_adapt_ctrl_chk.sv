// Adaptation control: one iteration, one capture slot per job, store ports answered once,
// exclusive FMA issue, flags that follow the beam states, trial records that match the beams on
// trial, and progress of the chain-disable cleanup and of expired timers
module lbg_adapt_ctrl_chk
  import lbg_pkg::*;
  import lbg_capture_pkg::*;
  import lbg_adapt_pkg::*;
  import lbg_adapt_ctrl_pkg::*;
#(
    // Clocks for a few store ops of the control, each about 6 clocks from decision to answer
    parameter int unsigned OpsBound = 64
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input lbg_beam_view_t   [ NumChains-1:0][ NumBeams-1:0] ctrl_regs_view,
    input lbg_trial_rec_t   [ NumChains-1:0][NumSpares-1:0] ctrl_regs_trial,
    input logic                                             loop_enable,
    input logic                                             loop_abort,
    input logic                                             take,
    input lbg_loop_status_t                                 ctrl_regs_status,
    input lbg_slot_mask_t                                   ctrl_capture_busy,
    input lbg_slot_mask_t                                   ctrl_capture_release,
    input lbg_beam_mask_t                                   ctrl_capture_decline,
    input lbg_store_req_t   [ NumChains-1:0]                adapt_store_req,
    input lbg_store_rsp_t   [ NumChains-1:0]                store_adapt_rsp,
    input lbg_fma_req_t                                     solver_fma_req,
    input lbg_fma_req_t                                     compiler_fma_req,
    input logic                                             solver_busy,
    input logic                                             compiler_busy,
    input logic                                             solver_start,
    input logic                                             compiler_start,
    input logic             [ NumChains-1:0]                chain_enable,
    input logic                                             job_active,
    input lbg_chain_id_t                                    job_chain,
    input lbg_beam_id_t                                     job_beam,
    input logic                                             iter_counting,
    input logic             [TimerWidth-1:0]                iter_count,
    input logic             [TimerWidth-1:0]                iteration_timeout,
    input logic             [TimerWidth-1:0]                trial_timeout
);

  localparam int unsigned BeamBits = $clog2(NumBeams);

  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Beams that own an iteration, and beams on trial per chain
  int unsigned owners;
  int unsigned trials[NumChains];
  logic owner_is_open_beam;

  always_comb begin
    owners = 0;
    owner_is_open_beam = 1'b1;
    for (int c = 0; c < NumChains; c++) begin
      trials[c] = 0;
      for (int b = 0; b < NumBeams; b++) begin
        if (ctrl_regs_view[c][b].state == BeamCollecting
            || ctrl_regs_view[c][b].state == BeamSolving) begin
          owners++;
          if (ctrl_regs_status.chain != lbg_chain_id_t'(c)
              || ctrl_regs_status.beam != lbg_beam_id_t'(b)) begin
            owner_is_open_beam = 1'b0;
          end
        end
        if (ctrl_regs_view[c][b].state == BeamTrial) begin
          trials[c]++;
        end
      end
    end
  end

  one_iteration :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      owners <= 1 && (owners == 1) == ctrl_regs_status.open && owner_is_open_beam)
  else
    $error(
        "lbg_adapt_ctrl: %0d beams own an iteration, open flag %0d", owners, ctrl_regs_status.open
    );

  // Every beam on trial owns exactly the record its view names, every record in use belongs to
  // a beam on trial, and a free record holds no count or sums
  logic records_match;
  logic records_clear;
  logic records_in_range;
  logic refs_clear;

  always_comb begin
    records_match = 1'b1;
    records_clear = 1'b1;
    records_in_range = 1'b1;
    refs_clear = 1'b1;
    for (int c = 0; c < NumChains; c++) begin
      for (int t = 0; t < NumSpares; t++) begin
        if (ctrl_regs_trial[c][t].valid) begin
          if (ctrl_regs_view[c][BeamBits'(ctrl_regs_trial[c][t].beam)].state != BeamTrial
              || 32'(ctrl_regs_view[c][BeamBits'(ctrl_regs_trial[c][t].beam)].trial_record) != t
              || 32'(ctrl_regs_trial[c][t].beam) >= NumBeams) begin
            records_match = 1'b0;
          end
          if (ctrl_regs_trial[c][t].captures == '0
              || ctrl_regs_trial[c][t].captures > CapturesWidth'(MaxCapturesPerIter)
              || ctrl_regs_trial[c][t].judged > ctrl_regs_trial[c][t].captures) begin
            records_in_range = 1'b0;
          end
        end else if (ctrl_regs_trial[c][t].judged != '0 || ctrl_regs_trial[c][t].nmse_sum != '0
                     || ctrl_regs_trial[c][t].acp_sum != '0) begin
          records_clear = 1'b0;
        end
      end
      for (int b = 0; b < NumBeams; b++) begin
        if (ctrl_regs_view[c][b].state == BeamTrial) begin
          if (!ctrl_regs_trial[c][ctrl_regs_view[c][b].trial_record].valid
              || ctrl_regs_trial[c][ctrl_regs_view[c][b].trial_record].beam
                 != lbg_beam_id_t'(b)) begin
            records_match = 1'b0;
          end
        end
        if (ctrl_regs_view[c][b].ref_valid != '0) begin
          refs_clear = 1'b0;
        end
      end
    end
  end

  trial_records_match :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) records_match)
  else $error("lbg_adapt_ctrl: trial records and beams on trial disagree");

  trial_records_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) records_in_range)
  else $error("lbg_adapt_ctrl: a trial record counts outside 1 to its capture count");

  trial_records_cleared :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) records_clear)
  else $error("lbg_adapt_ctrl: a free trial record keeps a count or a sum");

  // A finished cleanup leaves no iteration, no trial and every beam IDLE
  logic all_idle;
  logic [NumChains-1:0] chain_idle;

  always_comb begin
    for (int c = 0; c < NumChains; c++) begin
      chain_idle[c] = 1'b1;
      for (int b = 0; b < NumBeams; b++) begin
        if (ctrl_regs_view[c][b].state != BeamIdle) begin
          chain_idle[c] = 1'b0;
        end
      end
      for (int t = 0; t < NumSpares; t++) begin
        if (ctrl_regs_trial[c][t].valid) begin
          chain_idle[c] = 1'b0;
        end
      end
    end
    all_idle = &chain_idle && !ctrl_regs_status.open;
  end

  cleanup_leaves_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) $fell(
      ctrl_regs_status.cleanup
  ) |-> all_idle)
  else $error("lbg_adapt_ctrl: abort cleanup ended with a beam that is not IDLE");

  // An abort holds the take from the clock after its write, and its references read 0 one
  // clock later, as for a loop disable
  no_take_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) loop_abort |-> !take)
  else $error("lbg_adapt_ctrl: capture taken in the first clock of an abort");

  refs_cleared_by_abort :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) $past(
      loop_abort
  ) |-> refs_clear)
  else $error("lbg_adapt_ctrl: a reference is valid the clock after an abort took effect");

  // With the loop disabled no reference is valid, one clock after the disable
  refs_cleared_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) !loop_enable && $past(
      !loop_enable
  ) |-> refs_clear)
  else $error("lbg_adapt_ctrl: a reference is valid while the loop is disabled");

  for (genvar c = 0; c < NumChains; c++) begin : g_chain

    trials_per_chain :
    assert property (@(posedge clk) disable iff (!rst_n || !active_q) trials[c] <= NumSpares)
    else $error("lbg_adapt_ctrl: chain %0d has %0d beams on trial", c, trials[c]);

    // One store request outstanding, each answered once
    logic outstanding_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        outstanding_q <= 1'b0;
      end else if (adapt_store_req[c].valid) begin
        outstanding_q <= 1'b1;
      end else if (store_adapt_rsp[c].valid) begin
        outstanding_q <= 1'b0;
      end
    end

    store_one_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n || !active_q)
        adapt_store_req[c].valid |-> !outstanding_q)
    else $error("lbg_adapt: chain %0d store request while one is outstanding", c);

    store_answer_expected :
    assert property (@(posedge clk) disable iff (!rst_n || !active_q)
        store_adapt_rsp[c].valid |-> outstanding_q)
    else $error("lbg_adapt: chain %0d store answer without a request", c);

    store_no_op7 :
    assert property (@(posedge clk) disable iff (!rst_n || !active_q)
        adapt_store_req[c].valid |-> adapt_store_req[c].op != lbg_store_op_e'(3'd7))
    else $error("lbg_adapt: chain %0d store request with the unused op code", c);

    // The open iteration's beam is served unless its set is being solved
    for (genvar b = 0; b < NumBeams; b++) begin : g_beam
      open_beam_served :
      assert property (@(posedge clk) disable iff (!rst_n || !active_q) $past(
          ctrl_regs_view[c][b].state == BeamCollecting
      ) && $past(
          ctrl_regs_view[c][b].state
      ) == ctrl_regs_view[c][b].state |-> !ctrl_capture_decline[c][b])
      else $error("lbg_adapt_ctrl: chain %0d beam %0d declined while collecting", c, b);
    end

  end

  // An iteration whose timer has reached its timeout is dropped within a few ops, also when the
  // timeout was written below the count
  int unsigned iter_overdue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iter_overdue_q <= 0;
    end else if (iter_counting && iter_count >= iteration_timeout) begin
      iter_overdue_q <= iter_overdue_q + 1;
    end else begin
      iter_overdue_q <= 0;
    end
  end

  iteration_expires :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) iter_overdue_q < OpsBound)
  else $error("lbg_adapt_ctrl: iteration timer past its timeout for %0d clocks", iter_overdue_q);

  // A job of the chain blocks its cleanup or holds its trial
  logic [NumChains-1:0] chain_job;

  always_comb begin
    for (int c = 0; c < NumChains; c++) begin
      chain_job[c] = job_active && job_chain == lbg_chain_id_t'(c);
    end
  end

  for (genvar c = 0; c < NumChains; c++) begin : g_progress

    // A chain disabled with an iteration or a trial keeps neither once no job of it is left and
    // its cleanup ops are done, whatever its enable does meanwhile
    logic chain_owns;
    logic disabled_work_q;
    int unsigned disabled_wait_q;

    always_comb begin
      chain_owns = ctrl_regs_status.open && ctrl_regs_status.chain == lbg_chain_id_t'(c);
      for (int t = 0; t < NumSpares; t++) begin
        chain_owns = chain_owns || ctrl_regs_trial[c][t].valid;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        disabled_work_q <= 1'b0;
        disabled_wait_q <= 0;
      end else begin
        if (!chain_enable[c] && chain_owns) begin
          disabled_work_q <= 1'b1;
        end else if (!chain_owns) begin
          disabled_work_q <= 1'b0;
        end
        if (disabled_work_q && chain_owns && !chain_job[c]) begin
          disabled_wait_q <= disabled_wait_q + 1;
        end else begin
          disabled_wait_q <= 0;
        end
      end
    end

    disabled_chain_cleaned :
    assert property (@(posedge clk) disable iff (!rst_n || !active_q) disabled_wait_q < OpsBound)
    else
      $error(
          "lbg_adapt_ctrl: chain %0d keeps an iteration or a trial %0d clocks after its disable",
          c,
          disabled_wait_q
      );

    // LOOP_STATUS shows the disable latch: set the clock after a disabled clock with work,
    // cleared only the clock after a clock without work
    logic chain_latch;
    logic chain_busy;
    logic chain_latch_q;
    logic chain_busy_q;
    logic chain_disabled_busy_q;

    assign chain_latch = ctrl_regs_status.chain_cleanup[c];
    assign chain_busy  = chain_owns || chain_job[c];

    // The previous clock is kept in flops rather than taken with $past, $rose or |=>. In those
    // forms the simulator gets the previous value of a net declared inside a generate loop of
    // several instances wrong, so in the large build they fail falsely or never fire.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chain_latch_q <= 1'b0;
        chain_busy_q <= 1'b0;
        chain_disabled_busy_q <= 1'b0;
      end else begin
        chain_latch_q <= chain_latch;
        chain_busy_q <= chain_busy;
        chain_disabled_busy_q <= !chain_enable[c] && chain_busy;
      end
    end

    chain_latch_sets :
    assert property (@(posedge clk) disable iff (!rst_n || !active_q)
        chain_disabled_busy_q |-> chain_latch)
    else $error("lbg_adapt_ctrl: chain %0d disabled with work but its latch reads 0", c);

    chain_latch_rises :
    assert property (@(posedge clk) disable iff (!rst_n || !active_q)
        chain_latch && !chain_latch_q |-> chain_disabled_busy_q)
    else $error("lbg_adapt_ctrl: chain %0d latch set without a disable with work", c);

    chain_latch_falls :
    assert property (@(posedge clk) disable iff (!rst_n || !active_q)
        !chain_latch && chain_latch_q |-> !chain_busy_q)
    else $error("lbg_adapt_ctrl: chain %0d latch cleared while the chain has work", c);

    chain_latch_leaves_idle :
    assert property (@(posedge clk) disable iff (!rst_n || !active_q)
        !chain_latch && chain_latch_q |-> chain_idle[c] && !chain_owns)
    else $error("lbg_adapt_ctrl: chain %0d disable cleanup ended with a beam that is not IDLE", c);

    // A trial whose timer has reached its timeout is rolled back within a few ops
    for (genvar t = 0; t < NumSpares; t++) begin : g_trial
      int unsigned trial_overdue_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          trial_overdue_q <= 0;
        end else if (ctrl_regs_trial[c][t].valid && ctrl_regs_trial[c][t].count >= trial_timeout
                     && !(chain_job[c] && job_beam == ctrl_regs_trial[c][t].beam)) begin
          trial_overdue_q <= trial_overdue_q + 1;
        end else begin
          trial_overdue_q <= 0;
        end
      end

      trial_expires :
      assert property (@(posedge clk) disable iff (!rst_n || !active_q) trial_overdue_q < OpsBound)
      else
        $error(
            "lbg_adapt_ctrl: chain %0d trial record %0d past its timeout for %0d clocks",
            c,
            t,
            trial_overdue_q
        );
    end

  end

  // A job holds at most one capture slot and releases only that one
  one_capture_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) $onehot0(ctrl_capture_busy))
  else $error("lbg_adapt_ctrl: a job holds two capture slots");

  busy_slot_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      ctrl_capture_busy != '0 && $past(
      ctrl_capture_busy
  ) != '0 |-> ctrl_capture_busy == $past(
      ctrl_capture_busy
  ))
  else $error("lbg_adapt_ctrl: the job's capture slot changed");

  release_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      (ctrl_capture_release & ~ctrl_capture_busy) == '0)
  else $error("lbg_adapt_ctrl: release of a slot the job does not hold");

  // FMA issuers never overlap and issue only while running
  fma_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      !(solver_fma_req.valid && compiler_fma_req.valid))
  else $error("lbg_adapt: solver and compiler issue to the FMA on one clock");

  fma_solver_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      solver_fma_req.valid |-> solver_busy)
  else $error("lbg_adapt: solver FMA issue while idle");

  fma_compiler_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      compiler_fma_req.valid |-> compiler_busy && !solver_busy)
  else $error("lbg_adapt: compiler FMA issue outside its compile");

  solve_compile_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      !(solver_busy && compiler_busy) && !(solver_start && compiler_busy)
      && !(compiler_start && solver_busy))
  else $error("lbg_adapt: solver and compiler run together");

endmodule
