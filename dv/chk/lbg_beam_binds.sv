// Checker binds of the beam store and switcher
bind lbg_beam_switcher lbg_beam_chk #(
    .EntryCount     (EntryCount),
    .QueueDepth     (QueueDepth),
    .QueueLevelWidth(QueueLevelWidth)
) u_beam_chk (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .disabled                    (disabled),
    .s_axis_beam_tvalid          (s_axis_beam_tvalid),
    .s_axis_beam_tready          (s_axis_beam_tready),
    .queue_level_q               (queue_level_q),
    .queue_push                  (queue_push),
    .queue_pop                   (queue_pop),
    .cfr_act_valid               (cfr_act_valid),
    .switcher_act_sel            (switcher_act_sel),
    .switcher_act_lut_write      (switcher_act_lut_write),
    .switcher_store_preload_start(switcher_store_preload_start),
    .pending_armed               (pending_armed_q)
);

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

bind lbg_beam_switcher lbg_beam_switch_chk #(
    .BeamCount       (BeamCount),
    .EntryCount      (EntryCount),
    .QueueDepth      (QueueDepth),
    .SampleCountWidth(SampleCountWidth)
) u_beam_switch_chk (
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
