// Timing and handshake rules of lbg_hb_interp
module lbg_hb_interp_chk
  import lbg_pkg::*;
  import lbg_hb_coeffs_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      chain_hb_clear,
    input logic      chain_hb_valid,
    input lbg_iq_t   chain_hb_data,
    input logic      hb_cfr_valid,
    input lbg_beat_t hb_cfr_data
);

  localparam int unsigned Latency = 6 + $clog2(HbUniqueTaps + 1);
  localparam int unsigned Depth = Latency + OutBeatsPerInput - 1;

  // Expected output valid, from the input valid delayed by the stated latency. The reset is
  // sampled here because the properties below are disabled by the same signal.
  logic [Depth:1] sent_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else if (chain_hb_clear) begin
      sent_q <= '0;
    end else begin
      sent_q <= {sent_q[Depth-1:1], chain_hb_valid};
    end
  end

  // Inputs
  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {chain_hb_clear, chain_hb_valid}
  ))
  else $error("lbg_hb_interp: unknown clear or valid");

  data_known :
  assert property (@(posedge clk) disable iff (!rst_n) chain_hb_valid |-> !$isunknown(
      chain_hb_data
  ))
  else $error("lbg_hb_interp: unknown input sample");

  no_input_while_clear :
  assert property (@(posedge clk) disable iff (!rst_n) chain_hb_clear |-> !chain_hb_valid)
  else $error("lbg_hb_interp: input valid during clear");

  if (Lanes == 1) begin : g_gap
    input_gap :
    assert property (@(posedge clk) disable iff (!rst_n) chain_hb_valid |=> !chain_hb_valid)
    else $error("lbg_hb_interp: small-build inputs on consecutive clocks");
  end

  // Outputs
  output_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(hb_cfr_valid))
  else $error("lbg_hb_interp: unknown output valid");

  output_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) hb_cfr_valid |-> !$isunknown(hb_cfr_data))
  else $error("lbg_hb_interp: unknown output beat");

  if (Lanes == 2) begin : g_beat_timing
    beat_latency :
    assert property (@(posedge clk) disable iff (!rst_n) hb_cfr_valid == sent_q[Latency])
    else $error("lbg_hb_interp: output beat not exactly %0d clocks after its input", Latency);
  end else begin : g_sample_timing
    sample_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
                     hb_cfr_valid == (sent_q[Latency] | sent_q[Latency+1]))
    else
      $error(
          "lbg_hb_interp: output samples not %0d and %0d clocks after their input",
          Latency,
          Latency + 1
      );
  end

endmodule
