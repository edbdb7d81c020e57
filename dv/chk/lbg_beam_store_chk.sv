// Beam store invariants: slot write legality, table consistency and one request per port
module lbg_beam_store_chk
  import lbg_pkg::*;
#(
    parameter int unsigned RamAddrWidth = 11
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              regs_chain_enable,
    input logic                              ram_en,
    input logic                              ram_write,
    input logic           [RamAddrWidth-1:0] ram_addr,
    input logic           [             1:0] slot_state_q       [NumSlots],
    input logic                              window_write,
    input logic                              adapt_write,
    input logic           [    NumSlots-1:0] slot_locked,
    input lbg_slot_id_t                      map_slot_q         [NumBeams],
    input lbg_slot_id_t                      pred_slot_q        [NumBeams],
    input logic           [    NumBeams-1:0] trial_q,
    input lbg_win_req_t                      chain_store_win_req,
    input lbg_win_rsp_t                      store_chain_win_rsp,
    input logic                              win_idle,
    input lbg_store_req_t                    adapt_store_req,
    input lbg_store_rsp_t                    store_adapt_rsp,
    input logic                              adapt_idle
);

  // Slot window write, answered at most this many clocks after its request
  localparam int unsigned WindowBound = 134;
  localparam logic [1:0] StateFree = 2'd0;
  localparam logic [1:0] StateTarget = 2'd1;
  localparam logic [1:0] StateMapped = 2'd2;
  localparam logic [1:0] StateHeld = 2'd3;

  logic [RamAddrWidth-LutIndexWidth-1:0] write_slot;
  logic bad_write;
  logic bad_writer;
  logic bad_map;
  logic bad_pred;

  assign write_slot = ram_addr[RamAddrWidth-1:LutIndexWidth];

  always_comb begin
    bad_write = 1'b0;
    bad_writer = 1'b0;
    bad_map = 1'b0;
    bad_pred = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      if (ram_en && ram_write && (write_slot == (RamAddrWidth - LutIndexWidth)'(s))) begin
        if (slot_locked[s]) bad_write = 1'b1;
        if (regs_chain_enable &&
            ((slot_state_q[s] == StateMapped) || (slot_state_q[s] == StateHeld))) begin
          bad_write = 1'b1;
        end

        // A reserved spare is the compiler's alone, so the window writes only FREE slots
        if (window_write && regs_chain_enable && (slot_state_q[s] != StateFree)) begin
          bad_writer = 1'b1;
        end
        if (adapt_write && (slot_state_q[s] != StateTarget)) bad_writer = 1'b1;
      end
    end
    for (int b = 0; b < NumBeams; b++) begin
      for (int s = 0; s < NumSlots; s++) begin
        if ((map_slot_q[b] == SlotIdWidth'(s)) && (slot_state_q[s] != StateMapped)) bad_map = 1'b1;
        if (trial_q[b] && (pred_slot_q[b] == SlotIdWidth'(s)) && (slot_state_q[s] != StateHeld)) begin
          bad_pred = 1'b1;
        end
      end
      if (map_slot_q[b] >= SlotIdWidth'(NumSlots)) bad_map = 1'b1;
    end
  end

  // One-expression forms, read by SymbiYosys as well
  f_slot_write_legal :
  assert property (@(posedge clk) !rst_n || !bad_write);
  f_slot_writer_legal :
  assert property (@(posedge clk) !rst_n || !bad_writer);
  f_map_is_mapped :
  assert property (@(posedge clk) !rst_n || !bad_map);
  f_predecessor_held :
  assert property (@(posedge clk) !rst_n || !bad_pred);

  // Requesters keep one request outstanding
  f_window_one_outstanding :
  assume property (@(posedge clk) !rst_n || !(chain_store_win_req.valid && !win_idle));
  f_adapt_one_outstanding :
  assume property (@(posedge clk) !rst_n || !(adapt_store_req.valid && !adapt_idle));

  // Answers come while the server is idle again, once per request
  f_window_answer_idle :
  assert property (@(posedge clk) !rst_n || !(store_chain_win_rsp.valid && !win_idle));
  f_adapt_answer_idle :
  assert property (@(posedge clk) !rst_n || !(store_adapt_rsp.valid && !adapt_idle));

`ifndef LBG_FORMAL
  // Sequence form for simulation only, because the formal front end takes single expressions
  a_window_answer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      chain_store_win_req.valid |-> ##[2:WindowBound] store_chain_win_rsp.valid);
`endif

endmodule
