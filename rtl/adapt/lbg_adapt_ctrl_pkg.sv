// Adaptation control states, settings and the records between the control and the engine
package lbg_adapt_ctrl_pkg;

  import lbg_pkg::*;
  import lbg_adapt_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned TimerWidth = 32;
  localparam int unsigned CapturesWidth = 3;
  localparam int unsigned LoopCounterWidth = 16;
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
  } lbg_loop_event_t;

  localparam int unsigned LoopEvents = $bits(lbg_loop_event_t);

  // IRQ_STATUS bits of the control, in lbg_regs order from LOOP_ROLLBACK
  typedef struct packed {
    logic trial;
    logic saturation;
    logic pivot_fail;
    logic timeout;
    logic rollback;
  } lbg_loop_irq_t;

  // Readback of one beam
  typedef struct packed {
    lbg_beam_state_e state;
    logic            ref_valid;
    lbg_slot_id_t    predecessor;
    lbg_gen_t        generation;
    lbg_log2_t       ref_nmse;
    lbg_log2_t       ref_acp;
  } lbg_beam_view_t;

  // Status of the open iteration and the job
  typedef struct packed {
    logic                     job;
    logic                     open;
    lbg_chain_id_t            chain;
    lbg_beam_id_t             beam;
    logic [CapturesWidth-1:0] captures;
    logic                     cleanup;
  } lbg_loop_status_t;

  // What a background op of the control is for
  typedef enum logic [1:0] {
    BgFreeIteration,
    BgRollbackTrial,
    BgTrialTimeout,
    BgIterationTimeout
  } lbg_bg_purpose_e;

  // Trial timer of one spare of a chain
  typedef struct packed {
    logic                  valid;
    lbg_beam_id_t          beam;
    logic [TimerWidth-1:0] count;
  } lbg_trial_timer_t;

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
