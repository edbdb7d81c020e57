// Cover points of the beam switcher: both halves, TX off, late and invalid commands
module lbg_cover_switcher (
    input logic clk,
    input logic rst_n,
    input logic switch_beat,
    input logic switch_tx_off,
    input logic switch_half,
    input logic late,
    input logic invalid_beam,
    input logic queue_full
);

  logic beam_switch;

  assign beam_switch = switch_beat && !switch_tx_off;

  cov_switch_half0 :
  cover property (@(posedge clk) disable iff (!rst_n) beam_switch && !switch_half);
  cov_switch_half1 :
  cover property (@(posedge clk) disable iff (!rst_n) beam_switch && switch_half);
  cov_switch_tx_off :
  cover property (@(posedge clk) disable iff (!rst_n) switch_beat && switch_tx_off);
  cov_switch_late :
  cover property (@(posedge clk) disable iff (!rst_n) late);
  cov_beam_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) invalid_beam);
  cov_beam_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_full);

endmodule
