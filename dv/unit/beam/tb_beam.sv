// Unit testbench of the beam store and switcher against a clock-level model of the spec
module tb_beam;
  import lbg_pkg::*;


  localparam int L = Lanes;
  localparam int NB = NumBeams;
  localparam int NS = NumSlots;
  localparam int Entries = LutEntries;
  localparam int Branches = NumBranches;
  localparam longint Mask48 = (64'd1 << 48) - 1;
  localparam int MaxErrors = 20;

  // Spec timing
  localparam int EligibleBeam = 48;
  localparam int EligibleTxOff = 1;
  localparam int RetakeAfterDecision = 17;
  localparam int FirstWrite = 7;
  localparam int PreloadBusy = 70;
  localparam int ReadFirst = 2;
  localparam int ReadLast = 65;
  localparam int SelDelay = 4;

  localparam int unsigned WinBase = 32'h01400;
  localparam int unsigned SlotBase = 32'h40000;

  // Slot states
  localparam int Free = 0;
  localparam int Target = 1;
  localparam int Mapped = 2;
  localparam int Held = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic regs_chain_enable;
  logic s_axis_beam_tvalid;
  logic s_axis_beam_tready;
  logic [63:0] s_axis_beam_tdata;
  logic cfr_act_valid;
  lbg_beat_sel_t switcher_act_sel;
  lbg_lut_write_t switcher_act_lut_write;
  logic switcher_store_preload_start;
  lbg_beam_id_t switcher_store_preload_beam;
  logic switcher_store_preload_abort;
  logic store_switcher_preload_valid;
  lbg_slot_word_t store_switcher_preload_word;
  lbg_slot_id_t store_switcher_preload_slot;
  lbg_gen_t store_switcher_preload_generation;
  lbg_cmd_exec_t switcher_capture_exec;
  lbg_chain_status_t switcher_chain_status;
  logic switcher_chain_switched;
  logic switcher_chain_late;
  logic switcher_chain_invalid_beam;
  lbg_win_req_t chain_store_win_req;
  lbg_win_rsp_t store_chain_win_rsp;
  lbg_store_req_t adapt_store_req;
  lbg_store_rsp_t store_adapt_rsp;
  logic [NB-1:0] adapt_store_beam_busy;
  logic adapt_store_job_idle;

  lbg_beam_switcher u_switcher (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .regs_chain_enable                (regs_chain_enable),
      .s_axis_beam_tvalid               (s_axis_beam_tvalid),
      .s_axis_beam_tready               (s_axis_beam_tready),
      .s_axis_beam_tdata                (s_axis_beam_tdata),
      .cfr_act_valid                    (cfr_act_valid),
      .switcher_act_sel                 (switcher_act_sel),
      .switcher_act_lut_write           (switcher_act_lut_write),
      .switcher_store_preload_start     (switcher_store_preload_start),
      .switcher_store_preload_beam      (switcher_store_preload_beam),
      .switcher_store_preload_abort     (switcher_store_preload_abort),
      .store_switcher_preload_valid     (store_switcher_preload_valid),
      .store_switcher_preload_word      (store_switcher_preload_word),
      .store_switcher_preload_slot      (store_switcher_preload_slot),
      .store_switcher_preload_generation(store_switcher_preload_generation),
      .switcher_capture_exec            (switcher_capture_exec),
      .switcher_chain_status            (switcher_chain_status),
      .switcher_chain_switched          (switcher_chain_switched),
      .switcher_chain_late              (switcher_chain_late),
      .switcher_chain_invalid_beam      (switcher_chain_invalid_beam)
  );

  lbg_beam_store u_store (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .regs_chain_enable                (regs_chain_enable),
      .chain_store_win_req              (chain_store_win_req),
      .store_chain_win_rsp              (store_chain_win_rsp),
      .adapt_store_req                  (adapt_store_req),
      .store_adapt_rsp                  (store_adapt_rsp),
      .adapt_store_beam_busy            (adapt_store_beam_busy),
      .adapt_store_job_idle             (adapt_store_job_idle),
      .switcher_store_preload_start     (switcher_store_preload_start),
      .switcher_store_preload_beam      (switcher_store_preload_beam),
      .switcher_store_preload_abort     (switcher_store_preload_abort),
      .store_switcher_preload_valid     (store_switcher_preload_valid),
      .store_switcher_preload_word      (store_switcher_preload_word),
      .store_switcher_preload_slot      (store_switcher_preload_slot),
      .store_switcher_preload_generation(store_switcher_preload_generation)
  );

  // ---------------------------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------------------------

  longint cyc;
  int errors;
  int checks;

  // Slot memory and table
  int unsigned mem[NS][Entries][Branches];
  int m_map[NB];
  int m_gen[NB];
  bit m_trial[NB];
  int m_pred[NB];
  int m_state[NS];

  // Queue and pending command
  longint q_start[$];
  int q_beam[$];
  bit q_capture[$];
  bit p_valid;
  longint p_start;
  int p_beam;
  bit p_capture;
  bit p_tx_off;
  bit p_half;
  longint p_take;
  int p_slot;
  int p_gen;
  longint last_decision;

  // Preloads, at most two overlap
  bit pl_alive[2];
  bit pl_latched[2];
  longint pl_take[2];
  bit pl_half[2];
  int pl_beam[2];
  int pl_slot[2];
  int pl_gen[2];
  int unsigned pl_words[2][Entries][Branches];
  int pl_next;

  // Ping-pong state
  bit a_valid;
  bit a_half;
  bit a_tx_off;
  int a_beam;
  int a_slot;
  longint counter;

  // Beats and their expected selects
  bit beat_valid_at[longint];
  longint beat_num_at[longint];
  bit sel_expect[longint];
  bit [1:0] sel_half_at[longint];
  bit [1:0] sel_blank_at[longint];

  // Expected events of the next clock
  bit ev_switched;
  bit ev_late;
  bit ev_invalid;
  bit ev_exec;
  bit ev_capture;
  int ev_beam;
  int ev_slot;
  int ev_gen;
  longint ev_start;

  // Window model
  typedef enum int {
    WIdle,
    WArrive,
    WExec,
    WRead,
    WWait,
    WWrite
  } wphase_e;
  wphase_e w_phase;
  longint w_arrive;
  logic [19:0] w_addr;
  bit w_write;
  logic [31:0] w_wdata;
  longint w_read_clock;
  int unsigned w_word[Branches];
  bit w_rsp_due;
  longint w_rsp_clock;
  bit w_rsp_err;
  logic [31:0] w_rsp_data;

  // Adaptation model
  typedef enum int {
    AIdle,
    AArrive,
    AExec,
    ARam,
    AWait
  } aphase_e;
  aphase_e a_phase;
  lbg_store_req_t a_req;
  bit a_rsp_due;
  longint a_rsp_clock;
  bit a_rsp_ok;
  int a_rsp_slot;
  int a_rsp_gen;
  bit a_rsp_has_data;
  int unsigned a_rsp_data[Branches];

  // Stimulus controls
  int beat_percent;
  int seed;
  bit trace;
  longint trace_from;
  longint trace_to;
  longint sim_clocks;
  longint last_cmd_start;
  bit cmd_accepted;
  int commit_beam;

  // Coverage counts
  int cov_switch;
  int cov_late;
  int cov_invalid;
  int cov_odd_switch;
  int cov_tx_off;
  int cov_full;
  int cov_commit_at_latch;
  int cov_commit_at_switch;
  int cov_remap_ok;
  int cov_force_ok;
  int cov_window_write_ok;
  int cov_window_write_refused;
  int cov_adapt_write_ok;
  int cov_maptrial;
  int cov_rollback;
  int cov_accept;
  int cov_disable_mid_preload;
  int cov_window_waited;
  int cov_hot_slot;
  int cov_slot_ops_per_state[4];

  function automatic void fail(string what);
    errors++;
    if (errors <= MaxErrors) $display("[%0d] MISMATCH %s", cyc, what);
  endfunction

  function automatic longint signed48(longint value);
    longint v;
    v = value & Mask48;
    if (v[47]) v = v - (64'd1 << 48);
    return v;
  endfunction

  function automatic int floor_half(int value);
    if (value >= 0) return value / 2;
    return -((-value + 1) / 2);
  endfunction

  function automatic int s16(int unsigned value);
    int v;
    v = int'(value & 32'hffff);
    if (v >= 32768) v -= 65536;
    return v;
  endfunction

  function automatic int slope_of(int b_next, int b_now);
    int s;
    s = floor_half(b_next - b_now + 1);
    if (s > 32767) s = 32767;
    if (s < -32768) s = -32768;
    return s;
  endfunction

  function automatic bit reading(longint c);
    for (int i = 0; i < 2; i++) begin
      if (pl_alive[i] && pl_latched[i] && (c >= pl_take[i] + ReadFirst) &&
          (c <= pl_take[i] + ReadLast))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit locked(int slot, longint c);
    for (int i = 0; i < 2; i++) begin
      if (pl_alive[i] && pl_latched[i] && (c >= pl_take[i] + ReadFirst) &&
          (c <= pl_take[i] + ReadLast) && (pl_slot[i] == slot))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit spare(int slot, longint c);
    if (slot >= NS) return 1'b0;
    return (m_state[slot] == Free) && !locked(slot, c);
  endfunction

  function automatic bit busy_preload(longint c);
    for (int i = 0; i < 2; i++) begin
      if (pl_alive[i] && (c >= pl_take[i] + 1) && (c <= pl_take[i] + PreloadBusy)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Model step: check the outputs of clock cyc, then advance to the next clock
  // ---------------------------------------------------------------------------------------------

  task automatic model_step();
    bit disabled;
    bit exp_ready;
    bit win_state_op;
    bit win_ram_busy;
    bit pend_clear;
    bit switch_now;
    bit [1:0] reached;
    bit take_beam;
    bit take_tx_off;
    bit drop;
    longint t;
    longint n0;
    // deferred table change of the window (REMAP or FORCE)
    bit do_remap;
    bit do_accept;
    bit do_rollback;
    int op_beam;
    int op_slot;
    // deferred memory writes
    bit mem_write;
    int mw_slot;
    int mw_entry;
    int unsigned mw_word[Branches];

    disabled  = !regs_chain_enable;

    // Ready and counter
    exp_ready = !disabled && (q_start.size() < CmdQueueDepth);
    checks++;
    if (s_axis_beam_tready !== exp_ready)
      fail($sformatf("tready %0b expected %0b", s_axis_beam_tready, exp_ready));
    if (exp_ready == 1'b0 && q_start.size() == CmdQueueDepth) cov_full++;

    // Selects of the beat SelDelay clocks ago
    if (sel_expect.exists(cyc)) begin
      for (int l = 0; l < L; l++) begin
        checks++;
        if ((switcher_act_sel[l].half !== sel_half_at[cyc][l]) ||
            (switcher_act_sel[l].blank !== sel_blank_at[cyc][l]))
          fail($sformatf(
               "sel lane %0d half/blank %0b/%0b expected %0b/%0b",
               l,
               switcher_act_sel[l].half,
               switcher_act_sel[l].blank,
               sel_half_at[cyc][l],
               sel_blank_at[cyc][l]
               ));
      end
      sel_expect.delete(cyc);
      sel_half_at.delete(cyc);
      sel_blank_at.delete(cyc);
    end

    // Working-LUT writes
    begin
      bit exp_valid;
      int k;
      int idx;
      exp_valid = 1'b0;
      idx = 0;
      k = 0;
      for (int i = 0; i < 2; i++) begin
        if (pl_alive[i] && pl_latched[i] && (cyc >= pl_take[i] + FirstWrite) &&
            (cyc < pl_take[i] + FirstWrite + Entries)) begin
          exp_valid = 1'b1;
          idx = i;
          k = int'(cyc - pl_take[i] - FirstWrite);
        end
      end
      checks++;
      if (switcher_act_lut_write.valid !== exp_valid) begin
        fail($sformatf("lut write valid %0b expected %0b", switcher_act_lut_write.valid, exp_valid
             ));
      end else if (exp_valid) begin
        if ((switcher_act_lut_write.half !== pl_half[idx]) ||
            (switcher_act_lut_write.entry !== 6'(k)))
          fail($sformatf(
               "lut write half/entry %0b/%0d expected %0b/%0d",
               switcher_act_lut_write.half,
               switcher_act_lut_write.entry,
               pl_half[idx],
               k
               ));
        for (int b = 0; b < Branches; b++) begin
          int ks;
          int exp_si;
          int exp_sq;
          ks = (k == Entries - 1) ? Entries - 2 : k;
          exp_si = slope_of(s16(pl_words[idx][ks+1][b]), s16(pl_words[idx][ks][b]));
          exp_sq = slope_of(s16(pl_words[idx][ks+1][b] >> 16), s16(pl_words[idx][ks][b] >> 16));
          if ((switcher_act_lut_write.data[b].base !== pl_words[idx][k][b]) ||
              (int'(switcher_act_lut_write.data[b].slope.i) !== exp_si) ||
              (int'(switcher_act_lut_write.data[b].slope.q) !== exp_sq))
            fail($sformatf(
                 "lut write entry %0d branch %0d base %h slope %0d,%0d expected %h %0d,%0d",
                 k,
                 b,
                 switcher_act_lut_write.data[b].base,
                 switcher_act_lut_write.data[b].slope.i,
                 switcher_act_lut_write.data[b].slope.q,
                 pl_words[idx][k][b],
                 exp_si,
                 exp_sq
                 ));
        end
      end
    end

    // Events
    checks++;
    if ((switcher_chain_switched !== ev_switched) || (switcher_chain_late !== ev_late) ||
        (switcher_chain_invalid_beam !== ev_invalid) || (switcher_capture_exec.valid !== ev_exec))
      fail($sformatf(
           "events sw/late/inv/exec %0b%0b%0b%0b expected %0b%0b%0b%0b",
           switcher_chain_switched,
           switcher_chain_late,
           switcher_chain_invalid_beam,
           switcher_capture_exec.valid,
           ev_switched,
           ev_late,
           ev_invalid,
           ev_exec
           ));
    else if (ev_exec) begin
      if ((switcher_capture_exec.capture !== ev_capture) ||
          (switcher_capture_exec.beam !== 5'(ev_beam)) ||
          (switcher_capture_exec.slot !== 5'(ev_slot)) ||
          (switcher_capture_exec.generation !== 8'(ev_gen)) ||
          (switcher_capture_exec.start !== lbg_sample_num_t'(ev_start)))
        fail($sformatf(
             "exec cap %0b beam %0d slot %0d gen %0d start %0d expected %0b %0d %0d %0d %0d",
             switcher_capture_exec.capture,
             switcher_capture_exec.beam,
             switcher_capture_exec.slot,
             switcher_capture_exec.generation,
             switcher_capture_exec.start,
             ev_capture,
             ev_beam,
             ev_slot,
             ev_gen,
             ev_start
             ));
    end

    // Status
    begin
      int exp_beam;
      exp_beam = (!a_valid || a_tx_off) ? 31 : a_beam;
      checks++;
      if ((switcher_chain_status.active_beam !== 5'(exp_beam)) ||
          (switcher_chain_status.active_slot !== 5'(a_slot)) ||
          (switcher_chain_status.active_valid !== a_valid) ||
          (switcher_chain_status.active_half !== a_half) ||
          (switcher_chain_status.queue_level !== 4'(q_start.size())) ||
          (switcher_chain_status.preload_busy !== busy_preload(
              cyc
          )) || (switcher_chain_status.sample_num !== lbg_sample_num_t'(counter)))
        fail($sformatf(
             "status beam %0d slot %0d valid %0b half %0b level %0d busy %0b expected %0d %0d %0b %0b %0d %0b",
             switcher_chain_status.active_beam,
             switcher_chain_status.active_slot,
             switcher_chain_status.active_valid,
             switcher_chain_status.active_half,
             switcher_chain_status.queue_level,
             switcher_chain_status.preload_busy,
             exp_beam,
             a_slot,
             a_valid,
             a_half,
             q_start.size(),
             busy_preload(
                 cyc
             )
             ));
    end

    // Window answer
    checks++;
    if (w_rsp_due && (w_rsp_clock == cyc)) begin
      if (cyc - w_arrive > 134) fail($sformatf("window access took %0d clocks", cyc - w_arrive));
      if (store_chain_win_rsp.valid !== 1'b1) fail("window answer missing");
      else if ((store_chain_win_rsp.err !== w_rsp_err) ||
               (!w_rsp_err && (store_chain_win_rsp.rdata !== w_rsp_data)))
        fail($sformatf(
             "window answer addr %h err %0b data %h expected %0b %h",
             w_addr,
             store_chain_win_rsp.err,
             store_chain_win_rsp.rdata,
             w_rsp_err,
             w_rsp_data
             ));
      w_rsp_due = 1'b0;
    end else if (store_chain_win_rsp.valid !== 1'b0) begin
      fail("unexpected window answer");
    end

    // Adaptation answer
    checks++;
    if (a_rsp_due && (a_rsp_clock == cyc)) begin
      if (store_adapt_rsp.valid !== 1'b1) begin
        fail($sformatf("adaptation answer missing, op %0d", a_req.op));
      end else begin
        if ((store_adapt_rsp.ok !== a_rsp_ok) ||
            (a_rsp_ok && ((store_adapt_rsp.slot !== 5'(a_rsp_slot)) ||
                          (store_adapt_rsp.generation !== 8'(a_rsp_gen)))))
          fail($sformatf(
               "adaptation answer op %0d ok %0b slot %0d gen %0d expected %0b %0d %0d",
               a_req.op,
               store_adapt_rsp.ok,
               store_adapt_rsp.slot,
               store_adapt_rsp.generation,
               a_rsp_ok,
               a_rsp_slot,
               a_rsp_gen
               ));
        if (a_rsp_has_data) begin
          for (int b = 0; b < Branches; b++) begin
            if (store_adapt_rsp.rdata[b] !== a_rsp_data[b])
              fail($sformatf(
                   "adaptation read branch %0d %h expected %h",
                   b,
                   store_adapt_rsp.rdata[b],
                   a_rsp_data[b]
                   ));
          end
        end
      end
      a_rsp_due = 1'b0;
    end else if (store_adapt_rsp.valid !== 1'b0) begin
      fail("unexpected adaptation answer");
    end

    // ---------------- transitions of this clock ----------------

    ev_switched = 1'b0;
    ev_late = 1'b0;
    ev_invalid = 1'b0;
    ev_exec = 1'b0;
    do_remap = 1'b0;
    do_accept = 1'b0;
    do_rollback = 1'b0;
    op_beam = 0;
    op_slot = 0;
    mem_write = 1'b0;
    mw_slot = 0;
    mw_entry = 0;
    win_state_op = 1'b0;
    commit_beam = -1;

    // Window
    win_ram_busy = (w_phase == WRead) || (w_phase == WWait) || (w_phase == WWrite);
    unique case (w_phase)
      WIdle:   ;
      WArrive: w_phase = WExec;
      WExec: begin
        if (w_addr[18]) begin
          int slot;
          slot = int'(w_addr[15:11]);
          if ((w_addr[1:0] != 0) || (slot >= NS)) begin
            w_rsp_due = 1'b1;
            w_rsp_clock = cyc + 1;
            w_rsp_err = 1'b1;
            w_rsp_data = 0;
            w_phase = WIdle;
          end else begin
            w_phase = WRead;
          end
        end else begin
          int off;
          int index;
          bit ok;
          logic [31:0] data;
          off = int'(w_addr[9:0]);
          index = (off >> 2) & 31;
          ok = 1'b0;
          data = 0;
          if (w_addr[1:0] == 0) begin
            if (off < 'h80) begin
              if (index < NB && !w_write) begin
                ok   = 1'b1;
                data = 32'(m_map[index]) | (32'(m_gen[index]) << 8);
              end
            end else if (off < 'h100) begin
              if (index < NS && !w_write) begin
                ok = 1'b1;
                data = 32'(m_state[index]) | (32'(locked(index, cyc)) << 2);
              end
            end else if (off >= 'h180 && off < 'h200) begin
              if (index < NB && !w_write) begin
                ok = 1'b1;
                data = 32'(m_pred[index]) | (32'(m_trial[index]) << 8) |
                    (32'(adapt_store_beam_busy[index]) << 9);
              end
            end else if (off == 'h100 || off == 'h104) begin
              if (!w_write) begin
                ok = 1'b1;
              end else begin
                win_state_op = 1'b1;
                op_beam = int'(w_wdata[4:0]);
                op_slot = int'(w_wdata[12:8]);
                if (off == 'h100) begin
                  ok = (op_beam < NB) && spare(op_slot, cyc) && !m_trial[op_beam] &&
                      !adapt_store_beam_busy[op_beam];
                  do_remap = ok;
                  if (trace)
                    $display(
                        "[%0d] remap beam %0d slot %0d ok %0b state %0d trial %0b busy %0b",
                        cyc,
                        op_beam,
                        op_slot,
                        ok,
                        (op_slot < NS) ? m_state[op_slot] : 9,
                        (op_beam < NB) ? m_trial[op_beam] : 0,
                        (op_beam < NB) ? adapt_store_beam_busy[op_beam] : 0
                    );
                  if (ok) cov_remap_ok++;
                end else begin
                  ok = (op_beam < NB) && m_trial[op_beam] && adapt_store_job_idle;
                  do_accept = ok && w_wdata[8];
                  do_rollback = ok && !w_wdata[8];
                  if (do_rollback) commit_beam = op_beam;
                  if (ok) cov_force_ok++;
                end
              end
            end
          end
          w_rsp_due = 1'b1;
          w_rsp_clock = cyc + 1;
          w_rsp_err = !ok;
          w_rsp_data = ok ? data : 0;
          w_phase = WIdle;
        end
      end
      WRead: begin
        if (!reading(cyc)) begin
          int slot;
          int entry;
          slot  = int'(w_addr[15:11]);
          entry = int'(w_addr[10:5]);
          for (int b = 0; b < Branches; b++) w_word[b] = mem[slot][entry][b];
          w_read_clock = cyc;
          if (cyc > w_arrive + 2) cov_window_waited++;
          if (!w_write) begin
            w_rsp_due   = 1'b1;
            w_rsp_clock = cyc + 3;
            w_rsp_err   = 1'b0;
            w_rsp_data  = w_word[w_addr[4:2]];
          end
          w_phase = WWait;
        end
      end
      WWait: begin
        if (cyc == w_read_clock + 2) w_phase = w_write ? WWrite : WIdle;
      end
      WWrite: begin
        if (!reading(cyc)) begin
          int slot;
          bit allowed;
          slot = int'(w_addr[15:11]);
          allowed = !regs_chain_enable || spare(slot, cyc);
          cov_slot_ops_per_state[m_state[slot]]++;
          if (allowed) begin
            cov_window_write_ok++;
            mem_write = 1'b1;
            mw_slot   = slot;
            mw_entry  = int'(w_addr[10:5]);
            for (int b = 0; b < Branches; b++) mw_word[b] = w_word[b];
            mw_word[w_addr[4:2]] = w_wdata;
          end else begin
            cov_window_write_refused++;
          end
          w_rsp_due = 1'b1;
          w_rsp_clock = cyc + 1;
          w_rsp_err = !allowed;
          w_rsp_data = 0;
          w_phase = WIdle;
        end
      end
      default: ;
    endcase

    // Adaptation port
    begin
      bit a_table_op;
      bit a_ok;
      int a_slot_out;
      int a_gen_out;
      int beam;
      int slot;
      beam = int'(a_req.beam);
      slot = int'(a_req.slot);
      a_table_op = 1'b0;
      a_ok = 1'b0;
      a_slot_out = slot;
      a_gen_out = 0;
      unique case (a_phase)
        AIdle:   ;
        AArrive: a_phase = AExec;
        AExec: begin
          if ((a_req.op == StoreOpRead) || (a_req.op == StoreOpWrite)) begin
            if (slot >= NS) begin
              a_rsp_due = 1'b1;
              a_rsp_clock = cyc + 1;
              a_rsp_ok = 1'b0;
              a_rsp_has_data = 1'b0;
              a_phase = AIdle;
            end else begin
              a_phase = ARam;
            end
          end else if (!win_state_op) begin
            a_table_op = 1'b1;
          end
        end
        ARam: begin
          if (!reading(cyc) && !win_ram_busy) begin
            int entry;
            entry = int'(a_req.entry);
            if (a_req.op == StoreOpRead) begin
              a_rsp_due = 1'b1;
              a_rsp_clock = cyc + 3;
              a_rsp_ok = 1'b1;
              a_rsp_slot = slot;
              a_rsp_gen = 0;
              a_rsp_has_data = 1'b1;
              for (int b = 0; b < Branches; b++) a_rsp_data[b] = mem[slot][entry][b];
              a_phase = AWait;
            end else begin
              bit allowed;
              allowed = (m_state[slot] == Target) && !locked(slot, cyc);
              if (allowed) begin
                cov_adapt_write_ok++;
                mem_write = 1'b1;
                mw_slot   = slot;
                mw_entry  = entry;
                for (int b = 0; b < Branches; b++) mw_word[b] = a_req.wdata[b];
              end
              a_rsp_due = 1'b1;
              a_rsp_clock = cyc + 1;
              a_rsp_ok = allowed;
              a_rsp_slot = slot;
              a_rsp_gen = 0;
              a_rsp_has_data = 1'b0;
              a_phase = AIdle;
            end
          end
        end
        AWait: begin
          if (cyc + 1 == a_rsp_clock) a_phase = AIdle;
        end
        default: ;
      endcase

      if (a_table_op) begin
        bit beam_ok;
        bit slot_ok;
        beam_ok = beam < NB;
        slot_ok = slot < NS;
        unique case (a_req.op)
          StoreOpReserve: begin
            for (int s = NS - 1; s >= 0; s--) begin
              if (spare(s, cyc)) begin
                a_ok = 1'b1;
                a_slot_out = s;
              end
            end
            if (a_ok) m_state[a_slot_out] = Target;
          end
          StoreOpFree: begin
            a_ok = slot_ok && (m_state[slot] == Target);
            if (a_ok) m_state[slot] = Free;
          end
          StoreOpMapTrial: begin
            a_ok = beam_ok && slot_ok && !m_trial[beam] && (m_state[slot] == Target);
            if (a_ok) begin
              cov_maptrial++;
              commit_beam = beam;
              if (p_valid && p_beam == beam && !p_tx_off && (cyc == p_take + 1))
                cov_commit_at_latch++;
              m_state[m_map[beam]] = Held;
              m_state[slot] = Mapped;
              m_pred[beam] = m_map[beam];
              m_map[beam] = slot;
              m_gen[beam] = (m_gen[beam] + 1) & 255;
              m_trial[beam] = 1'b1;
              a_gen_out = m_gen[beam];
            end
          end
          StoreOpAccept: begin
            a_ok = beam_ok && m_trial[beam];
            if (a_ok) begin
              cov_accept++;
              m_state[m_pred[beam]] = Free;
              m_trial[beam] = 1'b0;
              a_slot_out = m_map[beam];
              a_gen_out = m_gen[beam];
            end
          end
          StoreOpRollback: begin
            a_ok = beam_ok && m_trial[beam];
            if (a_ok) begin
              cov_rollback++;
              commit_beam = beam;
              if (p_valid && p_beam == beam && !p_tx_off && (cyc == p_take + 1))
                cov_commit_at_latch++;
              m_state[m_map[beam]] = Free;
              m_state[m_pred[beam]] = Mapped;
              m_map[beam] = m_pred[beam];
              m_gen[beam] = (m_gen[beam] + 1) & 255;
              m_trial[beam] = 1'b0;
              a_slot_out = m_map[beam];
              a_gen_out = m_gen[beam];
            end
          end
          default: ;
        endcase
        if (trace)
          $display("[%0d] adapt op %0d beam %0d slot %0d ok %0b", cyc, a_req.op, beam, slot, a_ok);
        a_rsp_due = 1'b1;
        a_rsp_clock = cyc + 1;
        a_rsp_ok = a_ok;
        a_rsp_slot = a_slot_out;
        a_rsp_gen = a_ok ? a_gen_out : 0;
        a_rsp_has_data = 1'b0;
        a_phase = AIdle;
      end
    end

    // Preload latch sees the table before the window change of this clock. The adaptation
    // change of this clock is already applied above, so the latch takes a copy made first.
    // (Latch values come from latch_map/latch_gen captured before the adaptation op.)

    // Switch decision of the beat two clocks ago
    t = cyc - 2;
    switch_now = 1'b0;
    pend_clear = 1'b0;
    if (beat_valid_at.exists(t)) begin
      bit [1:0] half;
      bit [1:0] blank;
      bit eligible;
      n0 = beat_num_at[t];
      reached = 2'b00;
      for (int l = 0; l < L; l++) reached[l] = signed48(n0 + l - p_start) >= 0;
      eligible   = p_valid && (t >= p_take + (p_tx_off ? EligibleTxOff : EligibleBeam));
      switch_now = eligible && reached[L-1];
      for (int l = 0; l < L; l++) begin
        if (switch_now && reached[l]) begin
          half[l]  = p_tx_off ? a_half : p_half;
          blank[l] = p_tx_off;
        end else begin
          half[l]  = a_half;
          blank[l] = !a_valid || a_tx_off;
        end
      end
      sel_expect[t+SelDelay]   = 1'b1;
      sel_half_at[t+SelDelay]  = half;
      sel_blank_at[t+SelDelay] = blank;
      beat_valid_at.delete(t);
      beat_num_at.delete(t);
    end

    if (switch_now && !disabled) begin
      bit late;
      late = reached[0] && ((n0 & Mask48) != (p_start & Mask48));
      ev_switched = 1'b1;
      ev_late = late;
      ev_exec = 1'b1;
      ev_capture = p_capture;
      ev_beam = p_beam;
      ev_slot = p_tx_off ? 0 : p_slot;
      ev_gen = p_tx_off ? 0 : p_gen;
      ev_start = late ? n0 : p_start;
      cov_switch++;
      if (late) cov_late++;
      if (!reached[0]) cov_odd_switch++;
      if (p_tx_off) cov_tx_off++;
      if (!p_tx_off && commit_beam == p_beam) cov_commit_at_switch++;
      pend_clear = 1'b1;
    end

    // Take or drop at the head
    take_beam = 1'b0;
    take_tx_off = 1'b0;
    drop = 1'b0;
    if (!disabled && q_start.size() > 0) begin
      if (q_beam[0] == 31) take_tx_off = !p_valid;
      else if (q_beam[0] < NB) take_beam = !p_valid && (cyc >= last_decision + RetakeAfterDecision);
      else drop = 1'b1;
    end

    // ---------------- apply ----------------

    if (pend_clear) begin
      p_valid = 1'b0;
      if (!p_tx_off) begin
        a_valid = 1'b1;
        a_half = p_half;
        a_tx_off = 1'b0;
        a_beam = p_beam;
        a_slot = p_slot;
        last_decision = cyc;
      end else begin
        a_tx_off = 1'b1;
      end
    end

    if (drop) begin
      ev_invalid = 1'b1;
      cov_invalid++;
      void'(q_start.pop_front());
      void'(q_beam.pop_front());
      void'(q_capture.pop_front());
    end

    if (take_beam || take_tx_off) begin
      p_valid = 1'b1;
      p_start = q_start.pop_front();
      p_beam = q_beam.pop_front();
      p_capture = q_capture.pop_front();
      p_tx_off = take_tx_off;
      p_half = !a_half;
      p_take = cyc;
      if (trace)
        $display("[%0d] take beam %0d start %0d counter %0d", cyc, p_beam, p_start, counter);
      if (take_beam) begin
        pl_alive[pl_next] = 1'b1;
        pl_latched[pl_next] = 1'b0;
        pl_take[pl_next] = cyc;
        pl_half[pl_next] = !a_half;
        pl_beam[pl_next] = p_beam;
        pl_next = 1 - pl_next;
      end
    end

    // Push
    cmd_accepted = s_axis_beam_tvalid && exp_ready;
    if (s_axis_beam_tvalid && exp_ready) begin
      lbg_beam_cmd_t cmd;
      cmd = lbg_beam_cmd_t'(s_axis_beam_tdata);
      q_start.push_back(longint'(cmd.start));
      q_beam.push_back(int'(cmd.beam));
      q_capture.push_back(cmd.capture);
    end

    // Beat of this clock
    if (cfr_act_valid && !disabled) begin
      beat_valid_at[cyc] = 1'b1;
      beat_num_at[cyc] = counter;
      counter = counter + L;
    end

    // Window table change
    if (do_remap) begin
      m_state[m_map[op_beam]] = Free;
      m_state[op_slot] = Mapped;
      m_map[op_beam] = op_slot;
      m_gen[op_beam] = (m_gen[op_beam] + 1) & 255;
    end
    if (do_accept) begin
      m_state[m_pred[op_beam]] = Free;
      m_trial[op_beam] = 1'b0;
    end
    if (do_rollback) begin
      m_state[m_map[op_beam]] = Free;
      m_state[m_pred[op_beam]] = Mapped;
      m_map[op_beam] = m_pred[op_beam];
      m_gen[op_beam] = (m_gen[op_beam] + 1) & 255;
      m_trial[op_beam] = 1'b0;
    end

    if (mem_write) begin
      for (int b = 0; b < Branches; b++) mem[mw_slot][mw_entry][b] = mw_word[b];
    end

    // Retire finished preloads
    for (int i = 0; i < 2; i++) begin
      if (pl_alive[i] && (cyc >= pl_take[i] + PreloadBusy)) pl_alive[i] = 1'b0;
    end

    // Chain disable
    if (disabled) begin
      for (int i = 0; i < 2; i++) begin
        if (pl_alive[i]) cov_disable_mid_preload++;
        pl_alive[i] = 1'b0;
      end
      q_start.delete();
      q_beam.delete();
      q_capture.delete();
      p_valid = 1'b0;
      a_valid = 1'b0;
      a_half = 1'b0;
      a_tx_off = 1'b0;
      a_beam = 31;
      a_slot = 0;
      counter = 0;
      last_decision = cyc;
      beat_valid_at.delete();
      beat_num_at.delete();
    end

    cyc++;
  endtask

  // The preload latch happens in clock take+1 against the table before any change of that clock.
  // It is taken before model_step applies the changes of the clock.
  task automatic model_latch();
    bit disabled;
    disabled = !regs_chain_enable;
    for (int i = 0; i < 2; i++) begin
      if (pl_alive[i] && !pl_latched[i] && (cyc == pl_take[i] + 1)) begin
        if (disabled) begin
          pl_alive[i] = 1'b0;
        end else begin
          pl_latched[i] = 1'b1;
          pl_slot[i] = m_map[pl_beam[i]];
          if (trace)
            $display(
                "[%0d] latch beam %0d slot %0d gen %0d",
                cyc,
                pl_beam[i],
                pl_slot[i],
                m_gen[pl_beam[i]]
            );
          pl_gen[i] = m_gen[pl_beam[i]];
          if (p_valid && p_take == pl_take[i]) begin
            p_slot = pl_slot[i];
            p_gen  = pl_gen[i];
          end
          for (int k = 0; k < Entries; k++)
          for (int b = 0; b < Branches; b++) pl_words[i][k][b] = mem[pl_slot[i]][k][b];
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------------

  // Window driver
  bit w_busy_drv;
  int w_gap;
  bit slot_load_mode;
  int load_slot;
  int load_entry;
  int load_branch;
  bit load_done;

  function automatic logic [31:0] rand_word();
    int kind;
    kind = $urandom_range(0, 9);
    if (kind == 0) return 32'h7fff8000;
    if (kind == 1) return 32'h80007fff;
    return $urandom();
  endfunction

  task automatic drive_window();
    chain_store_win_req = '0;
    if (w_busy_drv) begin
      if (w_phase == WIdle && !w_rsp_due) begin
        w_busy_drv = 1'b0;
        w_gap = slot_load_mode ? 0 : $urandom_range(0, 12);
      end
      return;
    end
    if (w_gap > 0) begin
      w_gap--;
      return;
    end
    if (slot_load_mode) begin
      if (load_done) return;
      chain_store_win_req.valid = 1'b1;
      chain_store_win_req.write = 1'b1;
      chain_store_win_req.addr = 20'(SlotBase + load_slot * 'h800 + load_entry * 'h20 +
                                     load_branch * 4);
      chain_store_win_req.wdata = rand_word();
      load_branch++;
      if (load_branch == Branches) begin
        load_branch = 0;
        load_entry++;
        if (load_entry == Entries) begin
          load_entry = 0;
          load_slot++;
          if (load_slot == NS) load_done = 1'b1;
        end
      end
    end else begin
      int kind;
      int hot_slot;
      int hot_beam;
      int spare_slot;
      kind = $urandom_range(0, 99);
      chain_store_win_req.valid = 1'b1;
      // aim at a slot that a preload reads while it has become FREE
      hot_slot = -1;
      for (int i = 0; i < 2; i++) begin
        if (pl_alive[i] && pl_latched[i] && (cyc <= pl_take[i] + ReadLast) &&
            (m_state[pl_slot[i]] == Free))
          hot_slot = pl_slot[i];
      end
      // or remap the beam under preload, which frees its latched slot
      hot_beam = -1;
      for (int i = 0; i < 2; i++) begin
        if (pl_alive[i] && pl_latched[i] && (cyc <= pl_take[i] + ReadLast - 8) &&
            (m_map[pl_beam[i]] == pl_slot[i]))
          hot_beam = pl_beam[i];
      end
      spare_slot = -1;
      for (int sl = 0; sl < NS; sl++) if (spare(sl, cyc)) spare_slot = sl;
      if (hot_slot < 0 && hot_beam >= 0 && spare_slot >= 0 && kind < 50) begin
        chain_store_win_req.write = 1'b1;
        chain_store_win_req.addr  = 20'(WinBase + 'h100);
        chain_store_win_req.wdata = 32'(hot_beam) | (32'(spare_slot) << 8);
      end else if (hot_slot >= 0 && kind < 60) begin
        chain_store_win_req.write = 1'b1;
        if (kind < 30) begin
          chain_store_win_req.addr =
              20'(SlotBase + hot_slot * 'h800 + $urandom_range(0, 63) * 'h20);
          chain_store_win_req.wdata = rand_word();
        end else begin
          chain_store_win_req.addr  = 20'(WinBase + 'h100);
          chain_store_win_req.wdata = 32'($urandom_range(0, NB - 1)) | (32'(hot_slot) << 8);
        end
        cov_hot_slot++;
      end else if (kind < 30) begin
        // slot word read or write, sometimes out of range
        int slot;
        slot = ($urandom_range(0, 19) == 0) ? $urandom_range(NS, 31) : $urandom_range(0, NS - 1);
        chain_store_win_req.write = $urandom_range(0, 1);
        chain_store_win_req.addr =
            20'(SlotBase + slot * 'h800 + $urandom_range(0, 63) * 'h20 + $urandom_range(0, 7) * 4);
        chain_store_win_req.wdata = rand_word();
      end else if (kind < 55) begin
        chain_store_win_req.write = ($urandom_range(0, 9) == 0);
        chain_store_win_req.addr  = 20'(WinBase + $urandom_range(0, 31) * 4);
        chain_store_win_req.wdata = $urandom();
      end else if (kind < 70) begin
        chain_store_win_req.write = ($urandom_range(0, 9) == 0);
        chain_store_win_req.addr  = 20'(WinBase + 'h80 + $urandom_range(0, 31) * 4);
      end else if (kind < 78) begin
        chain_store_win_req.addr = 20'(WinBase + 'h180 + $urandom_range(0, 31) * 4);
      end else if (kind < 88) begin
        chain_store_win_req.write = ($urandom_range(0, 7) != 0);
        chain_store_win_req.addr = 20'(WinBase + 'h100);
        chain_store_win_req.wdata = 32'($urandom_range(0, NB + 1)) |
            (32'($urandom_range(0, NS + 1)) << 8);
      end else if (kind < 95) begin
        chain_store_win_req.write = ($urandom_range(0, 7) != 0);
        chain_store_win_req.addr  = 20'(WinBase + 'h104);
        chain_store_win_req.wdata = 32'($urandom_range(0, NB)) | (32'($urandom_range(0, 1)) << 8);
      end else begin
        // unmapped or unaligned
        chain_store_win_req.write = $urandom_range(0, 1);
        chain_store_win_req.addr =
            20'(WinBase + (($urandom_range(0, 1) != 0) ?
                           ('h108 + 4 * $urandom_range(0, 30)) : ($urandom_range(0, 'h1ff) | 1)));
      end
    end
    w_busy_drv = 1'b1;
    w_phase = WArrive;
    w_arrive = cyc;
    w_addr = chain_store_win_req.addr;
    w_write = chain_store_win_req.write;
    w_wdata = chain_store_win_req.wdata;
  endtask

  // Adaptation driver: a job flow with random interruptions and stray ops
  bit a_busy_drv;
  int a_gap;
  int flow_step;
  int flow_slot;
  int flow_beam;
  int flow_entry;
  bit last_ok;
  int last_slot;

  int flow_wait;
  bit adapt_quiet;
  int cmd_percent;

  // A take in this clock latches the table in the next one
  function automatic bit predict_take_beam();
    if (!regs_chain_enable || q_start.size() == 0) return 1'b0;
    return (q_beam[0] < NB) && !p_valid && (cyc >= last_decision + RetakeAfterDecision);
  endfunction

  // The beat of the last clock switches a beam command in the next clock
  function automatic bit predict_switch_next();
    longint t;
    t = cyc - 1;
    if (!beat_valid_at.exists(t) || !p_valid || p_tx_off) return 1'b0;
    if (t < p_take + EligibleBeam) return 1'b0;
    return signed48(beat_num_at[t] + L - 1 - p_start) >= 0;
  endfunction

  task automatic drive_adapt();
    adapt_store_req = '0;
    if (a_busy_drv) begin
      if (a_phase == AIdle && !a_rsp_due) begin
        a_busy_drv = 1'b0;
        a_gap = $urandom_range(0, 6);
      end
      return;
    end
    if (a_gap > 0) begin
      a_gap--;
      return;
    end
    adapt_store_req.valid = 1'b1;
    adapt_store_req.beam  = 5'($urandom_range(0, NB - 1));
    adapt_store_req.slot  = 5'($urandom_range(0, NS - 1));
    adapt_store_req.entry = 6'($urandom_range(0, 63));
    for (int b = 0; b < Branches; b++) adapt_store_req.wdata[b] = rand_word();
    if (adapt_quiet) begin
      // wind the flow down so that spares come free for REMAP
      if (flow_step == 0) begin
        adapt_store_req = '0;
        return;
      end else if (flow_step < 4) begin
        adapt_store_req.op   = StoreOpFree;
        adapt_store_req.slot = 5'(flow_slot);
      end else begin
        adapt_store_req.op   = ($urandom_range(0, 1) != 0) ? StoreOpAccept : StoreOpRollback;
        adapt_store_req.beam = 5'(flow_beam);
      end
    end else if ($urandom_range(0, 9) == 0) begin
      // stray op
      adapt_store_req.op = lbg_store_op_e'($urandom_range(0, 7));
      if ($urandom_range(0, 9) == 0) adapt_store_req.slot = 5'($urandom_range(NS, 31));
      if ($urandom_range(0, 9) == 0) adapt_store_req.beam = 5'($urandom_range(NB, 31));
    end else begin
      unique case (flow_step)
        0, 1: adapt_store_req.op = StoreOpReserve;
        2: begin
          adapt_store_req.op = ($urandom_range(0, 3) == 0) ? StoreOpRead : StoreOpWrite;
          adapt_store_req.slot = 5'(flow_slot);
          adapt_store_req.entry = 6'(flow_entry);
        end
        3: begin
          // commit on the clock of a preload latch or of a switch of that beam when one comes
          adapt_store_req.op   = StoreOpMapTrial;
          adapt_store_req.slot = 5'(flow_slot);
          if (predict_take_beam() && !m_trial[q_beam[0]]) begin
            adapt_store_req.beam = 5'(q_beam[0]);
          end else if (predict_switch_next() && !m_trial[p_beam]) begin
            adapt_store_req.beam = 5'(p_beam);
          end else if (flow_wait > 0) begin
            flow_wait--;
            adapt_store_req = '0;
            return;
          end
        end
        default: begin
          adapt_store_req.op   = ($urandom_range(0, 1) != 0) ? StoreOpAccept : StoreOpRollback;
          adapt_store_req.beam = 5'(flow_beam);
          if (predict_take_beam() && q_beam[0] == flow_beam && $urandom_range(0, 3) != 0)
            adapt_store_req.op = StoreOpRollback;
          if (!(predict_take_beam() && q_beam[0] == flow_beam) &&
              !(predict_switch_next() && p_beam == flow_beam) && flow_wait > 0) begin
            flow_wait--;
            adapt_store_req = '0;
            return;
          end
        end
      endcase
    end
    a_busy_drv = 1'b1;
    a_phase = AArrive;
    a_req = adapt_store_req;
  endtask

  // Flow bookkeeping from the DUT answer, which the model has already checked
  always @(posedge clk) begin
    if (rst_n && store_adapt_rsp.valid) begin
      unique case (a_req.op)
        StoreOpReserve:
        if (store_adapt_rsp.ok && flow_step == 0) begin
          flow_slot = int'(store_adapt_rsp.slot);
          flow_step = 2;
        end
        StoreOpWrite, StoreOpRead:
        if (flow_step == 2 && int'(a_req.slot) == flow_slot) begin
          flow_entry++;
          if (flow_entry == 64 || $urandom_range(0, 40) == 0) begin
            flow_entry = 0;
            flow_step  = 3;
            flow_wait  = $urandom_range(0, 3000);
          end
        end
        StoreOpMapTrial:
        if (flow_step == 3) begin
          flow_step = store_adapt_rsp.ok ? 4 : 0;
          flow_beam = int'(a_req.beam);
          flow_wait = $urandom_range(0, 3000);
        end
        StoreOpAccept, StoreOpRollback: if (flow_step == 4) flow_step = 0;
        StoreOpFree: if (int'(a_req.slot) == flow_slot) flow_step = 0;
        default: ;
      endcase
    end
  end

  // Command driver
  task automatic drive_command();
    lbg_beam_cmd_t cmd;
    if (s_axis_beam_tvalid && !cmd_accepted) return;
    s_axis_beam_tvalid = 1'b0;
    cmd_accepted = 1'b0;
    if (!regs_chain_enable || $urandom_range(0, 999) >= cmd_percent) begin
      s_axis_beam_tvalid = 1'b0;
      return;
    end
    begin
      int kind;
      longint spacing;
      longint base;
      kind = $urandom_range(0, 99);
      cmd = '0;
      cmd.reserved = 10'($urandom());
      cmd.capture = $urandom_range(0, 1);
      if (kind < 8) cmd.beam = 5'd31;
      else if (kind < 12) cmd.beam = 5'($urandom_range(NB, 30));
      else cmd.beam = 5'($urandom_range(0, NB - 1));
      kind = $urandom_range(0, 99);
      if (kind < 25) spacing = $urandom_range(0, 140);
      else if (kind < 35) spacing = -longint'($urandom_range(0, 40));
      else spacing = $urandom_range(135, 600);
      base = (last_cmd_start > counter) ? last_cmd_start : counter;
      if ($urandom_range(0, 3) == 0) base = last_cmd_start;
      cmd.start = lbg_sample_num_t'(base + spacing);
      last_cmd_start = base + spacing;
    end
    s_axis_beam_tvalid = 1'b1;
    s_axis_beam_tdata  = 64'(cmd);
  endtask

  // Enable schedule
  int enable_hold;
  int quiet;

  task automatic drive_enable();
    if (slot_load_mode) return;
    if (enable_hold > 0) begin
      enable_hold--;
      return;
    end
    if (regs_chain_enable) begin
      if (quiet == 0 && $urandom_range(0, 3999) == 0) quiet = 8;
      if (quiet > 0) begin
        quiet--;
        if (quiet == 0) begin
          regs_chain_enable = 1'b0;
          last_cmd_start = 0;
          enable_hold = $urandom_range(2, 60);
        end
      end
    end
    if (enable_hold == 0 && !regs_chain_enable) begin
      regs_chain_enable = 1'b1;
      enable_hold = $urandom_range(300, 4000);
    end
  endtask

  task automatic drive_beats();
    cfr_act_valid = 1'b0;
    if (!regs_chain_enable || quiet > 0) return;
    cfr_act_valid = ($urandom_range(0, 99) < beat_percent);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Directed cases, run through the same model clock by clock
  // ---------------------------------------------------------------------------------------------

  // The main loop clocks the model and applies these inputs at each negative edge while
  // directed_mode is set, and the directed process steps with dir_tick.
  bit directed_mode;
  event dir_tick;
  bit dir_enable;
  bit dir_beats;
  lbg_win_req_t dir_win;
  lbg_store_req_t dir_adapt;
  bit dir_cmd_valid;
  logic [63:0] dir_cmd;
  lbg_win_rsp_t dir_win_rsp;
  lbg_store_rsp_t dir_adapt_rsp;
  lbg_cmd_exec_t dir_exec[$];
  lbg_lut_write_t dir_lut_writes[$];
  bit dir_late_seen;

  function automatic void apply_directed();
    regs_chain_enable = dir_enable;
    cfr_act_valid = dir_beats && dir_enable;
    s_axis_beam_tvalid = dir_cmd_valid;
    s_axis_beam_tdata = dir_cmd;
    chain_store_win_req = dir_win;
    if (dir_win.valid) begin
      w_phase = WArrive;
      w_arrive = cyc;
      w_addr = dir_win.addr;
      w_write = dir_win.write;
      w_wdata = dir_win.wdata;
    end
    dir_win = '0;
    adapt_store_req = dir_adapt;
    if (dir_adapt.valid) begin
      a_phase = AArrive;
      a_req = dir_adapt;
    end
    dir_adapt = '0;
  endfunction

  function automatic void sample_directed();
    if (store_chain_win_rsp.valid) dir_win_rsp = store_chain_win_rsp;
    if (store_adapt_rsp.valid) dir_adapt_rsp = store_adapt_rsp;
    if (switcher_capture_exec.valid) dir_exec.push_back(switcher_capture_exec);
    if (switcher_chain_late) dir_late_seen = 1'b1;
    if (switcher_act_lut_write.valid) dir_lut_writes.push_back(switcher_act_lut_write);
  endfunction

  task automatic dir_clock();
    @(dir_tick);
  endtask

  task automatic dir_idle(int clocks);
    repeat (clocks) dir_clock();
  endtask

  task automatic dir_window(bit write, int unsigned addr, logic [31:0] wdata,
                            output bit err, output logic [31:0] rdata);
    dir_win = '{valid: 1'b1, write: write, addr: 20'(addr), wdata: wdata};
    dir_win_rsp = '0;
    do dir_clock(); while (!dir_win_rsp.valid);
    err = dir_win_rsp.err;
    rdata = dir_win_rsp.rdata;
  endtask

  task automatic dir_adapt_op(lbg_store_op_e op, int beam, int slot, output bit ok,
                              output int slot_out);
    dir_adapt = '0;
    dir_adapt.valid = 1'b1;
    dir_adapt.op = op;
    dir_adapt.beam = 5'(beam);
    dir_adapt.slot = 5'(slot);
    dir_adapt_rsp = '0;
    do dir_clock(); while (!dir_adapt_rsp.valid);
    ok = dir_adapt_rsp.ok;
    slot_out = int'(dir_adapt_rsp.slot);
  endtask

  task automatic dir_command(int beam, longint start);
    lbg_beam_cmd_t cmd;
    cmd = '0;
    cmd.beam = 5'(beam);
    cmd.start = lbg_sample_num_t'(start);
    dir_cmd = 64'(cmd);
    dir_cmd_valid = 1'b1;
    do dir_clock(); while (dir_cmd_valid);
  endtask

  task automatic dir_expect(bit seen, bit expected, string what);
    checks++;
    if (seen !== expected) fail($sformatf("directed: %s is %0b, expected %0b", what, seen, expected));
  endtask

  // A reserved spare is TARGET at once, so REMAP and window writes are refused until it is freed
  task automatic directed_reserve();
    bit ok;
    bit err;
    int spare_slot;
    int ignored;
    logic [31:0] rdata;
    dir_adapt_op(StoreOpReserve, 0, 0, ok, spare_slot);
    dir_expect(ok, 1'b1, "Reserve answer");
    dir_expect(spare_slot == NB, 1'b1, "Reserve takes the lowest spare");
    dir_window(1'b0, WinBase + 'h80 + 4 * spare_slot, '0, err, rdata);
    dir_expect(rdata[1:0] == 2'(Target), 1'b1, "SLOT_STATE of the reserved spare is TARGET");
    dir_expect(rdata[3], 1'b0, "SLOT_STATE bit 3");
    dir_window(1'b1, WinBase + 'h100, 32'(3) | (32'(spare_slot) << 8), err, rdata);
    dir_expect(err, 1'b1, "REMAP to the reserved spare refused");
    dir_window(1'b1, SlotBase + spare_slot * 'h800 + 5 * 'h20, 32'h12345678, err, rdata);
    dir_expect(err, 1'b1, "window write to the reserved spare refused");
    dir_adapt_op(lbg_store_op_e'(3'd7), 0, spare_slot, ok, ignored);
    dir_expect(ok, 1'b0, "op code 7 refused");
    dir_adapt_op(StoreOpFree, 0, spare_slot, ok, ignored);
    dir_expect(ok, 1'b1, "Free of the reserved spare");
    dir_window(1'b1, WinBase + 'h100, 32'(3) | (32'(spare_slot) << 8), err, rdata);
    dir_expect(err, 1'b0, "REMAP to the freed spare accepted");
    dir_window(1'b0, WinBase + 4 * 3, '0, err, rdata);
    dir_expect(rdata[4:0] == 5'(spare_slot), 1'b1, "MAP of beam 3 after the REMAP");
    dir_window(1'b1, WinBase + 'h100, 32'(3) | (32'(3) << 8), err, rdata);
    dir_expect(err, 1'b0, "REMAP of beam 3 back to slot 3");
  endtask

  // Disable with a preload done and commands queued. After the enable nothing of that survives:
  // a new command for an early sample is taken, preloads the slot as rewritten during the
  // disable and switches exactly on its start.
  task automatic directed_disable();
    bit err;
    logic [31:0] rdata;
    int slot;
    logic [31:0] new_word;
    longint start;
    dir_beats = 1'b1;
    dir_idle(20);
    dir_command(1, counter + 200000);
    dir_command(2, counter + 300000);
    dir_command(4, counter + 400000);
    dir_idle(100);
    dir_expect(p_valid && !p_tx_off && !busy_preload(cyc), 1'b1, "preload done before the disable");
    dir_expect(switcher_chain_status.queue_level == 4'd2, 1'b1, "two commands queued");

    dir_enable = 1'b0;
    dir_idle(3);
    dir_expect(s_axis_beam_tready, 1'b0, "tready while disabled");
    slot = m_map[1];
    new_word = 32'h0bad_cafe;
    dir_window(1'b1, SlotBase + slot * 'h800 + 0 * 'h20 + 0 * 4, new_word, err, rdata);
    dir_expect(err, 1'b0, "slot write while disabled");
    dir_idle(5);
    dir_expect(s_axis_beam_tready, 1'b0, "tready until the enable");

    dir_enable = 1'b1;
    dir_exec.delete();
    dir_lut_writes.delete();
    dir_late_seen = 1'b0;
    start = 200;
    dir_command(1, start);
    dir_expect(switcher_chain_status.queue_level <= 4'd1, 1'b1, "old commands gone");
    while (dir_exec.size() == 0 && cyc < sim_clocks) dir_clock();
    dir_expect(dir_exec.size() == 1, 1'b1, "one switch after the enable");
    if (dir_exec.size() > 0) begin
      dir_expect(dir_exec[0].beam == 5'd1, 1'b1, "switch of the new command");
      dir_expect(dir_exec[0].start == lbg_sample_num_t'(start), 1'b1, "switch on its start");
      dir_expect(dir_exec[0].slot == 5'(slot), 1'b1, "switch from the mapped slot");
    end
    dir_expect(dir_late_seen, 1'b0, "late flag of the new command");
    dir_expect(dir_lut_writes.size() == Entries, 1'b1, "one full preload after the enable");
    if (dir_lut_writes.size() > 0) begin
      dir_expect(dir_lut_writes[0].entry == '0 && dir_lut_writes[0].half == 1'b1 &&
                 dir_lut_writes[0].data[0].base == new_word, 1'b1,
                 "preload of the rewritten entry into half 1");
    end
    dir_idle(200);
    dir_expect(dir_exec.size() == 1, 1'b1, "no old command after the enable");
    dir_beats = 1'b0;
    dir_idle(5);
  endtask

  initial begin
    directed_mode = 1'b0;
    dir_enable = 1'b1;
    dir_beats = 1'b0;
    dir_win = '0;
    dir_adapt = '0;
    dir_cmd_valid = 1'b0;
    dir_cmd = '0;
    wait (directed_mode);
    dir_idle(4);
    directed_reserve();
    directed_disable();
    enable_hold = 2000;
    $display("tb_beam: directed cases done at clock %0d", cyc);
    directed_mode = 1'b0;
  end

  // ---------------------------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("clocks=%d", sim_clocks)) sim_clocks = 200000;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("from=%d", trace_from)) trace_from = 0;
    if (!$value$plusargs("to=%d", trace_to)) trace_to = 0;
    void'($urandom(seed));
    $display("tb_beam: seed %0d, %0d clocks, lanes %0d, beams %0d, slots %0d", seed, sim_clocks, L,
             NB, NS);

    // Model reset state
    cyc = 0;
    errors = 0;
    checks = 0;
    for (int b = 0; b < NB; b++) begin
      m_map[b]   = b;
      m_gen[b]   = 0;
      m_trial[b] = 0;
      m_pred[b]  = 0;
    end
    for (int s = 0; s < NS; s++) begin
      m_state[s] = (s < NB) ? Mapped : Free;
    end
    p_valid = 0;
    last_decision = -1000;
    pl_alive = '{0, 0};
    pl_latched = '{0, 0};
    pl_next = 0;
    a_valid = 0;
    a_half = 0;
    a_tx_off = 0;
    a_beam = 31;
    a_slot = 0;
    counter = 0;
    ev_switched = 0;
    ev_late = 0;
    ev_invalid = 0;
    ev_exec = 0;
    w_phase = WIdle;
    w_rsp_due = 0;
    a_phase = AIdle;
    a_rsp_due = 0;
    w_busy_drv = 0;
    w_gap = 0;
    a_busy_drv = 0;
    a_gap = 0;
    flow_step = 0;
    flow_entry = 0;
    slot_load_mode = 1;
    load_slot = 0;
    load_entry = 0;
    load_branch = 0;
    load_done = 0;
    last_cmd_start = 0;
    enable_hold = 0;
    quiet = 0;
    beat_percent = 90;
    cmd_percent = 10;
    adapt_quiet = 0;

    regs_chain_enable = 1'b0;
    s_axis_beam_tvalid = 1'b0;
    s_axis_beam_tdata = '0;
    cfr_act_valid = 1'b0;
    chain_store_win_req = '0;
    adapt_store_req = '0;
    adapt_store_beam_busy = '0;
    adapt_store_job_idle = 1'b1;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (cyc < sim_clocks) begin
      @(negedge clk);

      // Load every slot while disabled, then run traffic
      if (slot_load_mode && load_done && !w_busy_drv && w_phase == WIdle && !w_rsp_due) begin
        slot_load_mode = 1'b0;
        regs_chain_enable = 1'b1;
        enable_hold = 2000;
        $display("tb_beam: slots loaded at clock %0d", cyc);
        directed_mode = 1'b1;
      end

      if (!slot_load_mode) begin
        if ($urandom_range(0, 499) == 0) beat_percent = $urandom_range(40, 100);
        if ($urandom_range(0, 1999) == 0) cmd_percent = $urandom_range(2, 200);
        if ($urandom_range(0, 2999) == 0) adapt_quiet = !adapt_quiet;
        if ($urandom_range(0, 199) == 0) adapt_store_beam_busy = NB'($urandom()) & NB'($urandom());
        if ($urandom_range(0, 99) == 0) adapt_store_job_idle = ($urandom_range(0, 3) != 0);
      end
      if (directed_mode) begin
        apply_directed();
      end else begin
        drive_enable();
        drive_beats();
        drive_command();
        drive_window();
        if (!slot_load_mode) drive_adapt();
        else adapt_store_req = '0;
      end

      #1;
      if (directed_mode) sample_directed();
      if (trace && cyc > trace_from && cyc < trace_to)
        $display(
            "[%0d] wphase %0d reading %0b en %0b beat %0b sel %b lutw %0b h%0b e%0d active %0b/%0b blank %0b",
            cyc,
            w_phase,
            reading(
                cyc
            ),
            regs_chain_enable,
            cfr_act_valid,
            switcher_act_sel,
            switcher_act_lut_write.valid,
            switcher_act_lut_write.half,
            switcher_act_lut_write.entry,
            a_valid,
            a_half,
            a_tx_off
        );
      model_latch();
      model_step();
      if (directed_mode) begin
        if (cmd_accepted) dir_cmd_valid = 1'b0;
        ->dir_tick;
      end
    end

    $display("tb_beam: coverage switch %0d late %0d odd %0d txoff %0d invalid %0d full %0d",
             cov_switch, cov_late, cov_odd_switch, cov_tx_off, cov_invalid, cov_full);
    $display(
        "tb_beam: coverage maptrial %0d accept %0d rollback %0d commit@latch %0d commit@switch %0d",
        cov_maptrial, cov_accept, cov_rollback, cov_commit_at_latch, cov_commit_at_switch);
    $display(
        "tb_beam: coverage remap %0d force %0d winwrite ok %0d refused %0d adaptwrite %0d waited %0d disable-mid-preload %0d",
        cov_remap_ok, cov_force_ok, cov_window_write_ok, cov_window_write_refused,
        cov_adapt_write_ok, cov_window_waited, cov_disable_mid_preload);
    $display("tb_beam: coverage writes aimed at a locked FREE slot %0d", cov_hot_slot);
    $display("tb_beam: window writes by slot state FREE %0d TARGET %0d MAPPED %0d HELD %0d",
             cov_slot_ops_per_state[0], cov_slot_ops_per_state[1], cov_slot_ops_per_state[2],
             cov_slot_ops_per_state[3]);
    if (errors == 0 && cov_switch > 0) begin
      $display("tb_beam: PASS, %0d checks", checks);
    end else begin
      $fatal(1, "tb_beam: FAIL, %0d mismatches in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
