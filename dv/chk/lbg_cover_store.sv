// Cover points of the beam store: slot state changes, adaptation ops and firmware commands
module lbg_cover_store
  import lbg_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic           [1:0] slot_state_q   [NumSlots],
    input logic           [1:0] slot_state_d   [NumSlots],
    input lbg_store_op_e        answered_op,
    input lbg_store_rsp_t       store_adapt_rsp,
    input logic                 window_op,
    input logic                 window_force,
    input logic                 force_accept
);

  localparam logic [1:0] StateFree = 2'd0;
  localparam logic [1:0] StateTarget = 2'd1;
  localparam logic [1:0] StateMapped = 2'd2;
  localparam logic [1:0] StateHeld = 2'd3;

  logic [3:0][3:0] change;
  logic answered;
  logic force_done;

  // Slot state changes of this clock, indexed by old and new state
  always_comb begin
    change = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (slot_state_q[s] != slot_state_d[s]) change[slot_state_q[s]][slot_state_d[s]] = 1'b1;
    end
  end

  assign answered   = store_adapt_rsp.valid && store_adapt_rsp.ok;
  assign force_done = window_op && window_force;

  // Slot states
  cov_slot_free_target :
  cover property (@(posedge clk) disable iff (!rst_n) change[StateFree][StateTarget]);
  cov_slot_target_free :
  cover property (@(posedge clk) disable iff (!rst_n) change[StateTarget][StateFree]);
  cov_slot_target_mapped :
  cover property (@(posedge clk) disable iff (!rst_n) change[StateTarget][StateMapped]);
  cov_slot_mapped_held :
  cover property (@(posedge clk) disable iff (!rst_n) change[StateMapped][StateHeld]);
  cov_slot_held_free :
  cover property (@(posedge clk) disable iff (!rst_n) change[StateHeld][StateFree]);
  cov_slot_held_mapped :
  cover property (@(posedge clk) disable iff (!rst_n) change[StateHeld][StateMapped]);
  cov_slot_mapped_free :
  cover property (@(posedge clk) disable iff (!rst_n) change[StateMapped][StateFree]);
  cov_slot_free_mapped :
  cover property (@(posedge clk) disable iff (!rst_n) change[StateFree][StateMapped]);

  // Adaptation ops answered with ok
  cov_op_reserve :
  cover property (@(posedge clk) disable iff (!rst_n) answered && (answered_op == StoreOpReserve));
  cov_op_free :
  cover property (@(posedge clk) disable iff (!rst_n) answered && (answered_op == StoreOpFree));
  cov_op_read :
  cover property (@(posedge clk) disable iff (!rst_n) answered && (answered_op == StoreOpRead));
  cov_op_write :
  cover property (@(posedge clk) disable iff (!rst_n) answered && (answered_op == StoreOpWrite));
  cov_op_map_trial :
  cover property (@(posedge clk) disable iff (!rst_n) answered && (answered_op == StoreOpMapTrial));
  cov_op_accept :
  cover property (@(posedge clk) disable iff (!rst_n) answered && (answered_op == StoreOpAccept));
  cov_op_rollback :
  cover property (@(posedge clk) disable iff (!rst_n) answered && (answered_op == StoreOpRollback));
  cov_op_refused :
  cover property (@(posedge clk) disable iff (!rst_n) store_adapt_rsp.valid && !store_adapt_rsp.ok);

  // Firmware FORCE
  cov_force_accept :
  cover property (@(posedge clk) disable iff (!rst_n) force_done && force_accept);
  cov_force_rollback :
  cover property (@(posedge clk) disable iff (!rst_n) force_done && !force_accept);

endmodule
