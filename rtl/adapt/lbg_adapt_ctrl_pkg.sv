// Adaptation control states, settings and the records between the control and the engine
package lbg_adapt_ctrl_pkg;

  import lbg_pkg::*;
  import lbg_adapt_pkg::*;

  // The control, its register bank and the engine each use only part of the package
  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned TimerWidth = 32;
  localparam int unsigned CapturesWidth = 3;
  localparam int unsigned LoopCounterWidth = 16;
  localparam int unsigned TrialSumWidth = 20;
  localparam logic [TimerWidth-1:0] TimeoutReset = 32'h0100_0000;
  localparam logic [LogWidth-1:0] EnergyFloorReset = 16'h8000;
  localparam logic [CapturesWidth-1:0] CapturesReset = 3'd1;

  typedef enum logic [1:0] {
    BeamIdle       = 2'd0,
    BeamCollecting = 2'd1,
    BeamSolving    = 2'd2,
    BeamTrial      = 2'd3
  } lbg_beam_state_e;

  // Settings of the control from its registers
  typedef struct packed {
    logic                               enable;
    logic [CapturesWidth-1:0]           captures;
    logic [CapturesWidth-1:0]           trial_captures;
    lbg_log2_t                          margin;
    lbg_log2_t                          acp_tolerance;
    lbg_log2_t                          energy_floor;
    logic [TimerWidth-1:0]              iteration_timeout;
    logic [TimerWidth-1:0]              trial_timeout;
    logic [NumChains-1:0][NumBeams-1:0] beam_enable;
  } lbg_loop_cfg_t;

  // Events of the control, one clock each, toward its counters and IRQ_STATUS
  typedef struct packed {
    logic rollback;
    logic iteration_timeout;
    logic trial_timeout;
    logic pivot_fail;
    logic saturation;
    logic low_power;
    logic discard;
    logic decline;
    logic trial;
    logic accept;
    logic trial_noref;
    logic nonfinite;
    logic edge_lag;
    logic refused;
    logic solve_start;
  } lbg_loop_event_t;

  localparam int unsigned LoopEvents = $bits(lbg_loop_event_t);

  // IRQ_STATUS bits of the control, in lbg_regs order from LOOP_ROLLBACK
  typedef struct packed {
    logic nonfinite;
    logic trial;
    logic saturation;
    logic pivot_fail;
    logic timeout;
    logic rollback;
  } lbg_loop_irq_t;

  // Readback of one beam
  typedef struct packed {
    lbg_beam_state_e              state;
    logic [PortsPerChain-1:0]     ref_valid;
    lbg_slot_id_t                 predecessor;
    lbg_gen_t                     generation;
    logic [CapturesWidth-1:0]     trial_judged;
    logic [$clog2(NumSpares)-1:0] trial_record;
  } lbg_beam_view_t;

  // Reference figures of one (chain, beam, port), as the reference RAM holds them
  typedef struct packed {
    lbg_log2_t acp;
    lbg_log2_t nmse;
  } lbg_ref_figures_t;

  localparam int unsigned RefEntries = NumChains * NumBeams * PortsPerChain;
  localparam int unsigned RefIndexWidth = $clog2(RefEntries);

  // Status of the open iteration and the job
  typedef struct packed {
    logic                     job;
    logic                     open;
    lbg_chain_id_t            chain;
    lbg_beam_id_t             beam;
    logic [CapturesWidth-1:0] captures;
    logic                     cleanup;
    logic [NumChains-1:0]     chain_cleanup;
  } lbg_loop_status_t;

  // What a background op of the control is for
  typedef enum logic [1:0] {
    BgFreeIteration,
    BgRollbackTrial,
    BgTrialTimeout,
    BgIterationTimeout
  } lbg_bg_purpose_e;

  // Trial record of one spare of a chain: timer, captures to judge, captures judged and sums
  typedef struct packed {
    logic                            valid;
    lbg_beam_id_t                    beam;
    logic [TimerWidth-1:0]           count;
    logic [CapturesWidth-1:0]        captures;
    logic [CapturesWidth-1:0]        judged;
    logic signed [TrialSumWidth-1:0] nmse_sum;
    logic signed [TrialSumWidth-1:0] acp_sum;
  } lbg_trial_rec_t;

  // One table op of the control toward a chain's beam store
  typedef struct packed {
    logic          valid;
    lbg_chain_id_t chain;
    lbg_store_op_e op;
    lbg_beam_id_t  beam;
    lbg_slot_id_t  slot;
  } lbg_ctrl_op_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
