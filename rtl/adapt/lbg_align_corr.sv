// MAC bank of the alignment unit with its u delay line and operand selection
//
// In a correlation pass MAC b multiplies the observation of the current beat by u from b beats
// earlier, so one pass gives 16 consecutive lags. The line starts each pass empty and the unit
// feeds it zeros after the first M beats. In the refinement and gain passes MACs 0 and 1 take
// the Farrow outputs instead, and MAC 1 accumulates |u|^2 in the gain pass.
module lbg_align_corr
  import lbg_pkg::*;
#(
    parameter int unsigned Macs       = 16,
    parameter int unsigned AccumWidth = 45,
    parameter int unsigned AWidth     = 18
) (
    input logic clk,
    input logic rst_n,

    input logic align_corr_clear,
    input logic align_corr_search,
    input logic align_corr_refine,
    input logic align_corr_gain,

    input logic    align_corr_shift_s0,
    input lbg_iq_t align_corr_u_s0,
    input logic    align_corr_valid_s1,
    input lbg_iq_t align_corr_o_s1,

    input logic                     align_corr_use_s9,
    input lbg_iq_t                  align_corr_u_s9,
    input logic signed [AWidth-1:0] align_corr_low_i_s9,
    input logic signed [AWidth-1:0] align_corr_low_q_s9,
    input logic signed [AWidth-1:0] align_corr_high_i_s9,
    input logic signed [AWidth-1:0] align_corr_high_q_s9,

    output logic [Macs-1:0][AccumWidth-1:0] corr_align_re,
    output logic [Macs-1:0][AccumWidth-1:0] corr_align_im
);

  lbg_iq_t [Macs-1:0]             u_line_s1;
  logic    [Macs-1:0]             mac_valid;
  logic    [Macs-1:0][AWidth-1:0] mac_a_i;
  logic    [Macs-1:0][AWidth-1:0] mac_a_q;
  lbg_iq_t [Macs-1:0]             mac_b;

  // u line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u_line_s1 <= '0;
    end else if (align_corr_clear) begin
      u_line_s1 <= '0;
    end else if (align_corr_shift_s0) begin
      u_line_s1[0] <= align_corr_u_s0;
      for (int k = 1; k < Macs; k++) begin
        u_line_s1[k] <= u_line_s1[k-1];
      end
    end
  end

  // Operands
  always_comb begin
    for (int b = 0; b < Macs; b++) begin
      mac_valid[b] = align_corr_valid_s1 && align_corr_search;
      mac_a_i[b] = AWidth'(align_corr_o_s1.i);
      mac_a_q[b] = AWidth'(align_corr_o_s1.q);
      mac_b[b] = u_line_s1[b];
    end
    if (align_corr_refine) begin
      mac_valid[0] = align_corr_use_s9;
      mac_a_i[0] = align_corr_low_i_s9;
      mac_a_q[0] = align_corr_low_q_s9;
      mac_b[0] = align_corr_u_s9;
      mac_valid[1] = align_corr_use_s9;
      mac_a_i[1] = align_corr_high_i_s9;
      mac_a_q[1] = align_corr_high_q_s9;
      mac_b[1] = align_corr_u_s9;
    end else if (align_corr_gain) begin
      mac_valid[0] = align_corr_use_s9;
      mac_a_i[0] = align_corr_high_i_s9;
      mac_a_q[0] = align_corr_high_q_s9;
      mac_b[0] = align_corr_u_s9;
      mac_valid[1] = align_corr_use_s9;
      mac_a_i[1] = AWidth'(align_corr_u_s9.i);
      mac_a_q[1] = AWidth'(align_corr_u_s9.q);
      mac_b[1] = align_corr_u_s9;
    end
  end

  // MACs
  for (genvar b = 0; b < Macs; b++) begin : g_mac
    lbg_align_mac #(
        .AccumWidth(AccumWidth),
        .AWidth    (AWidth)
    ) u_mac (
        .clk            (clk),
        .rst_n          (rst_n),
        .align_mac_clear(align_corr_clear),
        .align_mac_valid(mac_valid[b]),
        .align_mac_a_i  (mac_a_i[b]),
        .align_mac_a_q  (mac_a_q[b]),
        .align_mac_b    (mac_b[b]),
        .mac_align_re   (corr_align_re[b]),
        .mac_align_im   (corr_align_im[b])
    );
  end

endmodule
