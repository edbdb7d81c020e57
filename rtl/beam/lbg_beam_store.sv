// Coefficient slots, beam-to-slot table and slot states of one chain
//
// The slots sit in one single-port RAM. The switcher's preload reads it with top priority, the
// register window comes next and the adaptation port last. A window word write is a
// read-modify-write because the RAM has no write mask. Table and state changes from the window
// and the adaptation port take one clock each, and the window wins a clock on which both ask.
module lbg_beam_store
  import lbg_pkg::*;
#(
    parameter int unsigned BeamCount  = NumBeams,
    parameter int unsigned SlotCount  = NumSlots,
    parameter int unsigned EntryCount = LutEntries
) (
    input logic clk,
    input logic rst_n,
    input logic regs_chain_enable,

    // Register window
    input  lbg_win_req_t chain_store_win_req,
    output lbg_win_rsp_t store_chain_win_rsp,

    // Adaptation port
    input  lbg_store_req_t                 adapt_store_req,
    output lbg_store_rsp_t                 store_adapt_rsp,
    input  logic           [BeamCount-1:0] adapt_store_beam_busy,
    input  logic                           adapt_store_job_idle,

    // Preload
    input  logic           switcher_store_preload_start,
    input  lbg_beam_id_t   switcher_store_preload_beam,
    input  logic           switcher_store_preload_abort,
    output logic           store_switcher_preload_valid,
    output lbg_slot_word_t store_switcher_preload_word,
    output lbg_slot_id_t   store_switcher_preload_slot,
    output lbg_gen_t       store_switcher_preload_generation
);

  localparam int unsigned EntryWidth = $clog2(EntryCount);
  localparam int unsigned RamDepth = SlotCount * EntryCount;
  localparam int unsigned RamAddrWidth = $clog2(RamDepth);
  localparam int unsigned SlotAddrWidth = RamAddrWidth - EntryWidth;
  localparam int unsigned WordWidth = $bits(lbg_slot_word_t);
  localparam int unsigned BranchWidth = $clog2(NumBranches);
  localparam int unsigned OffsetWidth = 10;
  localparam int unsigned IndexWidth = 5;

  localparam logic [EntryWidth-1:0] LastEntry = EntryWidth'(EntryCount - 1);
  localparam lbg_slot_id_t SlotLimit = SlotIdWidth'(SlotCount);
  localparam lbg_beam_id_t BeamLimit = BeamIdWidth'(BeamCount);

  // Window address fields
  localparam int unsigned SlotWindowBit = 18;
  localparam int unsigned WinSlotLsb = 11;
  localparam int unsigned WinEntryLsb = 5;
  localparam int unsigned WinBranchLsb = 2;
  localparam int unsigned OffsetIndexLsb = 2;
  localparam int unsigned OffsetGroupLsb = 7;

  // Register offsets, grouped by offset[9:7] for the per-beam and per-slot arrays
  localparam logic [2:0] GroupMap = 3'b000;
  localparam logic [2:0] GroupSlotState = 3'b001;
  localparam logic [2:0] GroupTrial = 3'b011;
  localparam logic [OffsetWidth-1:0] RemapOffset = 10'h100;
  localparam logic [OffsetWidth-1:0] ForceOffset = 10'h104;

  // Register fields
  localparam int unsigned MapGenLsb = 8;
  localparam int unsigned StateLockedBit = 2;
  localparam int unsigned TrialFlagBit = 8;
  localparam int unsigned TrialBusyBit = 9;
  localparam int unsigned RemapSlotLsb = 8;
  localparam int unsigned ForceAcceptBit = 8;

  typedef enum logic [1:0] {
    SlotFree   = 2'd0,
    SlotTarget = 2'd1,
    SlotMapped = 2'd2,
    SlotHeld   = 2'd3
  } slot_state_e;

  typedef enum logic [2:0] {
    WinIdle,
    WinExec,
    WinRead,
    WinReadWait,
    WinMerge,
    WinWrite
  } win_state_e;

  typedef enum logic [2:0] {
    AdaptIdle,
    AdaptExec,
    AdaptRead,
    AdaptReadWait,
    AdaptData,
    AdaptWrite
  } adapt_state_e;

  // Table and slot state
  lbg_slot_id_t map_slot_q[BeamCount];
  lbg_slot_id_t map_slot_d[BeamCount];
  lbg_gen_t map_gen_q[BeamCount];
  lbg_gen_t map_gen_d[BeamCount];
  logic [BeamCount-1:0] trial_q;
  logic [BeamCount-1:0] trial_d;
  lbg_slot_id_t pred_slot_q[BeamCount];
  lbg_slot_id_t pred_slot_d[BeamCount];
  slot_state_e slot_state_q[SlotCount];
  slot_state_e slot_state_d[SlotCount];
  logic [SlotCount-1:0] slot_locked;

  // Preload read burst
  logic preload_read_q;
  logic [EntryWidth-1:0] preload_entry_q;
  lbg_slot_id_t preload_slot_q;
  lbg_gen_t preload_gen_q;
  logic preload_data_s1_q;
  logic preload_data_s2_q;

  // RAM port
  logic ram_en;
  logic ram_write;
  logic [RamAddrWidth-1:0] ram_addr;
  logic [WordWidth-1:0] ram_wdata;
  logic [WordWidth-1:0] ram_rdata;
  logic ram_read_q;
  lbg_slot_word_t read_word_q;

  // Window server
  win_state_e win_state_q;
  lbg_win_req_t win_req_q;
  lbg_slot_word_t win_word_q;
  lbg_win_rsp_t win_rsp_q;
  logic win_slot_access;
  lbg_slot_id_t win_slot;
  logic [EntryWidth-1:0] win_entry;
  logic [BranchWidth-1:0] win_branch;
  logic [OffsetWidth-1:0] win_offset;
  logic [IndexWidth-1:0] win_index;
  logic win_aligned;
  logic win_ram_want;
  logic win_ram_grant;
  logic win_ram_busy;
  logic win_write_allowed;
  logic win_state_op;
  logic win_reg_ok;
  logic [ApbDataWidth-1:0] win_reg_rdata;
  logic win_remap_ok;
  logic win_force_ok;
  lbg_beam_id_t win_cmd_beam;
  lbg_slot_id_t win_cmd_slot;
  logic win_force_accept;
  lbg_slot_word_t win_merged;

  // Adaptation server
  adapt_state_e adapt_state_q;
  lbg_store_req_t adapt_req_q;
  lbg_store_rsp_t adapt_rsp_q;
  lbg_slot_word_t adapt_rdata_q;
  logic adapt_ram_want;
  logic adapt_ram_grant;
  logic adapt_write_allowed;
  logic adapt_state_op;
  logic adapt_op_ok;
  lbg_slot_id_t adapt_rsp_slot;
  lbg_gen_t adapt_rsp_gen;
  logic adapt_beam_ok;
  logic adapt_slot_ok;
  logic unused_req_valid;
  logic reserve_found;
  lbg_slot_id_t reserve_slot;

  // Slot and beam lookups with range guards
  function automatic slot_state_e state_of(input lbg_slot_id_t slot);
    state_of = SlotFree;
    for (int s = 0; s < SlotCount; s++) begin
      if (slot == SlotIdWidth'(s)) state_of = slot_state_q[s];
    end
  endfunction

  function automatic logic locked_of(input lbg_slot_id_t slot);
    locked_of = 1'b0;
    for (int s = 0; s < SlotCount; s++) begin
      if (slot == SlotIdWidth'(s)) locked_of = slot_locked[s];
    end
  endfunction

  function automatic logic spare_of(input lbg_slot_id_t slot);
    spare_of = (slot < SlotLimit) && (state_of(slot) == SlotFree) && !locked_of(slot);
  endfunction

  // A window REMAP or FORCE write executes this clock
  function automatic logic win_state_op_now();
    win_state_op_now = (win_state_q == WinExec) && !win_slot_access && win_state_op;
  endfunction

  // Preload read burst and lock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preload_read_q  <= 1'b0;
      preload_entry_q <= '0;
      preload_slot_q  <= '0;
      preload_gen_q   <= '0;
    end else if (switcher_store_preload_abort) begin
      preload_read_q  <= 1'b0;
      preload_entry_q <= '0;
    end else if (switcher_store_preload_start) begin
      preload_read_q  <= 1'b1;
      preload_entry_q <= '0;
      for (int b = 0; b < BeamCount; b++) begin
        if (switcher_store_preload_beam == BeamIdWidth'(b)) begin
          preload_slot_q <= map_slot_q[b];
          preload_gen_q  <= map_gen_q[b];
        end
      end
    end else if (preload_read_q) begin
      preload_entry_q <= preload_entry_q + 1'b1;
      if (preload_entry_q == LastEntry) begin
        preload_read_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preload_data_s1_q <= 1'b0;
      preload_data_s2_q <= 1'b0;
    end else if (switcher_store_preload_abort) begin
      preload_data_s1_q <= 1'b0;
      preload_data_s2_q <= 1'b0;
    end else begin
      preload_data_s1_q <= preload_read_q;
      preload_data_s2_q <= preload_data_s1_q;
    end
  end

  for (genvar s = 0; s < SlotCount; s++) begin : g_lock
    assign slot_locked[s] = preload_read_q && (preload_slot_q == SlotIdWidth'(s));
  end

  assign store_switcher_preload_valid = preload_data_s2_q;
  assign store_switcher_preload_word = read_word_q;
  assign store_switcher_preload_slot = preload_slot_q;
  assign store_switcher_preload_generation = preload_gen_q;

  // The latched requests keep their valid bits only for simplicity
  assign unused_req_valid = win_req_q.valid ^ adapt_req_q.valid;

  // Window decode
  assign win_slot_access = win_req_q.addr[SlotWindowBit];
  assign win_slot = win_req_q.addr[WinSlotLsb+:SlotIdWidth];
  assign win_entry = win_req_q.addr[WinEntryLsb+:EntryWidth];
  assign win_branch = win_req_q.addr[WinBranchLsb+:BranchWidth];
  assign win_offset = win_req_q.addr[OffsetWidth-1:0];
  assign win_index = win_offset[OffsetIndexLsb+:IndexWidth];
  assign win_aligned = (win_req_q.addr[1:0] == 2'b00);
  assign win_cmd_beam = win_req_q.wdata[BeamIdWidth-1:0];
  assign win_cmd_slot = win_req_q.wdata[RemapSlotLsb+:SlotIdWidth];
  assign win_force_accept = win_req_q.wdata[ForceAcceptBit];

  // REMAP needs an idle beam and a spare slot, FORCE a beam on trial with no job in flight
  always_comb begin
    win_remap_ok = (win_cmd_beam < BeamLimit) && spare_of(win_cmd_slot);
    win_force_ok = (win_cmd_beam < BeamLimit) && adapt_store_job_idle;
    for (int b = 0; b < BeamCount; b++) begin
      if (win_cmd_beam == BeamIdWidth'(b)) begin
        win_remap_ok = win_remap_ok && !trial_q[b] && !adapt_store_beam_busy[b];
        win_force_ok = win_force_ok && trial_q[b];
      end
    end
  end

  // Register reads and write decode
  always_comb begin
    win_reg_ok = 1'b0;
    win_reg_rdata = '0;
    win_state_op = 1'b0;
    if (win_aligned) begin
      if (win_offset[OffsetWidth-1:OffsetGroupLsb] == GroupMap) begin
        for (int b = 0; b < BeamCount; b++) begin
          if (win_index == IndexWidth'(b)) begin
            win_reg_ok = !win_req_q.write;
            win_reg_rdata[SlotIdWidth-1:0] = map_slot_q[b];
            win_reg_rdata[MapGenLsb+:GenWidth] = map_gen_q[b];
          end
        end
      end else if (win_offset[OffsetWidth-1:OffsetGroupLsb] == GroupSlotState) begin
        for (int s = 0; s < SlotCount; s++) begin
          if (win_index == IndexWidth'(s)) begin
            win_reg_ok = !win_req_q.write;
            win_reg_rdata[1:0] = slot_state_q[s];
            win_reg_rdata[StateLockedBit] = slot_locked[s];
          end
        end
      end else if (win_offset[OffsetWidth-1:OffsetGroupLsb] == GroupTrial) begin
        for (int b = 0; b < BeamCount; b++) begin
          if (win_index == IndexWidth'(b)) begin
            win_reg_ok = !win_req_q.write;
            win_reg_rdata[SlotIdWidth-1:0] = pred_slot_q[b];
            win_reg_rdata[TrialFlagBit] = trial_q[b];
            win_reg_rdata[TrialBusyBit] = adapt_store_beam_busy[b];
          end
        end
      end else if (win_offset == RemapOffset) begin
        win_state_op = win_req_q.write;
        win_reg_ok   = !win_req_q.write || win_remap_ok;
      end else if (win_offset == ForceOffset) begin
        win_state_op = win_req_q.write;
        win_reg_ok   = !win_req_q.write || win_force_ok;
      end
    end
  end

  // A slot accepts a window write while the chain is disabled, else only as an unclaimed spare
  assign win_write_allowed = !regs_chain_enable || spare_of(win_slot);

  always_comb begin
    win_merged = read_word_q;
    for (int b = 0; b < NumBranches; b++) begin
      if (win_branch == BranchWidth'(b)) begin
        win_merged[b] = win_req_q.wdata;
      end
    end
  end

  // Window server
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_state_q <= WinIdle;
      win_req_q   <= '0;
      win_rsp_q   <= '0;
    end else begin
      win_rsp_q.valid <= 1'b0;
      unique case (win_state_q)
        WinIdle: begin
          if (chain_store_win_req.valid) begin
            win_req_q   <= chain_store_win_req;
            win_state_q <= WinExec;
          end
        end
        WinExec: begin
          if (!win_slot_access) begin
            win_rsp_q.valid <= 1'b1;
            win_rsp_q.err <= !win_reg_ok;
            win_rsp_q.rdata <= win_reg_ok ? win_reg_rdata : '0;
            win_state_q <= WinIdle;
          end else if (!win_aligned || (win_slot >= SlotLimit)) begin
            win_rsp_q.valid <= 1'b1;
            win_rsp_q.err <= 1'b1;
            win_rsp_q.rdata <= '0;
            win_state_q <= WinIdle;
          end else begin
            win_state_q <= WinRead;
          end
        end
        WinRead: begin
          if (win_ram_grant) begin
            win_state_q <= WinReadWait;
          end
        end
        WinReadWait: begin
          win_state_q <= WinMerge;
        end
        WinMerge: begin
          if (win_req_q.write) begin
            win_state_q <= WinWrite;
          end else begin
            win_rsp_q.valid <= 1'b1;
            win_rsp_q.err <= 1'b0;
            win_rsp_q.rdata <= read_word_q[win_branch];
            win_state_q <= WinIdle;
          end
        end
        WinWrite: begin
          if (win_ram_grant) begin
            win_rsp_q.valid <= 1'b1;
            win_rsp_q.err <= !win_write_allowed;
            win_rsp_q.rdata <= '0;
            win_state_q <= WinIdle;
          end
        end
        default: begin
          win_state_q <= WinIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (win_state_q == WinMerge) begin
      win_word_q <= win_merged;
    end
  end

  assign store_chain_win_rsp = win_rsp_q;

  // Lowest spare for Reserve
  always_comb begin
    reserve_found = 1'b0;
    reserve_slot  = '0;
    for (int s = SlotCount - 1; s >= 0; s--) begin
      if ((slot_state_q[s] == SlotFree) && !slot_locked[s]) begin
        reserve_found = 1'b1;
        reserve_slot  = SlotIdWidth'(s);
      end
    end
  end

  // Adaptation op checks
  assign adapt_beam_ok = adapt_req_q.beam < BeamLimit;
  assign adapt_slot_ok = adapt_req_q.slot < SlotLimit;
  assign adapt_write_allowed = (state_of(
      adapt_req_q.slot
  ) == SlotTarget) && !locked_of(
      adapt_req_q.slot
  );
  assign adapt_state_op = (adapt_state_q == AdaptExec) && !win_state_op_now() &&
      (adapt_req_q.op != StoreOpRead) && (adapt_req_q.op != StoreOpWrite);

  always_comb begin
    logic on_trial;
    lbg_slot_id_t current;
    lbg_gen_t generation;
    on_trial = 1'b0;
    current = '0;
    generation = '0;
    for (int b = 0; b < BeamCount; b++) begin
      if (adapt_req_q.beam == BeamIdWidth'(b)) begin
        on_trial = trial_q[b];
        current = map_slot_q[b];
        generation = map_gen_q[b];
      end
    end
    adapt_op_ok = 1'b0;
    adapt_rsp_slot = adapt_req_q.slot;
    adapt_rsp_gen = '0;
    unique case (adapt_req_q.op)
      StoreOpReserve: begin
        adapt_op_ok = reserve_found;
        adapt_rsp_slot = reserve_slot;
      end
      StoreOpFree: begin
        adapt_op_ok = adapt_slot_ok && (state_of(adapt_req_q.slot) == SlotTarget);
      end
      StoreOpMapTrial: begin
        adapt_op_ok = adapt_beam_ok && adapt_slot_ok && !on_trial &&
            (state_of(adapt_req_q.slot) == SlotTarget);
        adapt_rsp_gen = generation + 1'b1;
      end
      StoreOpAccept: begin
        adapt_op_ok = adapt_beam_ok && on_trial;
        adapt_rsp_slot = current;
        adapt_rsp_gen = generation;
      end
      StoreOpRollback: begin
        adapt_op_ok   = adapt_beam_ok && on_trial;
        adapt_rsp_gen = generation + 1'b1;
        for (int b = 0; b < BeamCount; b++) begin
          if (adapt_req_q.beam == BeamIdWidth'(b)) adapt_rsp_slot = pred_slot_q[b];
        end
      end
      StoreOpRead: begin
        adapt_op_ok = adapt_slot_ok;
      end
      StoreOpWrite: begin
        adapt_op_ok = adapt_slot_ok;
      end
      default: begin
        adapt_op_ok = 1'b0;
      end
    endcase
  end

  // Adaptation server
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_state_q <= AdaptIdle;
      adapt_req_q   <= '0;
      adapt_rsp_q   <= '0;
    end else begin
      adapt_rsp_q.valid <= 1'b0;
      unique case (adapt_state_q)
        AdaptIdle: begin
          if (adapt_store_req.valid) begin
            adapt_req_q   <= adapt_store_req;
            adapt_state_q <= AdaptExec;
          end
        end
        AdaptExec: begin
          if ((adapt_req_q.op == StoreOpRead) || (adapt_req_q.op == StoreOpWrite)) begin
            if (!adapt_op_ok) begin
              adapt_rsp_q.valid <= 1'b1;
              adapt_rsp_q.ok <= 1'b0;
              adapt_rsp_q.slot <= adapt_req_q.slot;
              adapt_rsp_q.generation <= '0;
              adapt_state_q <= AdaptIdle;
            end else if (adapt_req_q.op == StoreOpRead) begin
              adapt_state_q <= AdaptRead;
            end else begin
              adapt_state_q <= AdaptWrite;
            end
          end else if (adapt_state_op) begin
            adapt_rsp_q.valid <= 1'b1;
            adapt_rsp_q.ok <= adapt_op_ok;
            adapt_rsp_q.slot <= adapt_rsp_slot;
            adapt_rsp_q.generation <= adapt_op_ok ? adapt_rsp_gen : '0;
            adapt_state_q <= AdaptIdle;
          end
        end
        AdaptRead: begin
          if (adapt_ram_grant) begin
            adapt_state_q <= AdaptReadWait;
          end
        end
        AdaptReadWait: begin
          adapt_state_q <= AdaptData;
        end
        AdaptData: begin
          adapt_rsp_q.valid <= 1'b1;
          adapt_rsp_q.ok <= 1'b1;
          adapt_rsp_q.slot <= adapt_req_q.slot;
          adapt_rsp_q.generation <= '0;
          adapt_state_q <= AdaptIdle;
        end
        AdaptWrite: begin
          if (adapt_ram_grant) begin
            adapt_rsp_q.valid <= 1'b1;
            adapt_rsp_q.ok <= adapt_write_allowed;
            adapt_rsp_q.slot <= adapt_req_q.slot;
            adapt_rsp_q.generation <= '0;
            adapt_state_q <= AdaptIdle;
          end
        end
        default: begin
          adapt_state_q <= AdaptIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (adapt_state_q == AdaptData) begin
      adapt_rdata_q <= read_word_q;
    end
  end

  always_comb begin
    store_adapt_rsp = adapt_rsp_q;
    store_adapt_rsp.rdata = adapt_rdata_q;
  end

  // Table and state update, one op per clock
  always_comb begin
    for (int b = 0; b < BeamCount; b++) begin
      map_slot_d[b]  = map_slot_q[b];
      map_gen_d[b]   = map_gen_q[b];
      pred_slot_d[b] = pred_slot_q[b];
    end
    for (int s = 0; s < SlotCount; s++) begin
      slot_state_d[s] = slot_state_q[s];
    end
    trial_d = trial_q;

    if (win_state_op_now() && win_reg_ok) begin
      for (int b = 0; b < BeamCount; b++) begin
        if (win_cmd_beam == BeamIdWidth'(b)) begin
          for (int s = 0; s < SlotCount; s++) begin
            if (win_offset == RemapOffset) begin
              if (map_slot_q[b] == SlotIdWidth'(s)) slot_state_d[s] = SlotFree;
              if (win_cmd_slot == SlotIdWidth'(s)) slot_state_d[s] = SlotMapped;
            end else if (win_force_accept) begin
              if (pred_slot_q[b] == SlotIdWidth'(s)) slot_state_d[s] = SlotFree;
            end else begin
              if (map_slot_q[b] == SlotIdWidth'(s)) slot_state_d[s] = SlotFree;
              if (pred_slot_q[b] == SlotIdWidth'(s)) slot_state_d[s] = SlotMapped;
            end
          end
          if (win_offset == RemapOffset) begin
            map_slot_d[b] = win_cmd_slot;
            map_gen_d[b]  = map_gen_q[b] + 1'b1;
          end else if (win_force_accept) begin
            trial_d[b] = 1'b0;
          end else begin
            map_slot_d[b] = pred_slot_q[b];
            map_gen_d[b] = map_gen_q[b] + 1'b1;
            trial_d[b] = 1'b0;
          end
        end
      end
    end else if (adapt_state_op && adapt_op_ok) begin
      unique case (adapt_req_q.op)
        StoreOpReserve: begin
          for (int s = 0; s < SlotCount; s++) begin
            if (reserve_slot == SlotIdWidth'(s)) slot_state_d[s] = SlotTarget;
          end
        end
        StoreOpFree: begin
          for (int s = 0; s < SlotCount; s++) begin
            if (adapt_req_q.slot == SlotIdWidth'(s)) slot_state_d[s] = SlotFree;
          end
        end
        StoreOpMapTrial: begin
          for (int b = 0; b < BeamCount; b++) begin
            if (adapt_req_q.beam == BeamIdWidth'(b)) begin
              for (int s = 0; s < SlotCount; s++) begin
                if (map_slot_q[b] == SlotIdWidth'(s)) slot_state_d[s] = SlotHeld;
                if (adapt_req_q.slot == SlotIdWidth'(s)) slot_state_d[s] = SlotMapped;
              end
              pred_slot_d[b] = map_slot_q[b];
              map_slot_d[b] = adapt_req_q.slot;
              map_gen_d[b] = map_gen_q[b] + 1'b1;
              trial_d[b] = 1'b1;
            end
          end
        end
        StoreOpAccept: begin
          for (int b = 0; b < BeamCount; b++) begin
            if (adapt_req_q.beam == BeamIdWidth'(b)) begin
              for (int s = 0; s < SlotCount; s++) begin
                if (pred_slot_q[b] == SlotIdWidth'(s)) slot_state_d[s] = SlotFree;
              end
              trial_d[b] = 1'b0;
            end
          end
        end
        StoreOpRollback: begin
          for (int b = 0; b < BeamCount; b++) begin
            if (adapt_req_q.beam == BeamIdWidth'(b)) begin
              for (int s = 0; s < SlotCount; s++) begin
                if (map_slot_q[b] == SlotIdWidth'(s)) slot_state_d[s] = SlotFree;
                if (pred_slot_q[b] == SlotIdWidth'(s)) slot_state_d[s] = SlotMapped;
              end
              map_slot_d[b] = pred_slot_q[b];
              map_gen_d[b] = map_gen_q[b] + 1'b1;
              trial_d[b] = 1'b0;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Identity table after reset, spares FREE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < BeamCount; b++) begin
        map_slot_q[b]  <= SlotIdWidth'(b);
        map_gen_q[b]   <= '0;
        pred_slot_q[b] <= '0;
      end
      for (int s = 0; s < SlotCount; s++) begin
        slot_state_q[s] <= (s < BeamCount) ? SlotMapped : SlotFree;
      end
      trial_q <= '0;
    end else begin
      for (int b = 0; b < BeamCount; b++) begin
        map_slot_q[b]  <= map_slot_d[b];
        map_gen_q[b]   <= map_gen_d[b];
        pred_slot_q[b] <= pred_slot_d[b];
      end
      for (int s = 0; s < SlotCount; s++) begin
        slot_state_q[s] <= slot_state_d[s];
      end
      trial_q <= trial_d;
    end
  end

  // RAM port: preload, then window, then adaptation
  assign win_ram_want = (win_state_q == WinRead) || (win_state_q == WinWrite);
  assign win_ram_grant = win_ram_want && !preload_read_q;
  assign adapt_ram_want = (adapt_state_q == AdaptRead) || (adapt_state_q == AdaptWrite);
  // The adaptation port also waits between the read and the write of a window access, so the
  // read-modify-write stays atomic even while the chain is disabled.
  assign win_ram_busy = win_ram_want || (win_state_q == WinReadWait) || (win_state_q == WinMerge);
  assign adapt_ram_grant = adapt_ram_want && !preload_read_q && !win_ram_busy;

  always_comb begin
    ram_en = 1'b0;
    ram_write = 1'b0;
    ram_addr = '0;
    ram_wdata = win_word_q;
    if (preload_read_q) begin
      ram_en   = 1'b1;
      ram_addr = {preload_slot_q[SlotAddrWidth-1:0], preload_entry_q};
    end else if (win_ram_grant) begin
      ram_write = (win_state_q == WinWrite);
      ram_en = !ram_write || win_write_allowed;
      ram_addr = {win_slot[SlotAddrWidth-1:0], win_entry};
    end else if (adapt_ram_grant) begin
      ram_write = (adapt_state_q == AdaptWrite);
      ram_en = !ram_write || adapt_write_allowed;
      ram_addr = {adapt_req_q.slot[SlotAddrWidth-1:0], adapt_req_q.entry[EntryWidth-1:0]};
      ram_wdata = adapt_req_q.wdata;
    end
  end

  lbg_ram_1rw #(
      .Depth(RamDepth),
      .Width(WordWidth)
  ) u_slot_ram (
      .clk  (clk),
      .en   (ram_en),
      .write(ram_write),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_read_q <= 1'b0;
    end else begin
      ram_read_q <= ram_en && !ram_write;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_read_q) begin
      read_word_q <= ram_rdata;
    end
  end

endmodule
