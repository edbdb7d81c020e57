// Formal harness of the switcher at 2 beams and 4-entry LUTs, with a store that tags its words
//
// The store is replaced by a model with the store's preload timing whose words carry the
// preload's beam and number (branch 0 I) and the entry (branch 0 Q). The other bits are zero,
// because free data makes every step of the bounded proof far slower and no property here reads
// it. Beam commands, beats, enable and the store's slot and generation are free inputs.
module lbg_beam_switch_formal
  import lbg_pkg::*;
#(
    parameter int unsigned BeamCount = 2,
    parameter int unsigned EntryCount = 4,
    parameter int unsigned QueueDepth = 2,
    parameter int unsigned SampleCountWidth = 8
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          regs_chain_enable,
    input  logic                                          s_axis_beam_tvalid,
    input  logic              [$bits(lbg_beam_cmd_t)-1:0] s_axis_beam_tdata,
    input  logic                                          cfr_act_valid,
    input  lbg_slot_id_t                                  store_slot_free,
    input  lbg_gen_t                                      store_generation_free,
    output logic                                          s_axis_beam_tready,
    output lbg_chain_status_t                             switcher_chain_status
);

  // Word k of the slot comes in clock D+4+k for a start in clock D+1
  localparam int unsigned AgeWidth = 7;
  localparam logic [AgeWidth-1:0] FirstWordAge = AgeWidth'(3);
  localparam logic [AgeWidth-1:0] LastWordAge = AgeWidth'(EntryCount + 2);
  localparam int unsigned TagWidth = 8;

  lbg_beat_sel_t                 switcher_act_sel;
  lbg_lut_write_t                switcher_act_lut_write;
  logic                          switcher_store_preload_start;
  lbg_beam_id_t                  switcher_store_preload_beam;
  logic                          switcher_store_preload_abort;
  logic                          store_switcher_preload_valid;
  lbg_slot_word_t                store_switcher_preload_word;
  lbg_slot_id_t                  store_switcher_preload_slot;
  lbg_gen_t                      store_switcher_preload_generation;
  lbg_cmd_exec_t                 switcher_capture_exec;
  logic                          switcher_chain_switched;
  logic                          switcher_chain_late;
  logic                          switcher_chain_invalid_beam;

  logic           [AgeWidth-1:0] store_age_q;
  logic           [TagWidth-1:0] store_tag_q;
  logic           [TagWidth-1:0] store_number_q;
  logic           [TagWidth-1:0] write_tag_q;
  logic                          bad_word;

  lbg_beam_switcher #(
      .BeamCount(BeamCount),
      .EntryCount(EntryCount),
      .QueueDepth(QueueDepth),
      .SampleCountWidth(SampleCountWidth)
  ) u_switcher (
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

  // Store model: preload timing, latched slot and generation, tagged words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_age_q <= '0;
      store_tag_q <= '0;
      store_number_q <= '0;
      store_switcher_preload_slot <= '0;
      store_switcher_preload_generation <= '0;
    end else if (switcher_store_preload_abort) begin
      store_age_q <= '0;
    end else if (switcher_store_preload_start) begin
      store_age_q <= AgeWidth'(1);
      store_tag_q <= {store_number_q[2:0], switcher_store_preload_beam};
      store_number_q <= store_number_q + 1'b1;
      store_switcher_preload_slot <= store_slot_free;
      store_switcher_preload_generation <= store_generation_free;
    end else if ((store_age_q != '0) && (store_age_q != LastWordAge)) begin
      store_age_q <= store_age_q + 1'b1;
    end else begin
      store_age_q <= '0;
    end
  end

  assign store_switcher_preload_valid = (store_age_q >= FirstWordAge) &&
      !switcher_store_preload_abort;

  always_comb begin
    store_switcher_preload_word = '0;
    store_switcher_preload_word[0].i = SampleWidth'(store_tag_q);
    store_switcher_preload_word[0].q = SampleWidth'(store_age_q - FirstWordAge);
  end

  // Every write carries word k of the latest preload as the base of entry k. At these sizes a
  // preload's last write comes before the next preload starts, so the latest one is the owner.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_tag_q <= '0;
    end else if (switcher_store_preload_start) begin
      write_tag_q <= {store_number_q[2:0], switcher_store_preload_beam};
    end
  end

  assign bad_word = switcher_act_lut_write.valid &&
      ((switcher_act_lut_write.data[0].base.i != SampleWidth'(write_tag_q)) ||
       (switcher_act_lut_write.data[0].base.q != SampleWidth'(switcher_act_lut_write.entry)));

`ifdef FORMAL

  // Reset at the first clock
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  f_word_of_preload :
  assert property (@(posedge clk) !rst_n || !bad_word);

  // Reach of the bounded run: a split switch on an odd start, a late switch, and the switches
  // of the second and third preloads
  c_split_switch :
  cover property (@(posedge clk) rst_n && switcher_chain_switched && !switcher_chain_late &&
      switcher_capture_exec.start[0] && (switcher_capture_exec.beam != BeamTxOff));
  c_second_beam_switch :
  cover property (@(posedge clk) rst_n && switcher_chain_switched && !switcher_chain_late &&
      switcher_chain_status.active_valid && (switcher_capture_exec.beam != BeamTxOff) &&
      (store_number_q == TagWidth'(2)));
  c_late_switch :
  cover property (@(posedge clk) rst_n && switcher_chain_switched && switcher_chain_late);
  c_third_beam_switch :
  cover property (@(posedge clk) rst_n && switcher_chain_switched && !switcher_chain_late &&
      switcher_chain_status.active_valid && (switcher_capture_exec.beam != BeamTxOff) &&
      (store_number_q == TagWidth'(3)));

`else

  word_of_preload :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_word)
  else
    $error(
        "lbg_beam_switcher: working-LUT entry %0d base %h, expected tag %h",
        switcher_act_lut_write.entry,
        switcher_act_lut_write.data[0].base,
        write_tag_q
    );

`endif

endmodule

// The switcher's schedule checker, as in simulation
bind lbg_beam_switcher lbg_beam_switch_chk #(
    .BeamCount(BeamCount),
    .EntryCount(EntryCount),
    .QueueDepth(QueueDepth),
    .SampleCountWidth(SampleCountWidth)
) u_switch_chk (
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
    .store_switcher_preload_slot      (store_switcher_preload_slot),
    .store_switcher_preload_generation(store_switcher_preload_generation),
    .switcher_capture_exec            (switcher_capture_exec),
    .switcher_chain_status            (switcher_chain_status),
    .switcher_chain_switched          (switcher_chain_switched),
    .switcher_chain_late              (switcher_chain_late),
    .switcher_chain_invalid_beam      (switcher_chain_invalid_beam),
    .pending_valid                    (pending_valid_q),
    .pending_tx_off                   (pending_tx_off_q),
    .pending_beam                     (pending_beam_q),
    .pending_start                    (pending_start_q),
    .take_beam                        (take_beam),
    .take_tx_off                      (take_tx_off),
    .drop_invalid                     (drop_invalid)
);
