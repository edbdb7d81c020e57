// Checker binds of the design modules

bind lbg_fifo lbg_fifo_chk #(
    .Depth(Depth),
    .Width(Width)
) u_fifo_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .clear   (clear),
    .push    (push),
    .full    (full),
    .pop     (pop),
    .pop_data(pop_data),
    .empty   (empty),
    .level   (level)
);

bind lbg_skid lbg_axis_chk #(
    .Width(Width)
) u_in_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .flush (clear),
    .tvalid(in_valid),
    .tready(in_ready),
    .tdata (in_data)
);

bind lbg_skid lbg_axis_chk #(
    .Width(Width)
) u_out_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .flush (clear),
    .tvalid(out_valid),
    .tready(out_ready),
    .tdata (out_data)
);

bind lbg_ram_1rw lbg_ram_chk #(
    .Depth    (Depth),
    .AddrWidth(AddrWidth)
) u_port_chk (
    .clk (clk),
    .en  (en),
    .addr(addr)
);

bind lbg_ram_1r1w lbg_ram_chk #(
    .Depth    (Depth),
    .AddrWidth(AddrWidth)
) u_write_chk (
    .clk (clk),
    .en  (write_en),
    .addr(write_addr)
);

bind lbg_ram_1r1w lbg_ram_chk #(
    .Depth    (Depth),
    .AddrWidth(AddrWidth)
) u_read_chk (
    .clk (clk),
    .en  (read_en),
    .addr(read_addr)
);

// Capture reader of the adaptation engine, whose passes must stay inside the buffers
bind lbg_adapt_reader lbg_adapt_reader_chk u_reader_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .adapt_reader_req       (adapt_reader_req),
    .reader_adapt_req_ready (reader_adapt_req_ready),
    .reader_capture_rd_req  (reader_capture_rd_req),
    .capture_reader_rd_ready(capture_reader_rd_ready)
);

// Two-read RAM, whose read ports never meet a write of the same word
bind lbg_ram_2r1w lbg_ram_2r1w_chk #(
    .AddrWidth(AddrWidth)
) u_meet_chk (
    .clk        (clk),
    .write_en   (write_en),
    .write_addr (write_addr),
    .read_a_en  (read_a_en),
    .read_a_addr(read_a_addr),
    .read_b_en  (read_b_en),
    .read_b_addr(read_b_addr)
);

bind lbg_gmp_actuator lbg_gmp_chk u_gmp_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .chain_act_clear    (chain_act_clear),
    .cfr_act_valid      (cfr_act_valid),
    .switcher_act_sel   (switcher_act_sel),
    .read_en            (read_en_s24),
    .write_en           (write_en_q),
    .act_blank_valid    (act_blank_valid),
    .act_blank_blank    (act_blank_blank),
    .act_chain_sat_count(act_chain_sat_count)
);

bind lbg_hb_interp lbg_hb_interp_chk u_hb_interp_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .chain_hb_clear(chain_hb_clear),
    .chain_hb_valid(chain_hb_valid),
    .chain_hb_data (chain_hb_data),
    .hb_cfr_valid  (hb_cfr_valid),
    .hb_cfr_data   (hb_cfr_data)
);

bind lbg_regs lbg_apb_chk u_apb_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .paddr               (paddr),
    .psel                (psel),
    .penable             (penable),
    .pwrite              (pwrite),
    .pwdata              (pwdata),
    .pstrb               (pstrb),
    .prdata              (prdata),
    .pready              (pready),
    .pslverr             (pslverr),
    .regs_chain_win_req  (regs_chain_win_req),
    .chain_regs_win_rsp  (chain_regs_win_rsp),
    .regs_capture_win_req(regs_capture_win_req),
    .capture_regs_win_rsp(capture_regs_win_rsp),
    .regs_adapt_win_req  (regs_adapt_win_req),
    .adapt_regs_win_rsp  (adapt_regs_win_rsp)
);

// Chain streams; a disable abandons the DAC beat that waits
bind lbg_chain lbg_axis_chk #(
    .Width(IqWidth)
) u_tx_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .flush (1'b0),
    .tvalid(s_axis_tx_tvalid),
    .tready(s_axis_tx_tready),
    .tdata (s_axis_tx_tdata)
);

bind lbg_chain lbg_axis_chk #(
    .Width(64)
) u_beam_cmd_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .flush (1'b0),
    .tvalid(s_axis_beam_tvalid),
    .tready(s_axis_beam_tready),
    .tdata (s_axis_beam_tdata)
);

bind lbg_chain lbg_axis_chk #(
    .Width(IqWidth * Lanes)
) u_dac_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .flush (chain_clear),
    .tvalid(m_axis_dac_tvalid),
    .tready(m_axis_dac_tready),
    .tdata (m_axis_dac_tdata)
);

// Chain stream, with the FIFO push 126 clocks after acceptance and every free push tracked
bind lbg_chain_credit lbg_chain_stream_chk #(
    .Depth        (Depth),
    .Width        (Width),
    .BeatsPerInput(BeatsPerInput),
    .Latency      (126)
) u_stream_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .chain_credit_enable(chain_credit_enable),
    .s_axis_tx_tvalid   (s_axis_tx_tvalid),
    .s_axis_tx_tready   (s_axis_tx_tready),
    .blank_fifo_valid   (blank_fifo_valid),
    .blank_fifo_data    (blank_fifo_data),
    .m_axis_dac_tvalid  (m_axis_dac_tvalid),
    .m_axis_dac_tready  (m_axis_dac_tready),
    .m_axis_dac_tdata   (m_axis_dac_tdata),
    .credit_count       (credit_count_q),
    .fifo_level         (fifo_level),
    .out_reg_valid      (out_reg_valid),
    .out_reg_spare      (!skid_in_ready),
    .track              (1'b1)
);
