// Operand schedule of the normal-equation MACs, evaluated at elaboration
package lbg_neq_pkg;

  import lbg_adapt_pkg::*;

  // Ring of the 40 basis values and e, and the slots of one sample's frame
  localparam int unsigned NeqOperands = NumBasis + 1;
  localparam int unsigned NeqPairs = NeqOperands * (NeqOperands + 1) / 2;
  localparam int unsigned NeqSlots = AccumClocksPerSample;
  localparam int unsigned NeqSlotWidth = $clog2(NeqSlots);
  localparam int unsigned NeqMacWidth = $clog2(AccumMacs);
  localparam int unsigned NeqIndexSpan = 1 << AccumIndexWidth;

  // Entry of the product conj(v_r) * v_c, r <= c; the pair (e, e) is the extra entry
  function automatic int unsigned neq_entry(int unsigned r, int unsigned c);
    if (c == NumBasis) begin
      return (r == NumBasis) ? AccumEntries : MatrixEntries + r;
    end
    return r * NumBasis - (r * (r - 1)) / 2 + (c - r);
  endfunction

  // Global slot g = mac*NeqSlots + slot walks distance g / NeqOperands at offset g mod NeqOperands
  function automatic int unsigned neq_global(int unsigned mac, int unsigned slot);
    return mac * NeqSlots + slot;
  endfunction

  function automatic int unsigned neq_distance(int unsigned g);
    return g / NeqOperands;
  endfunction

  function automatic int unsigned neq_offset(int unsigned g);
    return g % NeqOperands;
  endfunction

  function automatic int unsigned neq_mac_slots(int unsigned mac);
    int unsigned left;
    left = NeqPairs - mac * NeqSlots;
    return (left < NeqSlots) ? left : NeqSlots;
  endfunction

  // Ring positions read by a MAC
  function automatic int unsigned neq_first_tap(int unsigned mac);
    return neq_offset(neq_global(mac, 0));
  endfunction

  function automatic int unsigned neq_second_tap(int unsigned mac);
    return (neq_first_tap(mac) + neq_distance(neq_global(mac, 0))) % NeqOperands;
  endfunction

  function automatic int unsigned neq_third_tap(int unsigned mac);
    return (neq_second_tap(mac) + 1) % NeqOperands;
  endfunction

  // First slot that reads the third tap, NeqSlots when none does
  function automatic int unsigned neq_switch_slot(int unsigned mac);
    int unsigned next;
    next = (neq_distance(neq_global(mac, 0)) + 1) * NeqOperands - neq_global(mac, 0);
    return (next < neq_mac_slots(mac)) ? next : NeqSlots;
  endfunction

  // Slots whose pair wraps the ring, so the operands swap to keep r <= c
  function automatic logic [NeqSlots-1:0] neq_swap_mask(int unsigned mac);
    logic [NeqSlots-1:0] mask;
    int unsigned g;
    mask = '0;
    for (int unsigned t = 0; t < neq_mac_slots(mac); t++) begin
      g = neq_global(mac, t);
      mask[t] = (neq_offset(g) + neq_distance(g)) >= NeqOperands;
    end
    return mask;
  endfunction

  // Read decode: entry index to {valid, MAC, slot}
  localparam int unsigned NeqDecodeWidth = 1 + NeqMacWidth + NeqSlotWidth;

  typedef logic [NeqIndexSpan-1:0][NeqDecodeWidth-1:0] neq_decode_t;

  function automatic neq_decode_t neq_decode_table();
    neq_decode_t table_value;
    int unsigned g;
    int unsigned i;
    int unsigned j;
    int unsigned index;
    for (int unsigned index_value = 0; index_value < NeqIndexSpan; index_value++) begin
      table_value[index_value] = '0;
    end
    for (int unsigned mac = 0; mac < AccumMacs; mac++) begin
      for (int unsigned t = 0; t < neq_mac_slots(mac); t++) begin
        g = neq_global(mac, t);
        i = neq_offset(g);
        j = (i + neq_distance(g)) % NeqOperands;
        index = (i + neq_distance(g) < NeqOperands) ? neq_entry(i, j) : neq_entry(j, i);
        table_value[index] = {1'b1, NeqMacWidth'(mac), NeqSlotWidth'(t)};
      end
    end
    return table_value;
  endfunction

endpackage
