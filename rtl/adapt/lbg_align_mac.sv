// Complex multiply-accumulate of a * conj(b) for the alignment correlations
//
// Each component accumulates two products in a split accumulator, a low part whose carry
// is registered and a high part that takes that carry one clock later. The sum is exact once a
// clock without a valid product has folded the last carry into the high part.
module lbg_align_mac
  import lbg_pkg::*;
#(
    parameter int unsigned AccumWidth = 45,
    parameter int unsigned AWidth     = 18
) (
    input logic clk,
    input logic rst_n,

    input logic                     align_mac_clear,
    input logic                     align_mac_valid,
    input logic signed [AWidth-1:0] align_mac_a_i,
    input logic signed [AWidth-1:0] align_mac_a_q,
    input lbg_iq_t                  align_mac_b,

    output logic signed [AccumWidth-1:0] mac_align_re,
    output logic signed [AccumWidth-1:0] mac_align_im
);

  localparam int unsigned ProductWidth = AWidth + SampleWidth;
  localparam int unsigned LowWidth = 24;
  localparam int unsigned HighWidth = AccumWidth - LowWidth;
  localparam int unsigned CarryWidth = 2;
  localparam int unsigned LowSumWidth = LowWidth + CarryWidth;
  localparam int unsigned ProductHighWidth = ProductWidth - LowWidth;
  localparam int unsigned NegatedWidth = SampleWidth + 1;

  // Split accumulator of one component
  typedef struct packed {
    logic signed [HighWidth-1:0] high;
    logic [LowWidth-1:0]         low;
    logic [CarryWidth-1:0]       carry;
  } accum_t;

  logic                           valid_s1;
  logic                           valid_s2;
  logic signed [      AWidth-1:0] a_i_s1;
  logic signed [      AWidth-1:0] a_q_s1;
  logic signed [ SampleWidth-1:0] b_i_s1;
  logic signed [ SampleWidth-1:0] b_q_s1;
  logic signed [NegatedWidth-1:0] b_q_negated_s1;
  logic signed [ProductWidth-1:0] product_ii_s2;
  logic signed [ProductWidth-1:0] product_qq_s2;
  logic signed [ProductWidth-1:0] product_qi_s2;
  logic signed [ProductWidth-1:0] product_iq_s2;
  accum_t                         accum_re_q;
  accum_t                         accum_im_q;

  // Input registers; the imaginary part needs -b_q, which takes one more bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else if (align_mac_clear) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= align_mac_valid;
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (align_mac_valid) begin
      a_i_s1         <= align_mac_a_i;
      a_q_s1         <= align_mac_a_q;
      b_i_s1         <= align_mac_b.i;
      b_q_s1         <= align_mac_b.q;
      b_q_negated_s1 <= -NegatedWidth'(align_mac_b.q);
    end
  end

  // Products
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      product_ii_s2 <= a_i_s1 * b_i_s1;
      product_qq_s2 <= a_q_s1 * b_q_s1;
      product_qi_s2 <= a_q_s1 * b_i_s1;
      product_iq_s2 <= a_i_s1 * b_q_negated_s1;
    end
  end

  // One accumulation step of two products, or a carry fold without them
  function automatic accum_t accumulate(input accum_t accum, input logic valid,
                                        input logic signed [ProductWidth-1:0] first,
                                        input logic signed [ProductWidth-1:0] second);
    logic [LowSumWidth-1:0] low_sum;
    logic signed [HighWidth-1:0] high_sum;
    accum_t next;
    high_sum = accum.high + HighWidth'(accum.carry);
    if (valid) begin
      low_sum = LowSumWidth'(accum.low) + LowSumWidth'(first[LowWidth-1:0]) +
          LowSumWidth'(second[LowWidth-1:0]);
      high_sum = high_sum + HighWidth'($signed(first[ProductWidth-1-:ProductHighWidth])) +
          HighWidth'($signed(second[ProductWidth-1-:ProductHighWidth]));
    end else begin
      low_sum = LowSumWidth'(accum.low);
    end
    next.low   = low_sum[LowWidth-1:0];
    next.carry = low_sum[LowSumWidth-1:LowWidth];
    next.high  = high_sum;
    return next;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accum_re_q <= '0;
      accum_im_q <= '0;
    end else if (align_mac_clear) begin
      accum_re_q <= '0;
      accum_im_q <= '0;
    end else begin
      accum_re_q <= accumulate(accum_re_q, valid_s2, product_ii_s2, product_qq_s2);
      accum_im_q <= accumulate(accum_im_q, valid_s2, product_qi_s2, product_iq_s2);
    end
  end

  assign mac_align_re = {accum_re_q.high, accum_re_q.low};
  assign mac_align_im = {accum_im_q.high, accum_im_q.low};

endmodule
