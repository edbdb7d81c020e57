// Cover points of the adaptation control: every outcome of a capture and of a job
module lbg_cover_ctrl
  import lbg_adapt_ctrl_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  classify,
    input logic                  loop_enable,
    input logic                  beam_enable,
    input logic                  beam_collecting,
    input logic                  opened,
    input logic                  measuring,
    input logic                  measure_done,
    input logic                  killed,
    input lbg_loop_event_t       event_next,
    input lbg_loop_event_t       event_q,
    input logic                  solver_abort,
    input logic                  compiler_abort,
    input logic                  judge,
    input logic                  judge_last,
    input logic            [2:0] trial_captures,
    input logic                  op_drop,
    input logic            [2:0] op_purpose,
    input logic                  decide_killed,
    input logic                  decide_trial,
    input logic                  trial_accept
);

  // Purpose codes of a job op, in the order of the control's own list
  localparam logic [2:0] PurposeOpen = 3'd0;
  localparam logic [2:0] PurposeAccept = 3'd1;
  localparam logic [2:0] PurposeReopen = 3'd2;
  localparam logic [2:0] PurposeRollback = 3'd3;
  localparam logic [2:0] PurposeDrop = 3'd4;
  localparam logic [2:0] PurposeMap = 3'd5;

  logic measured_only;
  logic joined;
  logic measure_abort;

  assign measured_only = classify && !(loop_enable && beam_enable);
  assign joined = classify && loop_enable && beam_enable && !event_next.discard && beam_collecting;
  assign measure_abort = measuring && measure_done && killed;

  // Classification of a capture
  cov_loop_measured_only :
  cover property (@(posedge clk) disable iff (!rst_n) measured_only);
  cov_loop_discard :
  cover property (@(posedge clk) disable iff (!rst_n) event_q.discard);
  cov_loop_decline :
  cover property (@(posedge clk) disable iff (!rst_n) event_q.decline);
  cov_loop_open :
  cover property (@(posedge clk) disable iff (!rst_n) opened);
  cov_loop_join :
  cover property (@(posedge clk) disable iff (!rst_n) joined);

  // Decisions and their ends
  cov_loop_trial :
  cover property (@(posedge clk) disable iff (!rst_n) event_q.trial);
  cov_loop_accept :
  cover property (@(posedge clk) disable iff (!rst_n) event_q.accept);
  cov_loop_rollback :
  cover property (@(posedge clk) disable iff (!rst_n) event_q.rollback);
  cov_loop_low_power :
  cover property (@(posedge clk) disable iff (!rst_n) event_q.low_power);
  cov_loop_pivot_fail :
  cover property (@(posedge clk) disable iff (!rst_n) event_q.pivot_fail);
  cov_loop_saturation :
  cover property (@(posedge clk) disable iff (!rst_n) event_q.saturation);

  // Trial captures: decided on one and on four, counted and not yet decided, and discarded
  // for want of a reference
  cov_loop_trial_decide_k1 :
  cover property (@(posedge clk) disable iff (!rst_n) judge && judge_last && trial_captures == 3'd1);
  cov_loop_trial_decide_k4 :
  cover property (@(posedge clk) disable iff (!rst_n) judge && judge_last && trial_captures == 3'd4);
  cov_loop_trial_counted :
  cover property (@(posedge clk) disable iff (!rst_n) judge && !judge_last);
  cov_loop_trial_noref :
  cover property (@(posedge clk) disable iff (!rst_n) event_q.trial_noref);

  // Solves ended by a coefficient that is not finite
  cov_loop_nonfinite :
  cover property (@(posedge clk) disable iff (!rst_n) event_q.nonfinite);

  // Timers
  cov_loop_iteration_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) event_q.iteration_timeout);
  cov_loop_trial_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) event_q.trial_timeout);

  // Abort or chain disable with a job in flight
  cov_loop_abort_measure :
  cover property (@(posedge clk) disable iff (!rst_n) measure_abort);
  cov_loop_abort_solve :
  cover property (@(posedge clk) disable iff (!rst_n) solver_abort);
  cov_loop_abort_compile :
  cover property (@(posedge clk) disable iff (!rst_n) compiler_abort);

  // A kill that drops a job op before it reaches the store port, op by op, and a kill in the
  // decision clock of a trial. They are not in the test plan, so the coverage report lists
  // them with the other checker covers.
  kill_drop_reserve :
  cover property (@(posedge clk) disable iff (!rst_n) op_drop && op_purpose == PurposeOpen);
  kill_drop_reopen :
  cover property (@(posedge clk) disable iff (!rst_n) op_drop && op_purpose == PurposeReopen);
  kill_drop_map :
  cover property (@(posedge clk) disable iff (!rst_n) op_drop && op_purpose == PurposeMap);
  kill_drop_free :
  cover property (@(posedge clk) disable iff (!rst_n) op_drop && op_purpose == PurposeDrop);
  kill_drop_accept :
  cover property (@(posedge clk) disable iff (!rst_n) op_drop && op_purpose == PurposeAccept);
  kill_drop_rollback :
  cover property (@(posedge clk) disable iff (!rst_n) op_drop && op_purpose == PurposeRollback);
  kill_decide_accept :
  cover property (@(posedge clk) disable iff (!rst_n) decide_killed && decide_trial && trial_accept);
  kill_decide_rollback :
  cover property (@(posedge clk) disable iff (!rst_n) decide_killed && decide_trial && !trial_accept);

endmodule
