// Background ops of the adaptation control and the control's one table-op port
//
// Between jobs the control frees the open iteration of a chain that is disabled or aborted,
// rolls back its trials, and acts on expired iteration and trial timers. We pick one such op at a
// time, cleanup first, and share a single op register with the job machine, which a background
// op takes ahead of a waiting job op. Every answer goes back to the machine whose op it was.
// A chain disable is latched until that chain's work is gone, so an enable that comes back
// before a killed job has ended still gets the whole cleanup.
module lbg_adapt_ctrl_bg
  import lbg_pkg::*;
  import lbg_adapt_ctrl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input lbg_loop_cfg_t                 regs_ctrl_cfg,
    input logic                          regs_ctrl_abort,
    input logic          [NumChains-1:0] regs_ctrl_chain_enable,

    // Open iteration and trial timers
    input logic                            iter_open,
    input lbg_chain_id_t                   iter_chain,
    input lbg_beam_id_t                    iter_beam,
    input lbg_slot_id_t                    iter_target,
    input logic           [TimerWidth-1:0] iter_count,
    input logic                            iter_collecting,
    input lbg_trial_rec_t                  trial          [NumChains][NumSpares],

    // Job machine
    input  logic          job_active,
    input  logic          job_loop,
    input  logic          job_live,
    input  lbg_chain_id_t job_chain,
    input  lbg_beam_id_t  job_beam,
    input  lbg_ctrl_op_t  job_op,
    output logic          job_op_taken,
    output logic          job_rsp,

    // Op port
    output lbg_ctrl_op_t ctrl_store_op,
    input  logic         store_ctrl_op_taken,
    input  logic         store_ctrl_rsp_valid,
    output logic         op_busy,

    // Background state
    output logic                            bg_want,
    output logic                            bg_idle,
    output logic                            bg_rsp,
    output lbg_bg_purpose_e                 bg_purpose,
    output lbg_chain_id_t                   bg_chain,
    output lbg_beam_id_t                    bg_beam,
    output logic                            cleanup,
    output logic                            chain_cleanup     [NumChains],
    output logic            [NumChains-1:0] chain_cleanup_held,
    output logic                            iter_counting,
    output logic                            iter_expired,
    output logic                            trial_held        [NumChains][NumSpares],
    output logic                            trial_expired     [NumChains][NumSpares]
);

  localparam int unsigned ChainBits = (NumChains > 1) ? $clog2(NumChains) : 1;

  typedef enum logic {
    BgIdle,
    BgWait
  } bg_state_e;

  bg_state_e                       bg_state_q;
  lbg_bg_purpose_e                 bg_purpose_q;
  lbg_ctrl_op_t                    bg_op_q;
  lbg_chain_id_t                   bg_chain_q;
  lbg_beam_id_t                    bg_beam_q;
  logic                            cleanup_q;
  lbg_ctrl_op_t                    op_q;
  logic                            op_wait_q;
  logic                            op_owner_bg_q;
  logic            [NumChains-1:0] chain_cleanup_q;

  logic            [NumChains-1:0] chain_work;
  logic                            any_work;
  logic                            iter_pick;
  logic                            rollback_found;
  lbg_chain_id_t                   rollback_chain;
  lbg_beam_id_t                    rollback_beam;
  logic                            timeout_found;
  lbg_chain_id_t                   timeout_chain;
  lbg_beam_id_t                    timeout_beam;
  lbg_ctrl_op_t                    pick_op;
  lbg_bg_purpose_e                 pick_purpose;
  lbg_chain_id_t                   pick_chain;
  lbg_beam_id_t                    pick_beam;
  logic                            load_op;

  // Answers of the op port
  assign job_rsp = store_ctrl_rsp_valid && op_wait_q && !op_owner_bg_q;
  assign bg_rsp = store_ctrl_rsp_valid && op_wait_q && op_owner_bg_q;
  assign load_op = !op_q.valid && !op_wait_q;
  assign job_op_taken = job_op.valid && load_op && !bg_op_q.valid;

  // Cleanup requests
  always_comb begin
    any_work = iter_open || (job_active && job_loop);
    for (int c = 0; c < NumChains; c++) begin
      for (int k = 0; k < NumSpares; k++) begin
        any_work = any_work || trial[c][k].valid;
      end
    end
    for (int c = 0; c < NumChains; c++) begin
      chain_work[c] = (iter_open && iter_chain == lbg_chain_id_t'(c))
          || (job_active && job_loop && job_chain == lbg_chain_id_t'(c));
      for (int k = 0; k < NumSpares; k++) begin
        chain_work[c] = chain_work[c] || trial[c][k].valid;
      end
      chain_cleanup[c] = cleanup_q || regs_ctrl_abort || !regs_ctrl_cfg.enable
          || !regs_ctrl_chain_enable[c] || chain_cleanup_q[c];
    end
  end

  // Chain disable, held until the chain's iteration, trials and job are gone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_cleanup_q <= '0;
    end else begin
      for (int c = 0; c < NumChains; c++) begin
        if (!regs_ctrl_chain_enable[c] && chain_work[c]) begin
          chain_cleanup_q[c] <= 1'b1;
        end else if (!chain_work[c] && bg_state_q == BgIdle) begin
          chain_cleanup_q[c] <= 1'b0;
        end
      end
    end
  end

  assign chain_cleanup_held = chain_cleanup_q;

  // Timers
  assign iter_counting = iter_open && !job_active && iter_collecting;
  assign iter_expired = iter_counting && iter_count >= regs_ctrl_cfg.iteration_timeout;

  always_comb begin
    for (int c = 0; c < NumChains; c++) begin
      for (int k = 0; k < NumSpares; k++) begin
        trial_held[c][k] = job_active && job_chain == lbg_chain_id_t'(c)
            && job_beam == trial[c][k].beam;
        trial_expired[c][k] = trial[c][k].valid && !trial_held[c][k]
            && trial[c][k].count >= regs_ctrl_cfg.trial_timeout;
      end
    end
  end

  // Pick, in this order: the iteration of a chain in cleanup, the trials of chains in cleanup,
  // an expired iteration, expired trials. Trials go chain by chain and beam by beam. A killed job
  // outside its compile no longer touches the store, so its iteration and trial need not wait.
  assign iter_pick = iter_open && chain_cleanup[ChainBits'(iter_chain)]
      && !(job_live && job_chain == iter_chain);

  always_comb begin
    rollback_found = 1'b0;
    rollback_chain = '0;
    rollback_beam  = '0;
    timeout_found  = 1'b0;
    timeout_chain  = '0;
    timeout_beam   = '0;
    for (int c = 0; c < NumChains; c++) begin
      for (int k = 0; k < NumSpares; k++) begin
        if (trial[c][k].valid && chain_cleanup[c] && !(trial_held[c][k] && job_live)
            && (!rollback_found || (rollback_chain == lbg_chain_id_t'(c)
                                    && trial[c][k].beam < rollback_beam))) begin
          rollback_found = 1'b1;
          rollback_chain = lbg_chain_id_t'(c);
          rollback_beam  = trial[c][k].beam;
        end
        if (trial_expired[c][k] && !chain_cleanup[c]
            && (!timeout_found || (timeout_chain == lbg_chain_id_t'(c)
                                   && trial[c][k].beam < timeout_beam))) begin
          timeout_found = 1'b1;
          timeout_chain = lbg_chain_id_t'(c);
          timeout_beam  = trial[c][k].beam;
        end
      end
    end
  end

  always_comb begin
    bg_want = iter_pick || rollback_found || iter_expired || timeout_found;
    pick_op = '0;
    pick_op.valid = bg_want;
    if (iter_pick || (!rollback_found && iter_expired)) begin
      pick_purpose = iter_pick ? BgFreeIteration : BgIterationTimeout;
      pick_chain = iter_chain;
      pick_beam = iter_beam;
      pick_op.op = StoreOpFree;
      pick_op.slot = iter_target;
    end else begin
      pick_purpose = rollback_found ? BgRollbackTrial : BgTrialTimeout;
      pick_chain = rollback_found ? rollback_chain : timeout_chain;
      pick_beam = rollback_found ? rollback_beam : timeout_beam;
      pick_op.op = StoreOpRollback;
      pick_op.slot = '0;
    end
    pick_op.chain = pick_chain;
    pick_op.beam  = pick_beam;
  end

  // Background machine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bg_state_q <= BgIdle;
      bg_purpose_q <= BgFreeIteration;
      bg_op_q <= '0;
      bg_chain_q <= '0;
      bg_beam_q <= '0;
      cleanup_q <= 1'b0;
    end else begin
      if (regs_ctrl_abort || (!regs_ctrl_cfg.enable && any_work)) begin
        cleanup_q <= 1'b1;
      end else if (cleanup_q && !any_work && bg_state_q == BgIdle) begin
        cleanup_q <= 1'b0;
      end
      if (bg_op_q.valid && load_op) begin
        bg_op_q.valid <= 1'b0;
      end
      unique case (bg_state_q)
        BgIdle: begin
          if (bg_want && !job_op.valid && !op_q.valid && !op_wait_q) begin
            bg_state_q <= BgWait;
            bg_op_q <= pick_op;
            bg_purpose_q <= pick_purpose;
            bg_chain_q <= pick_chain;
            bg_beam_q <= pick_beam;
          end
        end
        BgWait: begin
          if (bg_rsp) begin
            bg_state_q <= BgIdle;
          end
        end
        default: bg_state_q <= BgIdle;
      endcase
    end
  end

  // Op register, a background op first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q <= '0;
      op_wait_q <= 1'b0;
      op_owner_bg_q <= 1'b0;
    end else begin
      if (op_q.valid && store_ctrl_op_taken) begin
        op_q.valid <= 1'b0;
        op_wait_q  <= 1'b1;
      end else if (load_op) begin
        if (bg_op_q.valid) begin
          op_q <= bg_op_q;
          op_owner_bg_q <= 1'b1;
        end else if (job_op.valid) begin
          op_q <= job_op;
          op_owner_bg_q <= 1'b0;
        end
      end
      if (store_ctrl_rsp_valid && op_wait_q) begin
        op_wait_q <= 1'b0;
      end
    end
  end

  assign ctrl_store_op = op_q;
  assign op_busy = op_q.valid || op_wait_q || bg_op_q.valid;
  assign bg_idle = bg_state_q == BgIdle;
  assign bg_purpose = bg_purpose_q;
  assign bg_chain = bg_chain_q;
  assign bg_beam = bg_beam_q;
  assign cleanup = cleanup_q;

  // Only the enable and the two timeouts are used here
  logic unused_cfg;
  assign unused_cfg = ^{regs_ctrl_cfg.captures, regs_ctrl_cfg.trial_captures, regs_ctrl_cfg.margin,
                        regs_ctrl_cfg.acp_tolerance, regs_ctrl_cfg.energy_floor,
                        regs_ctrl_cfg.beam_enable};

endmodule
