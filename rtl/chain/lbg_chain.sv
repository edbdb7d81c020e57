// One transmit chain: interpolator, two CFR stages, GMP actuator, blanking and output FIFO
//
// Admission is by credit. We accept an input beat only when the output FIFO has room for every
// beat it will produce, so the datapath behind the input register never stalls and history only
// advances on valid beats. While the chain is disabled every unit is held in clear, the FIFO is
// flushed and the switcher sits in TX off. The capture tap pairs each actuator output beat with
// its input, delayed to match, and a second record reports every beat taken by the DAC.
module lbg_chain
  import lbg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic               s_axis_tx_tvalid,
    output logic               s_axis_tx_tready,
    input  logic [IqWidth-1:0] s_axis_tx_tdata,

    input  logic        s_axis_beam_tvalid,
    output logic        s_axis_beam_tready,
    input  logic [63:0] s_axis_beam_tdata,

    output logic                     m_axis_dac_tvalid,
    input  logic                     m_axis_dac_tready,
    output logic [IqWidth*Lanes-1:0] m_axis_dac_tdata,

    input  lbg_chain_cfg_t    regs_chain_cfg,
    input  logic              regs_chain_enable,
    output lbg_chain_status_t chain_regs_status,
    output lbg_chain_event_t  chain_regs_event,
    input  lbg_win_req_t      regs_chain_win_req,
    output lbg_win_rsp_t      chain_regs_win_rsp,

    output lbg_tap_t      chain_capture_tap,
    output lbg_dac_tap_t  chain_capture_dac,
    output lbg_cmd_exec_t chain_capture_exec,

    input  lbg_store_req_t                adapt_store_req,
    output lbg_store_rsp_t                store_adapt_rsp,
    input  logic           [NumBeams-1:0] adapt_store_beam_busy,
    input  logic                          adapt_store_job_idle
);

  // Window decode inside the chain's 4 KiB register block
  localparam logic [1:0] StoreBlockSel = 2'b01;
  localparam logic [2:0] CfrBlockSel = 3'b100;

  // Clocks from a beat on cfr_act_valid to the same beat on act_blank_valid
  localparam int unsigned ActuatorLatency = 36;

  // Sample counters of the tap and the DAC record, split with a precomputed carry
  localparam int unsigned SampleLowWidth = SampleNumWidth / 2;
  localparam int unsigned SampleHighWidth = SampleNumWidth - SampleLowWidth;
  localparam int unsigned LaneBits = (Lanes > 1) ? $clog2(Lanes) : 0;
  localparam logic [SampleLowWidth-1:0] LaneStep = SampleLowWidth'(Lanes);

  logic                                       chain_enable_q;
  logic                                       chain_clear;

  logic                                       in_accept;

  logic                                       chain_hb_valid_q;
  lbg_iq_t                                    chain_hb_data_q;

  logic                                       hb_cfr_valid;
  lbg_beat_t                                  hb_cfr_data;
  logic                                       cfr_act_valid;
  lbg_beat_t                                  cfr_act_data;

  lbg_beat_sel_t                              switcher_act_sel;
  lbg_lut_write_t                             switcher_act_lut_write;
  lbg_cmd_exec_t                              switcher_capture_exec;

  logic                                       act_blank_valid;
  lbg_beat_t                                  act_blank_data;
  logic            [          Lanes-1:0]      act_blank_blank;
  logic            [                1:0]      act_chain_sat_count;

  logic                                       blank_fifo_valid_q;
  lbg_beat_t                                  blank_fifo_data_q;

  logic                                       dac_handshake;

  logic                                       switcher_store_preload_start;
  lbg_beam_id_t                               switcher_store_preload_beam;
  logic                                       switcher_store_preload_abort;
  logic                                       store_switcher_preload_valid;
  lbg_slot_word_t                             store_switcher_preload_word;
  lbg_slot_id_t                               store_switcher_preload_slot;
  lbg_gen_t                                   store_switcher_preload_generation;

  lbg_win_req_t                               chain_store_win_req;
  lbg_win_rsp_t                               store_chain_win_rsp;
  lbg_win_req_t                               chain_cfr_win_req;
  lbg_win_rsp_t                               cfr_chain_win_rsp;
  logic                                       win_hole_valid_q;
  logic                                       win_is_store;
  logic                                       win_is_cfr;

  logic            [ActuatorLatency-1:0]      x_delay_valid_q;
  lbg_beat_t                                  x_delay_q                         [ActuatorLatency];
  logic                                       tap_take;
  logic            [ SampleLowWidth-1:0]      tap_low_q;
  logic            [SampleHighWidth-1:0]      tap_high_q;
  logic                                       tap_valid_q;
  lbg_tap_t                                   tap_q;
  logic            [ SampleLowWidth-1:0]      dac_low_q;
  logic            [SampleHighWidth-1:0]      dac_high_q;
  logic                                       dac_valid_q;
  lbg_sample_num_t                            dac_number_q;
  logic                                       exec_valid_q;
  lbg_cmd_exec_t                              exec_q;

  // The capture fields of the configuration are used by the shared engine
  logic                                       unused_cfg;

  logic            [      CfrStages-1:0][1:0] cfr_chain_drop_count;
  logic                                       switcher_chain_switched;
  logic                                       switcher_chain_late;
  logic                                       switcher_chain_invalid;

  // Enable and clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_enable_q <= 1'b0;
    end else begin
      chain_enable_q <= regs_chain_enable;
    end
  end

  assign chain_clear = !chain_enable_q;

  // Handshakes of the credit gate and output queue
  assign in_accept = s_axis_tx_tvalid && s_axis_tx_tready;
  assign dac_handshake = m_axis_dac_tvalid && m_axis_dac_tready;

  // Input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_hb_valid_q <= 1'b0;
    end else begin
      chain_hb_valid_q <= in_accept && regs_chain_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (in_accept) begin
      chain_hb_data_q <= s_axis_tx_tdata;
    end
  end

  // Half-band interpolator
  lbg_hb_interp u_hb_interp (
      .clk           (clk),
      .rst_n         (rst_n),
      .chain_hb_clear(chain_clear),
      .chain_hb_valid(chain_hb_valid_q),
      .chain_hb_data (chain_hb_data_q),
      .hb_cfr_valid  (hb_cfr_valid),
      .hb_cfr_data   (hb_cfr_data)
  );

  // Crest-factor reduction
  lbg_cfr u_cfr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .chain_cfr_clear     (chain_clear),
      .hb_cfr_valid        (hb_cfr_valid),
      .hb_cfr_data         (hb_cfr_data),
      .cfr_act_valid       (cfr_act_valid),
      .cfr_act_data        (cfr_act_data),
      .regs_cfr_enable     (regs_chain_cfg.cfr_enable),
      .regs_cfr_threshold  (regs_chain_cfg.cfr_threshold),
      .chain_cfr_win_req   (chain_cfr_win_req),
      .cfr_chain_win_rsp   (cfr_chain_win_rsp),
      .cfr_chain_drop_count(cfr_chain_drop_count)
  );

  // GMP actuator
  lbg_gmp_actuator u_actuator (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .chain_act_clear       (chain_clear),
      .cfr_act_valid         (cfr_act_valid),
      .cfr_act_data          (cfr_act_data),
      .switcher_act_sel      (switcher_act_sel),
      .switcher_act_lut_write(switcher_act_lut_write),
      .regs_act_x_delay      (regs_chain_cfg.gmp_x_delay),
      .regs_act_mag_delay    (regs_chain_cfg.gmp_mag_delay),
      .regs_act_bypass       (regs_chain_cfg.dpd_bypass),
      .act_blank_valid       (act_blank_valid),
      .act_blank_data        (act_blank_data),
      .act_blank_blank       (act_blank_blank),
      .act_chain_sat_count   (act_chain_sat_count)
  );

  // Beam switcher and coefficient store
  lbg_beam_switcher u_switcher (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .regs_chain_enable                (chain_enable_q),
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
      .switcher_chain_status            (chain_regs_status),
      .switcher_chain_switched          (switcher_chain_switched),
      .switcher_chain_late              (switcher_chain_late),
      .switcher_chain_invalid_beam      (switcher_chain_invalid)
  );

  lbg_beam_store u_store (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .regs_chain_enable                (chain_enable_q),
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

  // Blanking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blank_fifo_valid_q <= 1'b0;
    end else begin
      blank_fifo_valid_q <= act_blank_valid && !chain_clear;
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_blank
    always_ff @(posedge clk) begin
      if (act_blank_valid) begin
        blank_fifo_data_q[lane] <= act_blank_blank[lane] ? '0 : act_blank_data[lane];
      end
    end
  end

  // Credit admission, output FIFO and output register
  lbg_chain_credit #(
      .Depth        (OutFifoDepth),
      .Width        (IqWidth * Lanes),
      .BeatsPerInput(OutBeatsPerInput)
  ) u_credit (
      .clk                (clk),
      .rst_n              (rst_n),
      .chain_credit_enable(chain_enable_q),
      .s_axis_tx_tvalid   (s_axis_tx_tvalid),
      .s_axis_tx_tready   (s_axis_tx_tready),
      .blank_fifo_valid   (blank_fifo_valid_q),
      .blank_fifo_data    (blank_fifo_data_q),
      .m_axis_dac_tvalid  (m_axis_dac_tvalid),
      .m_axis_dac_tready  (m_axis_dac_tready),
      .m_axis_dac_tdata   (m_axis_dac_tdata)
  );

  assign unused_cfg = ^{regs_chain_cfg.capture_settle, regs_chain_cfg.capture_delay};

  // Window decode
  assign win_is_store = regs_chain_win_req.addr[18]
                        || (regs_chain_win_req.addr[11:10] == StoreBlockSel);
  assign win_is_cfr   = !regs_chain_win_req.addr[18]
                        && (regs_chain_win_req.addr[11:9] == CfrBlockSel);

  always_comb begin
    chain_store_win_req       = regs_chain_win_req;
    chain_store_win_req.valid = regs_chain_win_req.valid && win_is_store;
    chain_cfr_win_req         = regs_chain_win_req;
    chain_cfr_win_req.valid   = regs_chain_win_req.valid && win_is_cfr;
  end

  // Holes in the chain's block answer with an error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_hole_valid_q <= 1'b0;
    end else begin
      win_hole_valid_q <= regs_chain_win_req.valid && !win_is_store && !win_is_cfr;
    end
  end

  always_comb begin
    chain_regs_win_rsp = '0;
    chain_regs_win_rsp.valid = store_chain_win_rsp.valid || cfr_chain_win_rsp.valid
                               || win_hole_valid_q;
    chain_regs_win_rsp.err   = (store_chain_win_rsp.valid && store_chain_win_rsp.err)
                               || (cfr_chain_win_rsp.valid && cfr_chain_win_rsp.err)
                               || win_hole_valid_q;
    chain_regs_win_rsp.rdata = (store_chain_win_rsp.valid ? store_chain_win_rsp.rdata : '0)
                               | (cfr_chain_win_rsp.valid ? cfr_chain_win_rsp.rdata : '0);
  end

  // Events
  always_comb begin
    chain_regs_event                = '0;
    chain_regs_event.switched       = switcher_chain_switched;
    chain_regs_event.late           = switcher_chain_late;
    chain_regs_event.invalid_beam   = switcher_chain_invalid;
    chain_regs_event.cfr_drop_count = cfr_chain_drop_count;
    chain_regs_event.dpd_sat_count  = act_chain_sat_count;
  end

  // Actuator input delayed to meet its output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_delay_valid_q <= '0;
    end else if (chain_clear) begin
      x_delay_valid_q <= '0;
    end else begin
      x_delay_valid_q <= {x_delay_valid_q[ActuatorLatency-2:0], cfr_act_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (cfr_act_valid) begin
      x_delay_q[0] <= cfr_act_data;
    end
    for (int k = 1; k < ActuatorLatency; k++) begin
      if (x_delay_valid_q[k-1]) begin
        x_delay_q[k] <= x_delay_q[k-1];
      end
    end
  end

  // Tap sample number. Beats are numbered from zero after the enable at the actuator output as
  // the switcher numbers them at its input, because the actuator drops every beat in flight at
  // a clear.
  assign tap_take = act_blank_valid && !chain_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_low_q  <= '0;
      tap_high_q <= '0;
    end else if (chain_clear) begin
      tap_low_q  <= '0;
      tap_high_q <= '0;
    end else if (tap_take) begin
      tap_low_q <= tap_low_q + LaneStep;
      if (&tap_low_q[SampleLowWidth-1:LaneBits]) begin
        tap_high_q <= tap_high_q + 1'b1;
      end
    end
  end

  // DAC handshake number, counted the same way at the output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dac_low_q  <= '0;
      dac_high_q <= '0;
    end else if (chain_clear) begin
      dac_low_q  <= '0;
      dac_high_q <= '0;
    end else if (dac_handshake) begin
      dac_low_q <= dac_low_q + LaneStep;
      if (&dac_low_q[SampleLowWidth-1:LaneBits]) begin
        dac_high_q <= dac_high_q + 1'b1;
      end
    end
  end

  // Capture records, registered toward the shared engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid_q  <= 1'b0;
      dac_valid_q  <= 1'b0;
      exec_valid_q <= 1'b0;
    end else begin
      tap_valid_q  <= tap_take;
      dac_valid_q  <= dac_handshake;
      exec_valid_q <= switcher_capture_exec.valid && !chain_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (act_blank_valid) begin
      tap_q <= '{
          valid: 1'b1,
          number: {tap_high_q, tap_low_q},
          u: act_blank_data,
          x: x_delay_q[ActuatorLatency-1]
      };
    end
    if (dac_handshake) begin
      dac_number_q <= {dac_high_q, dac_low_q};
    end
    if (switcher_capture_exec.valid) begin
      exec_q <= switcher_capture_exec;
    end
  end

  always_comb begin
    chain_capture_tap        = tap_q;
    chain_capture_tap.valid  = tap_valid_q;
    chain_capture_dac.valid  = dac_valid_q;
    chain_capture_dac.number = dac_number_q;
    chain_capture_exec       = exec_q;
    chain_capture_exec.valid = exec_valid_q;
  end

endmodule
