// Adaptation writes into one chain's slot store: only a TARGET slot that no preload reads
module lbg_adapt_write_chk
  import lbg_pkg::*;
#(
    parameter type slot_state_t = logic [1:0]
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          adapt_write,
    input lbg_store_req_t                adapt_req,
    input slot_state_t                   slot_state_q[NumSlots],
    input logic           [NumSlots-1:0] slot_locked
);

  // Slot state codes of the beam store section
  localparam logic [1:0] CodeTarget = 2'd1;

  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  logic [1:0] state_code;
  logic       locked;

  always_comb begin
    state_code = '0;
    locked = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      if (adapt_req.slot == lbg_slot_id_t'(s)) begin
        state_code = 2'(slot_state_q[s]);
        locked = slot_locked[s];
      end
    end
  end

  // Every Write that reaches the RAM names a TARGET slot, so the engine never even asks to
  // write a MAPPED, HELD, FREE or preloading slot
  adapt_writes_target_only :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      adapt_write |-> 32'(adapt_req.slot) < NumSlots && state_code == CodeTarget && !locked)
  else
    $error(
        "lbg_adapt: Write to slot %0d in state %0d, locked %0d", adapt_req.slot, state_code, locked
    );

  // Every slot is in exactly one state, and the states add up: one MAPPED slot per beam, and the
  // spares split between FREE, TARGET and HELD
  localparam logic [1:0] CodeMapped = 2'd2;

  int unsigned mapped;

  always_comb begin
    mapped = 0;
    for (int s = 0; s < NumSlots; s++) begin
      if (2'(slot_state_q[s]) == CodeMapped) begin
        mapped++;
      end
    end
  end

  one_mapped_slot_per_beam :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) mapped == NumBeams)
  else $error("lbg_beam_store: %0d MAPPED slots for %0d beams", mapped, NumBeams);

endmodule
