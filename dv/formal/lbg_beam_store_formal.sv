// Formal harness of the beam store at 2 beams, 4 slots and 4-entry LUTs
//
// The window, the adaptation port and the preload are free inputs. The requesters keep one
// request outstanding (assumed in the store checker), and preloads start only while the chain
// is enabled and no sooner than the last word of the previous one, as the switcher guarantees.
module lbg_beam_store_formal
  import lbg_pkg::*;
#(
    parameter int unsigned BeamCount  = 2,
    parameter int unsigned SlotCount  = 4,
    parameter int unsigned EntryCount = 4
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           regs_chain_enable,
    input  lbg_win_req_t                   chain_store_win_req,
    input  lbg_store_req_t                 adapt_store_req,
    input  logic           [BeamCount-1:0] adapt_store_beam_busy,
    input  logic                           adapt_store_job_idle,
    input  logic                           switcher_store_preload_start,
    input  lbg_beam_id_t                   switcher_store_preload_beam,
    output lbg_win_rsp_t                   store_chain_win_rsp,
    output lbg_store_rsp_t                 store_adapt_rsp,
    output logic                           store_switcher_preload_valid
);

  localparam int unsigned SpacingWidth = 7;
  localparam logic [SpacingWidth-1:0] PreloadSpacing = SpacingWidth'(EntryCount + 3);

  logic                              switcher_store_preload_abort;
  lbg_slot_word_t                    store_switcher_preload_word;
  lbg_slot_id_t                      store_switcher_preload_slot;
  lbg_gen_t                          store_switcher_preload_generation;
  logic           [SpacingWidth-1:0] since_start_q;

  assign switcher_store_preload_abort = !regs_chain_enable;

  lbg_beam_store #(
      .BeamCount (BeamCount),
      .SlotCount (SlotCount),
      .EntryCount(EntryCount)
  ) u_store (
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

  // Clocks since the last preload start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start_q <= '1;
    end else if (switcher_store_preload_start) begin
      since_start_q <= SpacingWidth'(1);
    end else if (since_start_q != '1) begin
      since_start_q <= since_start_q + 1'b1;
    end
  end

`ifdef FORMAL

  // Reset at the first clock
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  f_preload_start_enabled :
  assume property (@(posedge clk) !(switcher_store_preload_start && !regs_chain_enable));
  f_preload_spacing :
  assume property (@(posedge clk) !rst_n ||
      !(switcher_store_preload_start && (since_start_q < PreloadSpacing)));

  // Reach: slot writes by the window and by the adaptation port while a preload reads
  c_window_write_in_preload :
  cover property (@(posedge clk) rst_n && u_store.win_ram_grant && u_store.ram_write &&
      u_store.ram_en && u_store.preload_data_s1_q);
  c_adapt_write_in_preload :
  cover property (@(posedge clk) rst_n && u_store.adapt_ram_grant && u_store.ram_write &&
      u_store.ram_en && u_store.preload_data_s1_q);

`endif

endmodule

// The store's checker, as in simulation
bind lbg_beam_store lbg_beam_store_chk #(
    .BeamCount   (BeamCount),
    .SlotCount   (SlotCount),
    .EntryWidth  (EntryWidth),
    .RamAddrWidth(RamAddrWidth)
) u_beam_store_chk (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .regs_chain_enable           (regs_chain_enable),
    .ram_en                      (ram_en),
    .ram_write                   (ram_write),
    .ram_addr                    (ram_addr),
    .slot_state_q                ({<<2{slot_state_q}}),
    .window_write                (win_ram_grant && (win_state_q == WinWrite)),
    .adapt_write                 (adapt_ram_grant && (adapt_state_q == AdaptWrite)),
    .slot_locked                 (slot_locked),
    .map_slot_q                  (map_slot_q),
    .pred_slot_q                 (pred_slot_q),
    .trial_q                     (trial_q),
    .chain_store_win_req         (chain_store_win_req),
    .store_chain_win_rsp         (store_chain_win_rsp),
    .win_idle                    (win_state_q == WinIdle),
    .adapt_store_req             (adapt_store_req),
    .store_adapt_rsp             (store_adapt_rsp),
    .adapt_idle                  (adapt_state_q == AdaptIdle),
    .switcher_store_preload_start(switcher_store_preload_start),
    .switcher_store_preload_beam (switcher_store_preload_beam),
    .switcher_store_preload_abort(switcher_store_preload_abort),
    .store_switcher_preload_valid(store_switcher_preload_valid),
    .store_switcher_preload_slot (store_switcher_preload_slot)
);
