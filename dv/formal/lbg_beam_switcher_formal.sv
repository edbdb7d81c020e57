// Formal harness of the switcher alone, with the store's preload answer modelled from its timing
module lbg_beam_switcher_formal
  import lbg_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       regs_chain_enable,
    input logic                                       s_axis_beam_tvalid,
    input logic           [$bits(lbg_beam_cmd_t)-1:0] s_axis_beam_tdata,
    input logic                                       cfr_act_valid,
    input lbg_slot_word_t                             store_switcher_preload_word,
    input lbg_slot_id_t                               store_switcher_preload_slot,
    input lbg_gen_t                                   store_switcher_preload_generation
);

  // Word k of the slot comes in clock D+4+k for a start in clock D+1
  localparam int unsigned StoreCountWidth = 7;
  localparam logic [StoreCountWidth-1:0] FirstWordAge = 7'd3;
  localparam logic [StoreCountWidth-1:0] LastWordAge = 7'd66;

  logic                                    s_axis_beam_tready;
  lbg_beat_sel_t                           switcher_act_sel;
  lbg_lut_write_t                          switcher_act_lut_write;
  logic                                    switcher_store_preload_start;
  lbg_beam_id_t                            switcher_store_preload_beam;
  logic                                    switcher_store_preload_abort;
  logic                                    store_switcher_preload_valid;
  lbg_cmd_exec_t                           switcher_capture_exec;
  lbg_chain_status_t                       switcher_chain_status;
  logic                                    switcher_chain_switched;
  logic                                    switcher_chain_late;
  logic                                    switcher_chain_invalid_beam;

  logic              [StoreCountWidth-1:0] store_age_q;
  logic                                    started_q = 1'b0;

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

  // Store preload timing, stopped by an abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_age_q <= '0;
    end else if (switcher_store_preload_abort) begin
      store_age_q <= '0;
    end else if (switcher_store_preload_start) begin
      store_age_q <= 7'd1;
    end else if ((store_age_q != '0) && (store_age_q != LastWordAge)) begin
      store_age_q <= store_age_q + 7'd1;
    end else begin
      store_age_q <= '0;
    end
  end

  assign store_switcher_preload_valid = (store_age_q >= FirstWordAge) &&
      !switcher_store_preload_abort;

  // Reset at the first clock
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Reach of the bounded run
  c_beam_switch :
  cover property (@(posedge clk) rst_n && switcher_chain_switched && !switcher_chain_late &&
      switcher_chain_status.active_valid);

endmodule

// The switcher's one-expression invariants
bind lbg_beam_switcher lbg_beam_formal #(
    .QueueLevelWidth(QueueLevelWidth)
) u_beam_formal (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .disabled                    (disabled),
    .s_axis_beam_tready          (s_axis_beam_tready),
    .queue_level_q               (queue_level_q),
    .queue_push                  (queue_push),
    .queue_pop                   (queue_pop),
    .cfr_act_valid               (cfr_act_valid),
    .switcher_act_sel            (switcher_act_sel),
    .switcher_act_lut_write      (switcher_act_lut_write),
    .switcher_store_preload_start(switcher_store_preload_start),
    .pending_armed               (pending_armed_q),
    .write_hits_read             (),
    .read_unfilled               (),
    .preload_done                (),
    .preload_age_q               ()
);
