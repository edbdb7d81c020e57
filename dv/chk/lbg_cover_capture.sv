// Cover points of the capture engine: every reject reason, a full engine and observation stalls
module lbg_cover_capture
  import lbg_pkg::*;
  import lbg_capture_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic               [   NumChains-1:0] request,
    input logic               [   NumChains-1:0] decline,
    input logic               [CaptureSlots-1:0] queued,
    input logic               [CaptureSlots-1:0] slot_reject,
    input lbg_reject_reason_e [CaptureSlots-1:0] slot_reject_reason,
    input logic               [CaptureSlots-1:0] slot_obs_take,
    input logic                                  obs_valid
);

  logic [NumRejectReasons:0] rejected;

  always_comb begin
    rejected = '0;
    for (int s = 0; s < CaptureSlots; s++) begin
      if (slot_reject[s]) rejected[slot_reject_reason[s]] = 1'b1;
    end
  end

  // Reject reasons
  cov_reject_next_command :
  cover property (@(posedge clk) disable iff (!rst_n) rejected[RejectNextCommand]);
  cov_reject_ref_missing :
  cover property (@(posedge clk) disable iff (!rst_n) rejected[RejectRefMissing]);
  cov_reject_obs_missing :
  cover property (@(posedge clk) disable iff (!rst_n) rejected[RejectObsMissing]);
  cov_reject_port_change :
  cover property (@(posedge clk) disable iff (!rst_n) rejected[RejectPortChange]);
  cov_reject_saturation :
  cover property (@(posedge clk) disable iff (!rst_n) rejected[RejectSaturation]);
  cov_reject_watchdog :
  cover property (@(posedge clk) disable iff (!rst_n) rejected[RejectWatchdog]);
  cov_reject_dac_miss :
  cover property (@(posedge clk) disable iff (!rst_n) rejected[RejectDacMiss]);

  // Both slots taken
  cov_capture_both_busy :
  cover property (@(posedge clk) disable iff (!rst_n) (request & decline) != '0);
  cov_capture_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queued == '1);

  // No observation beat at all in a clock of an observation window
  cov_capture_obs_stall :
  cover property (@(posedge clk) disable iff (!rst_n) (slot_obs_take != '0) && !obs_valid);

endmodule
