// Beam records of the adaptation control
//
// Every (chain, beam) keeps its state, predecessor, tracked generation, trial record index and
// one reference valid bit per coupler port in flops, and every spare of a chain keeps a trial
// record with its timer, count and sums. The reference figures sit in a single-port RAM that
// the register window reads first, then the job's write and the job's read. The job machine and
// the background ops update the records by strobes once their table op is answered, and window
// REMAP and FORCE answers of the beam stores are followed so that the tracked state matches the
// stores.
module lbg_adapt_ctrl_table
  import lbg_pkg::*;
  import lbg_adapt_pkg::*;
  import lbg_adapt_ctrl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Settings
    input logic                     regs_ctrl_enable,
    input logic [    NumChains-1:0] regs_ctrl_chain_enable,
    input logic [CapturesWidth-1:0] regs_ctrl_trial_captures,
    input logic                     cleanup,

    // Beam-store windows
    input lbg_win_req_t [NumChains-1:0] regs_store_win_req,
    input lbg_win_rsp_t [NumChains-1:0] store_regs_win_rsp,

    // Job record
    input  lbg_chain_id_t                    job_chain,
    input  lbg_beam_id_t                     job_beam,
    input  logic             [PortWidth-1:0] job_port,
    input  lbg_slot_id_t                     job_source,
    input  lbg_ref_figures_t                 job_figures,
    output lbg_beam_view_t                   job_view,
    output lbg_trial_rec_t                   job_trial,

    // Updates of the job machine
    input logic                            job_open,
    input logic                            job_reopen_fail,
    input logic                            job_accept,
    input logic                            job_rollback,
    input logic                            job_drop,
    input logic                            job_map,
    input logic                            job_use,
    input logic                            job_use_solving,
    input logic                            job_judge,
    input logic signed [TrialSumWidth-1:0] job_judge_nmse_sum,
    input logic signed [TrialSumWidth-1:0] job_judge_acp_sum,

    // Reference of the job's port for a trial capture
    input  logic             job_ref_read,
    output lbg_ref_figures_t job_ref,

    // Answer of the op port
    input logic     store_ctrl_rsp_ok,
    input lbg_gen_t store_ctrl_rsp_generation,

    // Background ops and timers
    input  logic            bg_rsp,
    input  lbg_bg_purpose_e bg_purpose,
    input  lbg_chain_id_t   bg_chain,
    input  lbg_beam_id_t    bg_beam,
    input  lbg_chain_id_t   iter_chain,
    input  lbg_beam_id_t    iter_beam,
    output logic            iter_collecting,
    input  logic            trial_held     [NumChains][NumSpares],
    input  logic            trial_expired  [NumChains][NumSpares],
    output lbg_trial_rec_t  trial          [NumChains][NumSpares],

    // Readback
    input  logic                                                regs_ref_read,
    input  logic             [RefIndexWidth-1:0]                regs_ref_index,
    output lbg_ref_figures_t                                    ref_regs_figures,
    output lbg_beam_view_t   [    NumChains-1:0][ NumBeams-1:0] ctrl_regs_view,
    output lbg_trial_rec_t   [    NumChains-1:0][NumSpares-1:0] ctrl_regs_trial
);

  localparam int unsigned ChainBits = (NumChains > 1) ? $clog2(NumChains) : 1;
  localparam int unsigned BeamBits = $clog2(NumBeams);
  localparam int unsigned RecordBits = $clog2(NumSpares);

  // Store registers followed through the window, offsets inside a chain's 4 KiB block
  localparam logic [11:0] RemapOffset = 12'h500;
  localparam logic [11:0] ForceOffset = 12'h504;
  localparam int unsigned SlotWindowBit = 18;
  localparam int unsigned ForceAcceptBit = 8;

  typedef struct packed {
    logic       valid;
    logic       force_op;
    logic [4:0] beam;
    logic       accept;
  } snoop_t;

  // Per (chain, beam) records
  lbg_beam_state_e                      state_q         [NumChains] [ NumBeams];
  lbg_slot_id_t                         pred_q          [NumChains] [ NumBeams];
  lbg_gen_t                             gen_q           [NumChains] [ NumBeams];
  logic             [   RecordBits-1:0] record_q        [NumChains] [ NumBeams];
  logic             [PortsPerChain-1:0] ref_valid_q     [NumChains] [ NumBeams];
  lbg_trial_rec_t                       trial_q         [NumChains] [NumSpares];

  // Window followers
  snoop_t                               snoop_q         [NumChains];
  logic             [    NumChains-1:0] snoop_apply;

  // Reference RAM
  logic                                 write_pending_q;
  logic             [RefIndexWidth-1:0] write_index_q;
  lbg_ref_figures_t                     write_figures_q;
  logic                                 read_pending_q;
  logic                                 read_done_q;
  logic                                 bypass_q;
  logic                                 do_write;
  logic                                 do_read;
  logic                                 ram_en;
  logic                                 ram_write;
  logic             [RefIndexWidth-1:0] ram_addr;
  lbg_ref_figures_t                     ram_rdata;
  lbg_ref_figures_t                     job_ref_q;
  logic             [RefIndexWidth-1:0] job_index;

  logic             [    ChainBits-1:0] jc;
  logic             [     BeamBits-1:0] jb;
  logic             [   RecordBits-1:0] jt;
  logic             [    ChainBits-1:0] bc;
  logic             [     BeamBits-1:0] bb;

  assign jc = ChainBits'(job_chain);
  assign jb = BeamBits'(job_beam);
  assign jt = record_q[jc][jb];
  assign bc = ChainBits'(bg_chain);
  assign bb = BeamBits'(bg_beam);

  // Record of the job
  assign job_view = ctrl_regs_view[jc][jb];
  assign job_trial = trial_q[jc][jt];

  assign iter_collecting = state_q[ChainBits'(iter_chain)][BeamBits'(iter_beam)] == BeamCollecting;
  assign trial = trial_q;

  // Window followers: REMAP and FORCE requests are kept until their answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumChains; c++) begin
        snoop_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NumChains; c++) begin
        if (regs_store_win_req[c].valid) begin
          snoop_q[c].valid <= regs_store_win_req[c].write
              && !regs_store_win_req[c].addr[SlotWindowBit]
              && (regs_store_win_req[c].addr[11:0] == RemapOffset
                  || regs_store_win_req[c].addr[11:0] == ForceOffset);
          snoop_q[c].force_op <= regs_store_win_req[c].addr[11:0] == ForceOffset;
          snoop_q[c].beam <= regs_store_win_req[c].wdata[4:0];
          snoop_q[c].accept <= regs_store_win_req[c].wdata[ForceAcceptBit];
        end else if (store_regs_win_rsp[c].valid) begin
          snoop_q[c].valid <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumChains; c++) begin
      snoop_apply[c] = snoop_q[c].valid && store_regs_win_rsp[c].valid
          && !store_regs_win_rsp[c].err && 32'(snoop_q[c].beam) < NumBeams;
    end
  end

  // Beam records and trial records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumChains; c++) begin
        for (int b = 0; b < NumBeams; b++) begin
          state_q[c][b] <= BeamIdle;
          pred_q[c][b] <= '0;
          gen_q[c][b] <= '0;
          record_q[c][b] <= '0;
        end
        for (int t = 0; t < NumSpares; t++) begin
          trial_q[c][t] <= '0;
        end
      end
    end else begin
      // Timers count
      for (int c = 0; c < NumChains; c++) begin
        for (int t = 0; t < NumSpares; t++) begin
          if (trial_q[c][t].valid && !trial_held[c][t] && !trial_expired[c][t]) begin
            trial_q[c][t].count <= trial_q[c][t].count + TimerWidth'(1);
          end
        end
      end

      // Window REMAP and FORCE
      for (int c = 0; c < NumChains; c++) begin
        if (snoop_apply[c]) begin
          if (!snoop_q[c].force_op || !snoop_q[c].accept) begin
            gen_q[c][BeamBits'(snoop_q[c].beam)] <= gen_q[c][BeamBits'(snoop_q[c].beam)] + 1'b1;
          end
          if (snoop_q[c].force_op) begin
            state_q[c][BeamBits'(snoop_q[c].beam)]  <= BeamIdle;
            pred_q[c][BeamBits'(snoop_q[c].beam)]   <= '0;
            record_q[c][BeamBits'(snoop_q[c].beam)] <= '0;
            for (int t = 0; t < NumSpares; t++) begin
              if (trial_q[c][t].valid && trial_q[c][t].beam == lbg_beam_id_t'(snoop_q[c].beam)) begin
                trial_q[c][t] <= '0;
              end
            end
          end
        end
      end

      // Job steps
      if (job_open) begin
        state_q[jc][jb] <= BeamCollecting;
      end else if (job_reopen_fail) begin
        state_q[jc][jb] <= BeamIdle;
        pred_q[jc][jb]  <= '0;
      end else if (job_accept || job_rollback) begin
        state_q[jc][jb]  <= BeamIdle;
        pred_q[jc][jb]   <= '0;
        record_q[jc][jb] <= '0;
        if (job_rollback && store_ctrl_rsp_ok) begin
          gen_q[jc][jb] <= store_ctrl_rsp_generation;
        end
        for (int c = 0; c < NumChains; c++) begin
          for (int t = 0; t < NumSpares; t++) begin
            if (jc == ChainBits'(c) && trial_q[c][t].valid && trial_q[c][t].beam == job_beam) begin
              trial_q[c][t] <= '0;
            end
          end
        end
      end else if (job_drop) begin
        state_q[jc][jb] <= BeamIdle;
        pred_q[jc][jb]  <= '0;
      end else if (job_map) begin
        state_q[jc][jb] <= BeamTrial;
        pred_q[jc][jb]  <= job_source;
        gen_q[jc][jb]   <= store_ctrl_rsp_generation;
        for (int c = 0; c < NumChains; c++) begin
          if (jc == ChainBits'(c)) begin : alloc
            logic placed;
            placed = 1'b0;
            for (int t = 0; t < NumSpares; t++) begin
              if (!placed && !trial_q[c][t].valid) begin
                placed = 1'b1;
                trial_q[c][t] <= '{
                    valid: 1'b1,
                    beam: job_beam,
                    count: '0,
                    captures: regs_ctrl_trial_captures,
                    judged: '0,
                    nmse_sum: '0,
                    acp_sum: '0
                };
                record_q[jc][jb] <= RecordBits'(t);
              end
            end
          end
        end
      end

      // A judged trial capture is counted with its sums
      for (int c = 0; c < NumChains; c++) begin
        for (int t = 0; t < NumSpares; t++) begin
          if (job_judge && jc == ChainBits'(c) && jt == RecordBits'(t)) begin
            trial_q[c][t].judged   <= trial_q[c][t].judged + CapturesWidth'(1);
            trial_q[c][t].nmse_sum <= job_judge_nmse_sum;
            trial_q[c][t].acp_sum  <= job_judge_acp_sum;
          end
        end
      end

      // A used capture completes the iteration
      if (job_use && job_use_solving) begin
        state_q[jc][jb] <= BeamSolving;
      end

      // Background answers
      if (bg_rsp) begin
        state_q[bc][bb] <= BeamIdle;
        pred_q[bc][bb]  <= '0;
        if (bg_purpose == BgRollbackTrial || bg_purpose == BgTrialTimeout) begin
          record_q[bc][bb] <= '0;
          if (store_ctrl_rsp_ok) begin
            gen_q[bc][bb] <= store_ctrl_rsp_generation;
          end
          for (int c = 0; c < NumChains; c++) begin
            for (int t = 0; t < NumSpares; t++) begin
              if (bc == ChainBits'(c) && trial_q[c][t].valid && trial_q[c][t].beam == bg_beam) begin
                trial_q[c][t] <= '0;
              end
            end
          end
        end
      end
    end
  end

  // Reference valid bits: cleared at iteration open, abort, loop and chain disable, and set by
  // every used capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumChains; c++) begin
        for (int b = 0; b < NumBeams; b++) begin
          ref_valid_q[c][b] <= '0;
        end
      end
    end else begin
      for (int c = 0; c < NumChains; c++) begin
        for (int b = 0; b < NumBeams; b++) begin
          if (!regs_ctrl_enable || cleanup || !regs_ctrl_chain_enable[c]) begin
            ref_valid_q[c][b] <= '0;
          end else if (job_open && jc == ChainBits'(c) && jb == BeamBits'(b)) begin
            ref_valid_q[c][b] <= '0;
          end else if (job_use && jc == ChainBits'(c) && jb == BeamBits'(b)) begin
            ref_valid_q[c][b][job_port] <= 1'b1;
          end
        end
      end
    end
  end

  // Reference RAM: the window read has the port in its request clock, then the job's write, then
  // the job's read. Window requests are at least two clocks apart, so a waiting op goes out in
  // the next clock.
  assign job_index = RefIndexWidth'((32'(job_chain) * NumBeams + 32'(job_beam)) * PortsPerChain
      + 32'(job_port));
  assign do_write = write_pending_q && !regs_ref_read;
  assign do_read = read_pending_q && !write_pending_q && !regs_ref_read;
  assign ram_en = regs_ref_read || do_write || do_read;
  assign ram_write = !regs_ref_read && do_write;
  assign ram_addr = regs_ref_read ? regs_ref_index : do_write ? write_index_q : job_index;

  lbg_ram_1rw #(
      .Depth(RefEntries),
      .Width($bits(lbg_ref_figures_t))
  ) u_refs (
      .clk  (clk),
      .en   (ram_en),
      .write(ram_write),
      .addr (ram_addr),
      .wdata(write_figures_q),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pending_q <= 1'b0;
      read_pending_q <= 1'b0;
      read_done_q <= 1'b0;
      bypass_q <= 1'b0;
    end else begin
      if (job_use) begin
        write_pending_q <= 1'b1;
      end else if (do_write) begin
        write_pending_q <= 1'b0;
      end
      if (job_ref_read) begin
        read_pending_q <= 1'b1;
      end else if (do_read) begin
        read_pending_q <= 1'b0;
      end
      read_done_q <= do_read;
      bypass_q <= regs_ref_read && write_pending_q && regs_ref_index == write_index_q;
    end
  end

  always_ff @(posedge clk) begin
    if (job_use) begin
      write_index_q   <= job_index;
      write_figures_q <= job_figures;
    end
    if (read_done_q) begin
      job_ref_q <= ram_rdata;
    end
  end

  // A window read that meets a waiting write returns the figures being written
  assign ref_regs_figures = bypass_q ? write_figures_q : ram_rdata;
  assign job_ref = job_ref_q;

  // Readback
  always_comb begin
    for (int c = 0; c < NumChains; c++) begin
      for (int b = 0; b < NumBeams; b++) begin
        ctrl_regs_view[c][b].state = state_q[c][b];
        ctrl_regs_view[c][b].ref_valid = ref_valid_q[c][b];
        ctrl_regs_view[c][b].predecessor = pred_q[c][b];
        ctrl_regs_view[c][b].generation = gen_q[c][b];
        ctrl_regs_view[c][b].trial_record = (state_q[c][b] == BeamTrial) ? record_q[c][b] : '0;
        ctrl_regs_view[c][b].trial_judged = (state_q[c][b] == BeamTrial)
            ? trial_q[c][record_q[c][b]].judged : '0;
      end
      for (int t = 0; t < NumSpares; t++) begin
        ctrl_regs_trial[c][t] = trial_q[c][t];
      end
    end
  end

  // Chain and beam ids past the build's records never occur
  logic unused_table;
  assign unused_table = ^{job_chain, bg_chain, iter_chain, iter_beam};

endmodule
