// Two CFR stages in series and the window onto the chain's sixteen pulse copies.
// A pulse access reads copy 0 of stage 0 and merges the other tap of the word, because the
// RAM words hold two taps and have no write mask, and a write then goes to every copy. An
// access waits until beats accepted with CFR enabled can no longer read the pulse.
module lbg_cfr
  import lbg_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          chain_cfr_clear,
    input  logic                                          hb_cfr_valid,
    input  lbg_beat_t                                     hb_cfr_data,
    output logic                                          cfr_act_valid,
    output lbg_beat_t                                     cfr_act_data,
    input  logic         [CfrStages-1:0]                  regs_cfr_enable,
    input  logic         [CfrStages-1:0][SampleWidth-1:0] regs_cfr_threshold,
    input  lbg_win_req_t                                  chain_cfr_win_req,
    output lbg_win_rsp_t                                  cfr_chain_win_rsp,
    output logic         [CfrStages-1:0][            1:0] cfr_chain_drop_count
);

  localparam int unsigned PulseWords = 64;
  localparam int unsigned PulseWordWidth = 2 * IqWidth;
  localparam int unsigned PulseAddrWidth = $clog2(PulseWords);
  localparam int unsigned TapAddrWidth = PulseAddrWidth + 1;
  localparam int unsigned TapAddrLsb = 2;
  localparam logic [TapAddrWidth-1:0] MissingTap = TapAddrWidth'(PulseTaps);
  localparam logic [PulseAddrWidth-1:0] LastWord = PulseAddrWidth'(PulseWords - 1);
  localparam int unsigned QuietClocks = 32;
  localparam int unsigned QuietWidth = $clog2(QuietClocks + 1);

  // Stages in series
  logic      [       CfrStages:0]                     stage_valid;
  lbg_beat_t [       CfrStages:0]                     stage_data;
  logic      [     CfrStages-1:0][PulseWordWidth-1:0] stage_read_data;
  logic                                               pulse_write_en_q;
  logic      [PulseAddrWidth-1:0]                     pulse_write_addr_q;
  logic      [PulseWordWidth-1:0]                     pulse_write_data_q;
  logic                                               pulse_read_en;
  logic      [PulseAddrWidth-1:0]                     pulse_read_addr;
  logic                                               unused_stage_read_data;

  assign stage_valid[0] = hb_cfr_valid;
  assign stage_data[0]  = hb_cfr_data;

  for (genvar s = 0; s < CfrStages; s++) begin : g_stage
    lbg_cfr_stage u_stage (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .cfr_stage_clear           (chain_cfr_clear),
        .cfr_stage_release         (pulse_write_en_q),
        .cfr_stage_valid           (stage_valid[s]),
        .cfr_stage_data            (stage_data[s]),
        .cfr_stage_enable          (regs_cfr_enable[s]),
        .cfr_stage_threshold       (regs_cfr_threshold[s]),
        .stage_cfr_valid           (stage_valid[s+1]),
        .stage_cfr_data            (stage_data[s+1]),
        .stage_cfr_drop_count      (cfr_chain_drop_count[s]),
        .cfr_stage_pulse_write_en  (pulse_write_en_q),
        .cfr_stage_pulse_write_addr(pulse_write_addr_q),
        .cfr_stage_pulse_write_data(pulse_write_data_q),
        .cfr_stage_pulse_read_en   ((s == 0) && pulse_read_en),
        .cfr_stage_pulse_read_addr (pulse_read_addr),
        .stage_cfr_pulse_read_data (stage_read_data[s])
    );
  end

  assign cfr_act_valid = stage_valid[CfrStages];
  assign cfr_act_data = stage_data[CfrStages];
  assign unused_stage_read_data = ^stage_read_data[CfrStages-1:1];

  // Clocks since an enable was last set, saturating
  logic [QuietWidth-1:0] quiet_q;
  logic                  any_enable;
  logic                  quiet;

  assign any_enable = (regs_cfr_enable != '0);
  assign quiet = (quiet_q == QuietWidth'(QuietClocks));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= QuietWidth'(QuietClocks);
    end else if (any_enable) begin
      quiet_q <= '0;
    end else if (!quiet) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // Window sequencer
  typedef enum logic [2:0] {
    WinIdle,
    WinQuiet,
    WinRead,
    WinCapture,
    WinFinish
  } win_state_e;

  win_state_e                        win_state_q;
  logic                              win_write_q;
  logic         [  TapAddrWidth-1:0] win_tap_q;
  lbg_iq_t                           win_wdata_q;
  lbg_iq_t      [               1:0] win_word_q;
  lbg_win_rsp_t                      win_rsp_q;
  lbg_iq_t      [               1:0] merged_word;
  logic         [PulseAddrWidth-1:0] win_word_addr;
  logic                              win_tap_odd;

  assign win_word_addr = win_tap_q[TapAddrWidth-1:1];
  assign win_tap_odd   = win_tap_q[0];

  always_comb begin
    merged_word = win_word_q;
    merged_word[win_tap_odd] = win_wdata_q;
    if (win_word_addr == LastWord) begin
      merged_word[1] = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_state_q <= WinIdle;
      win_rsp_q   <= '0;
      win_write_q <= 1'b0;
      win_tap_q   <= '0;
      win_wdata_q <= '0;
    end else begin
      win_rsp_q <= '0;
      unique case (win_state_q)
        WinIdle: begin
          if (chain_cfr_win_req.valid) begin
            win_write_q <= chain_cfr_win_req.write;
            win_tap_q   <= chain_cfr_win_req.addr[TapAddrLsb+:TapAddrWidth];
            win_wdata_q <= chain_cfr_win_req.wdata;
            if (any_enable) begin
              win_rsp_q <= '{valid: 1'b1, err: 1'b1, rdata: '0};
            end else begin
              win_state_q <= WinQuiet;
            end
          end
        end
        WinQuiet: begin
          if (any_enable) begin
            win_rsp_q   <= '{valid: 1'b1, err: 1'b1, rdata: '0};
            win_state_q <= WinIdle;
          end else if (quiet) begin
            if (win_tap_q == MissingTap) begin
              win_rsp_q   <= '{valid: 1'b1, err: 1'b0, rdata: '0};
              win_state_q <= WinIdle;
            end else begin
              win_state_q <= WinRead;
            end
          end
        end
        WinRead: begin
          win_state_q <= WinCapture;
        end
        WinCapture: begin
          win_state_q <= WinFinish;
        end
        WinFinish: begin
          win_rsp_q <= '{
              valid: 1'b1,
              err: 1'b0,
              rdata: win_write_q ? '0 : win_word_q[win_tap_odd]
          };
          win_state_q <= WinIdle;
        end
        default: begin
          win_state_q <= WinIdle;
        end
      endcase
    end
  end

  // Word of copy 0, registered before the merge
  assign pulse_read_en   = (win_state_q == WinRead);
  assign pulse_read_addr = win_word_addr;

  always_ff @(posedge clk) begin
    if (win_state_q == WinCapture) begin
      win_word_q <= stage_read_data[0];
    end
  end

  // Write to every copy, which also frees every CPG
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_write_en_q <= 1'b0;
    end else begin
      pulse_write_en_q <= (win_state_q == WinFinish) && win_write_q;
    end
  end

  always_ff @(posedge clk) begin
    if ((win_state_q == WinFinish) && win_write_q) begin
      pulse_write_addr_q <= win_word_addr;
      pulse_write_data_q <= merged_word;
    end
  end

  assign cfr_chain_win_rsp = win_rsp_q;

endmodule
