// Cover point of the top level: DAC backpressure while a capture of that chain fills
module lbg_cover_top
  import lbg_pkg::*;
  import lbg_capture_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic               [   NumChains-1:0] m_axis_dac_tvalid,
    input logic               [   NumChains-1:0] m_axis_dac_tready,
    input lbg_capture_state_e [CaptureSlots-1:0] slot_state,
    input lbg_capture_rec_t   [CaptureSlots-1:0] slot_rec
);

  logic stalled;

  always_comb begin
    stalled = 1'b0;
    for (int s = 0; s < CaptureSlots; s++) begin
      for (int c = 0; c < NumChains; c++) begin
        if ((slot_state[s] == CapFilling) && (slot_rec[s].chain == ChainIdWidth'(c)) &&
            m_axis_dac_tvalid[c] && !m_axis_dac_tready[c]) begin
          stalled = 1'b1;
        end
      end
    end
  end

  cov_capture_dac_stall :
  cover property (@(posedge clk) disable iff (!rst_n) stalled);

endmodule
