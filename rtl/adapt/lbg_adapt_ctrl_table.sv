// Beam records of the adaptation control
//
// Every (chain, beam) keeps its state, predecessor, tracked generation and reference quality in
// flops, and every spare of a chain keeps a trial timer. The job machine and the background ops
// update them by strobes once their table op is answered, and window REMAP and FORCE answers of
// the beam stores are followed so that the tracked state matches the stores.
module lbg_adapt_ctrl_table
  import lbg_pkg::*;
  import lbg_adapt_pkg::*;
  import lbg_adapt_ctrl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Beam-store windows
    input lbg_win_req_t [NumChains-1:0] regs_store_win_req,
    input lbg_win_rsp_t [NumChains-1:0] store_regs_win_rsp,

    // Job record
    input  lbg_chain_id_t  job_chain,
    input  lbg_beam_id_t   job_beam,
    input  lbg_slot_id_t   job_source,
    input  lbg_log2_t      job_nmse,
    input  lbg_log2_t      job_acp,
    output lbg_beam_view_t job_view,

    // Updates of the job machine
    input logic job_open,
    input logic job_open_solving,
    input logic job_reopen_fail,
    input logic job_accept,
    input logic job_rollback,
    input logic job_drop,
    input logic job_map,
    input logic job_use,
    input logic job_use_solving,

    // Answer of the op port
    input logic     store_ctrl_rsp_ok,
    input lbg_gen_t store_ctrl_rsp_generation,

    // Background ops and timers
    input  logic             bg_rsp,
    input  lbg_bg_purpose_e  bg_purpose,
    input  lbg_chain_id_t    bg_chain,
    input  lbg_beam_id_t     bg_beam,
    input  lbg_chain_id_t    iter_chain,
    input  lbg_beam_id_t     iter_beam,
    output logic             iter_collecting,
    input  logic             trial_held     [NumChains][NumSpares],
    input  logic             trial_expired  [NumChains][NumSpares],
    output lbg_trial_timer_t trial          [NumChains][NumSpares],

    // Readback
    output lbg_beam_view_t [NumChains-1:0][NumBeams-1:0] ctrl_regs_view
);

  localparam int unsigned ChainBits = (NumChains > 1) ? $clog2(NumChains) : 1;
  localparam int unsigned BeamBits = $clog2(NumBeams);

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
  lbg_beam_state_e                  state_q     [NumChains] [ NumBeams];
  lbg_slot_id_t                     pred_q      [NumChains] [ NumBeams];
  lbg_gen_t                         gen_q       [NumChains] [ NumBeams];
  logic                             ref_valid_q [NumChains] [ NumBeams];
  lbg_log2_t                        ref_nmse_q  [NumChains] [ NumBeams];
  lbg_log2_t                        ref_acp_q   [NumChains] [ NumBeams];
  lbg_trial_timer_t                 trial_q     [NumChains] [NumSpares];

  // Window followers
  snoop_t                           snoop_q     [NumChains];
  logic             [NumChains-1:0] snoop_apply;

  logic             [ChainBits-1:0] jc;
  logic             [ BeamBits-1:0] jb;

  assign jc = ChainBits'(job_chain);
  assign jb = BeamBits'(job_beam);

  // Record of the job
  assign job_view.state = state_q[jc][jb];
  assign job_view.ref_valid = ref_valid_q[jc][jb];
  assign job_view.predecessor = pred_q[jc][jb];
  assign job_view.generation = gen_q[jc][jb];
  assign job_view.ref_nmse = ref_nmse_q[jc][jb];
  assign job_view.ref_acp = ref_acp_q[jc][jb];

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

  // Beam records and trial timers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumChains; c++) begin
        for (int b = 0; b < NumBeams; b++) begin
          state_q[c][b] <= BeamIdle;
          pred_q[c][b] <= '0;
          gen_q[c][b] <= '0;
          ref_valid_q[c][b] <= 1'b0;
          ref_nmse_q[c][b] <= '0;
          ref_acp_q[c][b] <= '0;
        end
        for (int k = 0; k < NumSpares; k++) begin
          trial_q[c][k] <= '0;
        end
      end
    end else begin
      // Timers count
      for (int c = 0; c < NumChains; c++) begin
        for (int k = 0; k < NumSpares; k++) begin
          if (trial_q[c][k].valid && !trial_held[c][k] && !trial_expired[c][k]) begin
            trial_q[c][k].count <= trial_q[c][k].count + TimerWidth'(1);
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
            state_q[c][BeamBits'(snoop_q[c].beam)] <= BeamIdle;
            pred_q[c][BeamBits'(snoop_q[c].beam)]  <= '0;
            for (int k = 0; k < NumSpares; k++) begin
              if (trial_q[c][k].beam == lbg_beam_id_t'(snoop_q[c].beam)) begin
                trial_q[c][k].valid <= 1'b0;
              end
            end
          end
        end
      end

      // Job steps
      if (job_open) begin
        state_q[jc][jb] <= job_open_solving ? BeamSolving : BeamCollecting;
      end else if (job_reopen_fail) begin
        state_q[jc][jb] <= BeamIdle;
        pred_q[jc][jb]  <= '0;
      end else if (job_accept) begin
        state_q[jc][jb] <= BeamIdle;
        pred_q[jc][jb] <= '0;
        ref_valid_q[jc][jb] <= 1'b1;
        ref_nmse_q[jc][jb] <= job_nmse;
        ref_acp_q[jc][jb] <= job_acp;
        for (int c = 0; c < NumChains; c++) begin
          for (int k = 0; k < NumSpares; k++) begin
            if (jc == ChainBits'(c) && trial_q[c][k].beam == job_beam) begin
              trial_q[c][k].valid <= 1'b0;
            end
          end
        end
      end else if (job_rollback) begin
        state_q[jc][jb] <= BeamIdle;
        pred_q[jc][jb]  <= '0;
        if (store_ctrl_rsp_ok) begin
          gen_q[jc][jb] <= store_ctrl_rsp_generation;
        end
        for (int c = 0; c < NumChains; c++) begin
          for (int k = 0; k < NumSpares; k++) begin
            if (jc == ChainBits'(c) && trial_q[c][k].beam == job_beam) begin
              trial_q[c][k].valid <= 1'b0;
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
            for (int k = 0; k < NumSpares; k++) begin
              if (!placed && !trial_q[c][k].valid) begin
                placed = 1'b1;
                trial_q[c][k].valid <= 1'b1;
                trial_q[c][k].beam  <= job_beam;
                trial_q[c][k].count <= '0;
              end
            end
          end
        end
      end

      // A used capture becomes the reference
      if (job_use) begin
        ref_valid_q[jc][jb] <= 1'b1;
        ref_nmse_q[jc][jb]  <= job_nmse;
        ref_acp_q[jc][jb]   <= job_acp;
        if (job_use_solving) begin
          state_q[jc][jb] <= BeamSolving;
        end
      end

      // Background answers
      if (bg_rsp) begin
        unique case (bg_purpose)
          BgFreeIteration, BgIterationTimeout: begin
            state_q[ChainBits'(bg_chain)][BeamBits'(bg_beam)] <= BeamIdle;
            pred_q[ChainBits'(bg_chain)][BeamBits'(bg_beam)]  <= '0;
          end
          default: begin
            state_q[ChainBits'(bg_chain)][BeamBits'(bg_beam)] <= BeamIdle;
            pred_q[ChainBits'(bg_chain)][BeamBits'(bg_beam)]  <= '0;
            if (store_ctrl_rsp_ok) begin
              gen_q[ChainBits'(bg_chain)][BeamBits'(bg_beam)] <= store_ctrl_rsp_generation;
            end
            for (int c = 0; c < NumChains; c++) begin
              for (int k = 0; k < NumSpares; k++) begin
                if (ChainBits'(bg_chain) == ChainBits'(c) && trial_q[c][k].beam == bg_beam) begin
                  trial_q[c][k].valid <= 1'b0;
                end
              end
            end
          end
        endcase
      end
    end
  end

  // Readback
  always_comb begin
    for (int c = 0; c < NumChains; c++) begin
      for (int b = 0; b < NumBeams; b++) begin
        ctrl_regs_view[c][b].state = state_q[c][b];
        ctrl_regs_view[c][b].ref_valid = ref_valid_q[c][b];
        ctrl_regs_view[c][b].predecessor = pred_q[c][b];
        ctrl_regs_view[c][b].generation = gen_q[c][b];
        ctrl_regs_view[c][b].ref_nmse = ref_nmse_q[c][b];
        ctrl_regs_view[c][b].ref_acp = ref_acp_q[c][b];
      end
    end
  end

  // Chain and beam ids past the build's records never occur
  logic unused_table;
  assign unused_table = ^{job_chain, bg_chain, iter_chain, iter_beam};

endmodule
