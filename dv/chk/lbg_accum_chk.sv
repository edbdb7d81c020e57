// Normal-equation accumulator: input handshake, read rule, frame sequence and MAC schedule
module lbg_accum_chk
  import lbg_pkg::*;
  import lbg_adapt_pkg::*;
#(
    parameter int unsigned Operands  = NumBasis + 1,
    parameter int unsigned SlotWidth = 5,
    parameter int unsigned MacWidth  = 5
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  adapt_accum_clear,
    input lbg_xe_beat_t                          adapt_accum_xe,
    input logic                                  accum_adapt_xe_ready,
    input lbg_accum_rd_req_t                     solver_accum_rd,
    input lbg_accum_rd_rsp_t                     accum_solver_rd,
    input logic                                  accum_adapt_idle,
    input logic              [LutIndexWidth-1:0] accum_compiler_k_max,
    input logic                                  sweep_valid,
    input logic                                  lead_valid,
    input logic              [    SlotWidth-1:0] lead_slot,
    input logic                                  frame_valid,
    input logic                                  basis_load,
    input lbg_iq_t           [     Operands-1:0] basis_operand,
    input lbg_iq_t           [     Operands-1:0] ring,
    input logic                                  read_valid,
    input logic                                  read_hit,
    input logic              [     MacWidth-1:0] read_mac,
    input logic              [    SlotWidth-1:0] read_slot
);

  localparam int unsigned Slots = AccumClocksPerSample;
  localparam int unsigned Pairs = Operands * (Operands + 1) / 2;
  localparam int unsigned LastSlot = Slots - 1;

  // Pair of global slot g = 27*mac + slot: distance g / 41, offset g mod 41, swapped on a wrap
  function automatic int unsigned pair_r(int unsigned mac, int unsigned slot);
    int unsigned g = mac * Slots + slot;
    int unsigned i = g % Operands;
    int unsigned d = g / Operands;
    return (i + d < Operands) ? i : i + d - Operands;
  endfunction

  function automatic int unsigned pair_c(int unsigned mac, int unsigned slot);
    int unsigned g = mac * Slots + slot;
    int unsigned i = g % Operands;
    int unsigned d = g / Operands;
    return (i + d < Operands) ? i + d : i;
  endfunction

  function automatic bit pair_valid(int unsigned mac, int unsigned slot);
    return (mac * Slots + slot) < Pairs;
  endfunction

  function automatic int unsigned entry_of(int unsigned r, int unsigned c);
    if (c == NumBasis) return (r == NumBasis) ? AccumEntries : MatrixEntries + r;
    return r * NumBasis - (r * (r - 1)) / 2 + (c - r);
  endfunction

  // Where every entry index lives, from the schedule formula
  int unsigned decode_mac [1 << AccumIndexWidth];
  int unsigned decode_slot[1 << AccumIndexWidth];
  bit          decode_hit [1 << AccumIndexWidth];

  initial begin
    for (int unsigned e = 0; e < (1 << AccumIndexWidth); e++) begin
      decode_hit[e]  = 1'b0;
      decode_mac[e]  = 0;
      decode_slot[e] = 0;
    end
    for (int unsigned m = 0; m < AccumMacs; m++) begin
      for (int unsigned t = 0; t < Slots; t++) begin
        if (pair_valid(m, t)) begin
          decode_hit[entry_of(pair_r(m, t), pair_c(m, t))]  = 1'b1;
          decode_mac[entry_of(pair_r(m, t), pair_c(m, t))]  = m;
          decode_slot[entry_of(pair_r(m, t), pair_c(m, t))] = t;
        end
      end
    end
  end

  // Input beats are held until taken and taken one frame apart
  logic take;
  int unsigned since_take_q;

  assign take = adapt_accum_xe.valid && accum_adapt_xe_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_take_q <= Slots;
    end else if (take) begin
      since_take_q <= 0;
    end else if (since_take_q < Slots) begin
      since_take_q <= since_take_q + 1;
    end
  end

  // A waiting beat may leave the port only in the clock of a clear, which drops it
  xe_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      adapt_accum_xe.valid && !accum_adapt_xe_ready && !adapt_accum_clear |=>
      (adapt_accum_clear && !adapt_accum_xe.valid) || (adapt_accum_xe.valid && $stable(
      adapt_accum_xe
  )))
  else $error("lbg_neq_accum: beat withdrawn or changed before it was taken");

  take_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> since_take_q >= LastSlot)
  else $error("lbg_neq_accum: beats taken %0d clocks apart", since_take_q + 1);

  ready_low_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_valid |-> !accum_adapt_xe_ready);

  idle_means_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      accum_adapt_idle |-> !lead_valid && !frame_valid && !sweep_valid);

  // k_max reads 0 after a clear, rises only, and stands still while idle
  k_max_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      adapt_accum_clear |=> accum_compiler_k_max == '0)
  else $error("lbg_neq_accum: k_max %0d after a clear", accum_compiler_k_max);

  k_max_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
      !adapt_accum_clear |=> accum_compiler_k_max >= $past(
      accum_compiler_k_max
  ))
  else $error("lbg_neq_accum: k_max fell without a clear");

  k_max_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      accum_adapt_idle && !adapt_accum_clear |=> $stable(
      accum_compiler_k_max
  ));

  // Reads only while idle, answered after exactly AccumReadLatency clocks
  read_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n) solver_accum_rd.valid |-> accum_adapt_idle)
  else $error("lbg_neq_accum: read of entry %0d while busy", solver_accum_rd.index);

  read_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      solver_accum_rd.valid |-> ##AccumReadLatency accum_solver_rd.valid);

  answer_requested :
  assert property (@(posedge clk) disable iff (!rst_n) accum_solver_rd.valid |-> $past(
      solver_accum_rd.valid, AccumReadLatency
  ));

  // The read decode finds the MAC and slot that the schedule gives the entry
  int unsigned read_index_q;

  always_ff @(posedge clk) begin
    if (solver_accum_rd.valid) read_index_q <= 32'(solver_accum_rd.index);
  end

  read_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> (read_hit == decode_hit[read_index_q]) &&
      (!read_hit || ((32'(read_mac) == decode_mac[read_index_q]) &&
                     (32'(read_slot) == decode_slot[read_index_q]))))
  else
    $error(
        "lbg_neq_accum: entry %0d decoded to MAC %0d slot %0d", read_index_q, read_mac, read_slot
    );

  // Frames run slots 0 to 26 on consecutive clocks, and the ring loads before slot 0
  frame_steps :
  assert property (@(posedge clk) disable iff (!rst_n || sweep_valid)
      lead_valid && (lead_slot != SlotWidth'(LastSlot)) |=>
      lead_valid && (lead_slot == $past(
      lead_slot
  ) + 1'b1));

  ring_load_at_start :
  assert property (@(posedge clk) disable iff (!rst_n || sweep_valid)
      basis_load |-> lead_valid && (lead_slot == '0));

  // Ring contents against the operands loaded for the frame
  lbg_iq_t [Operands-1:0] snapshot_q;
  logic [SlotWidth-1:0] frame_slot_q;
  logic ring_ok;

  always_ff @(posedge clk) begin
    if (basis_load) snapshot_q <= basis_operand;
    frame_slot_q <= lead_slot;
  end

  always_comb begin
    ring_ok = 1'b1;
    for (int q = 0; q < Operands; q++) begin
      if (ring[q] != snapshot_q[(q+32'(frame_slot_q))%Operands]) ring_ok = 1'b0;
    end
  end

  ring_rotates :
  assert property (@(posedge clk) disable iff (!rst_n || sweep_valid) frame_valid |-> ring_ok)
  else $error("lbg_neq_accum: ring out of step in slot %0d", frame_slot_q);

  // Operands of every MAC are the pair of its slot, in conj(v_r) * v_c order
  for (genvar m = 0; m < AccumMacs; m++) begin : g_mac
    logic                    slot_valid;
    logic    [SlotWidth-1:0] slot;
    logic                    operand_valid;
    lbg_iq_t                 operand_a;
    lbg_iq_t                 operand_b;
    lbg_iq_t                 expect_a_q;
    lbg_iq_t                 expect_b_q;
    logic                    expect_valid_q;

    assign slot_valid = lbg_neq_accum.g_mac[m].u_mac.slot_valid_q;
    assign slot = lbg_neq_accum.g_mac[m].u_mac.slot_q;
    assign operand_valid = lbg_neq_accum.g_mac[m].u_mac.operand_valid_q;
    assign operand_a = lbg_neq_accum.g_mac[m].u_mac.operand_a_q;
    assign operand_b = lbg_neq_accum.g_mac[m].u_mac.operand_b_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expect_valid_q <= 1'b0;
      end else begin
        expect_valid_q <= slot_valid && !sweep_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (slot_valid) begin
        expect_a_q <= snapshot_q[pair_r(m, 32'(slot))];
        expect_b_q <= snapshot_q[pair_c(m, 32'(slot))];
      end
    end

    slot_in_schedule :
    assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> pair_valid(m, 32'(slot)));

    operands_follow_schedule :
    assert property (@(posedge clk) disable iff (!rst_n || sweep_valid)
        expect_valid_q |-> operand_valid && (operand_a == expect_a_q) &&
        (operand_b == expect_b_q))
    else $error("lbg_neq_accum: MAC %0d has the wrong operands", m);
  end

endmodule
