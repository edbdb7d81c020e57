// Beam store invariants: slot write legality, table consistency and one request per port
module lbg_beam_store_chk
  import lbg_pkg::*;
#(
    parameter int unsigned BeamCount    = NumBeams,
    parameter int unsigned SlotCount    = NumSlots,
    parameter int unsigned EntryWidth   = LutIndexWidth,
    parameter int unsigned RamAddrWidth = 11
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   regs_chain_enable,
    input logic                                   ram_en,
    input logic                                   ram_write,
    input logic           [RamAddrWidth-1:0]      ram_addr,
    input logic           [   SlotCount-1:0][1:0] slot_state_q,
    input logic                                   window_write,
    input logic                                   adapt_write,
    input logic           [   SlotCount-1:0]      slot_locked,
    input lbg_slot_id_t                           map_slot_q                  [BeamCount],
    input lbg_slot_id_t                           pred_slot_q                 [BeamCount],
    input logic           [   BeamCount-1:0]      trial_q,
    input lbg_win_req_t                           chain_store_win_req,
    input lbg_win_rsp_t                           store_chain_win_rsp,
    input logic                                   win_idle,
    input lbg_store_req_t                         adapt_store_req,
    input lbg_store_rsp_t                         store_adapt_rsp,
    input logic                                   adapt_idle,
    input logic                                   switcher_store_preload_start,
    input lbg_beam_id_t                           switcher_store_preload_beam,
    input logic                                   switcher_store_preload_abort,
    input logic                                   store_switcher_preload_valid,
    input lbg_slot_id_t                           store_switcher_preload_slot
);

  // Slot window write, answered at most this many clocks after its request
  localparam int unsigned WindowBound = 134;
  localparam logic [1:0] StateFree = 2'd0;
  localparam logic [1:0] StateTarget = 2'd1;
  localparam logic [1:0] StateMapped = 2'd2;
  localparam logic [1:0] StateHeld = 2'd3;

  // Preload of the switcher section: read of entry k in clock start + 1 + k, word k on the port
  // two clocks later
  localparam int unsigned EntryCount = 2 ** EntryWidth;
  localparam int unsigned AgeWidth = 7;
  localparam logic [AgeWidth-1:0] LastReadAge = AgeWidth'(EntryCount);
  localparam logic [AgeWidth-1:0] FirstWordAge = AgeWidth'(3);
  localparam logic [AgeWidth-1:0] LastWordAge = AgeWidth'(EntryCount + 2);

  logic [AgeWidth-1:0] preload_age_q;
  lbg_slot_id_t preload_expected_q;
  lbg_slot_id_t preload_slot_q;
  logic preload_reading;
  logic bad_preload_write;
  logic bad_preload_read;
  logic bad_preload_word;
  logic bad_preload_slot;

  logic [RamAddrWidth-EntryWidth-1:0] write_slot;
  logic bad_write;
  logic bad_writer;
  logic bad_map;
  logic bad_pred;

  assign write_slot = ram_addr[RamAddrWidth-1:EntryWidth];

  always_comb begin
    bad_write = 1'b0;
    bad_writer = 1'b0;
    bad_map = 1'b0;
    bad_pred = 1'b0;
    for (int s = 0; s < SlotCount; s++) begin
      if (ram_en && ram_write && (write_slot == (RamAddrWidth - EntryWidth)'(s))) begin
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
    for (int b = 0; b < BeamCount; b++) begin
      for (int s = 0; s < SlotCount; s++) begin
        if ((map_slot_q[b] == SlotIdWidth'(s)) && (slot_state_q[s] != StateMapped)) bad_map = 1'b1;
        if (trial_q[b] && (pred_slot_q[b] == SlotIdWidth'(s)) && (slot_state_q[s] != StateHeld)) begin
          bad_pred = 1'b1;
        end
      end
      if (map_slot_q[b] >= SlotIdWidth'(SlotCount)) bad_map = 1'b1;
    end
  end

  // Our own record of the preload: age from its start and the slot the table held then
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preload_age_q <= '0;
      preload_expected_q <= '0;
    end else if (switcher_store_preload_abort) begin
      preload_age_q <= '0;
    end else if (switcher_store_preload_start) begin
      preload_age_q <= AgeWidth'(1);
      for (int b = 0; b < BeamCount; b++) begin
        if (switcher_store_preload_beam == BeamIdWidth'(b)) preload_expected_q <= map_slot_q[b];
      end
    end else if (preload_age_q != '0) begin
      preload_age_q <= (preload_age_q == LastWordAge) ? '0 : preload_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (preload_age_q == AgeWidth'(1)) preload_slot_q <= store_switcher_preload_slot;
  end

  assign preload_reading = (preload_age_q != '0) && (preload_age_q <= LastReadAge);

  always_comb begin
    logic [RamAddrWidth-EntryWidth-1:0] slot_bits;
    logic [EntryWidth-1:0] entry_bits;
    slot_bits = preload_slot_q[RamAddrWidth-EntryWidth-1:0];
    if (preload_age_q == AgeWidth'(1)) begin
      slot_bits = store_switcher_preload_slot[RamAddrWidth-EntryWidth-1:0];
    end
    entry_bits = EntryWidth'(preload_age_q - AgeWidth'(1));
    bad_preload_write = preload_reading && ram_en && ram_write && (write_slot == slot_bits);
    bad_preload_read = preload_reading &&
        (!ram_en || ram_write || (ram_addr != {slot_bits, entry_bits}));
    bad_preload_word = store_switcher_preload_valid !=
        ((preload_age_q >= FirstWordAge) && (preload_age_q <= LastWordAge));
    bad_preload_slot = (preload_age_q == AgeWidth'(1)) &&
        (store_switcher_preload_slot != preload_expected_q);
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

  f_preload_slot_unwritten :
  assert property (@(posedge clk) !rst_n || !bad_preload_write);
  f_preload_read_first :
  assert property (@(posedge clk) !rst_n || !bad_preload_read);
  f_preload_words_on_time :
  assert property (@(posedge clk) !rst_n || !bad_preload_word);
  f_preload_slot_from_table :
  assert property (@(posedge clk) !rst_n || !bad_preload_slot);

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
