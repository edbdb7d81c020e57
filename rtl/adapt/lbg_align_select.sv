// Largest correlation power of a list of complex values under one common shift
//
// The shift comes first, from the OR of every member's ones' complement magnitude, which has
// the bit length of the largest component. Then the list is scanned one entry a clock through
// shift, squares and a split power sum, and the running best is replaced only by a strictly
// larger power, so the first of equal powers wins.
module lbg_align_select #(
    parameter  int unsigned Entries    = 17,
    parameter  int unsigned ValueWidth = 45,
    localparam int unsigned IndexWidth = $clog2(Entries)
) (
    input logic clk,
    input logic rst_n,

    input logic                                  align_select_clear,
    input logic                                  align_select_start,
    input logic [   Entries-1:0]                 align_select_member,
    input logic [IndexWidth-1:0]                 align_select_last,
    input logic [   Entries-1:0][ValueWidth-1:0] align_select_re,
    input logic [   Entries-1:0][ValueWidth-1:0] align_select_im,

    output logic                  select_align_done,
    output logic [IndexWidth-1:0] select_align_winner
);

  localparam int unsigned ScaledWidth = 18;
  localparam int unsigned SquareWidth = 2 * ScaledWidth;
  localparam int unsigned HalfWidth = ScaledWidth;
  localparam int unsigned LengthWidth = $clog2(ValueWidth + 1);
  localparam int unsigned ShiftWidth = $clog2(ValueWidth - ScaledWidth + 2);
  localparam logic [LengthWidth-1:0] KeptBits = LengthWidth'(ScaledWidth - 1);

  typedef logic signed [ValueWidth-1:0] value_t;
  typedef logic signed [ScaledWidth-1:0] scaled_t;

  // Power as two halves
  typedef struct packed {
    logic [HalfWidth-1:0] high;
    logic [HalfWidth-1:0] low;
  } power_t;

  logic    [ ValueWidth-1:0] magnitudes_d;
  logic    [ ValueWidth-1:0] magnitudes_q;
  logic                      shift_pending_q;
  logic    [ ShiftWidth-1:0] shift_q;
  logic                      scan_q;
  logic    [ IndexWidth-1:0] index_q;
  logic    [ IndexWidth-1:0] last_q;
  logic    [    Entries-1:0] member_q;

  logic                      valid_s1;
  logic                      valid_s2;
  logic                      valid_s3;
  logic                      valid_s4;
  logic                      valid_s5;
  logic                      final_s1;
  logic                      final_s2;
  logic                      final_s3;
  logic                      final_s4;
  logic                      final_s5;
  logic    [ IndexWidth-1:0] index_s1;
  logic    [ IndexWidth-1:0] index_s2;
  logic    [ IndexWidth-1:0] index_s3;
  logic    [ IndexWidth-1:0] index_s4;
  logic    [ IndexWidth-1:0] index_s5;
  value_t                    re_s1;
  value_t                    im_s1;
  scaled_t                   re_s2;
  scaled_t                   im_s2;
  logic    [SquareWidth-1:0] square_re_s3;
  logic    [SquareWidth-1:0] square_im_s3;
  logic    [    HalfWidth:0] low_s4;
  logic    [  HalfWidth-1:0] high_s4;
  power_t                    power_s5;
  logic                      best_valid_q;
  power_t                    best_q;
  logic    [ IndexWidth-1:0] winner_q;

  // Indices past the list read zero, so the scan select never leaves its array
  localparam int unsigned PaddedEntries = 1 << IndexWidth;

  logic [PaddedEntries-1:0]                 member_padded;
  logic [PaddedEntries-1:0][ValueWidth-1:0] re_padded;
  logic [PaddedEntries-1:0][ValueWidth-1:0] im_padded;
  logic                                     done_q;
  logic                                     greater;

  // Ones' complement magnitude has the bit length w() of the value
  function automatic logic [ValueWidth-1:0] ones_magnitude(input logic [ValueWidth-1:0] value);
    return value ^ {ValueWidth{value[ValueWidth-1]}};
  endfunction

  function automatic logic [LengthWidth-1:0] bit_length(input logic [ValueWidth-1:0] value);
    bit_length = '0;
    for (int b = 0; b < ValueWidth; b++) begin
      if (value[b]) begin
        bit_length = LengthWidth'(b + 1);
      end
    end
  endfunction

  always_comb begin
    magnitudes_d = '0;
    for (int k = 0; k < Entries; k++) begin
      if (align_select_member[k]) begin
        magnitudes_d = magnitudes_d | ones_magnitude(align_select_re[k]) |
            ones_magnitude(align_select_im[k]);
      end
    end
  end

  // Common shift, then the scan
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_pending_q <= 1'b0;
      scan_q <= 1'b0;
      index_q <= '0;
      last_q <= '0;
      member_q <= '0;
    end else if (align_select_clear) begin
      shift_pending_q <= 1'b0;
      scan_q <= 1'b0;
      index_q <= '0;
    end else begin
      shift_pending_q <= align_select_start;
      if (align_select_start) begin
        last_q   <= align_select_last;
        member_q <= align_select_member;
      end
      if (shift_pending_q) begin
        scan_q  <= 1'b1;
        index_q <= '0;
      end else if (scan_q) begin
        scan_q  <= (index_q != last_q);
        index_q <= index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (align_select_start) begin
      magnitudes_q <= magnitudes_d;
    end
    if (shift_pending_q) begin
      if (bit_length(magnitudes_q) > KeptBits) begin
        shift_q <= ShiftWidth'(bit_length(magnitudes_q) - KeptBits);
      end else begin
        shift_q <= '0;
      end
    end
  end

  // Scan pipeline
  always_comb begin
    member_padded              = '0;
    re_padded                  = '0;
    im_padded                  = '0;
    member_padded[Entries-1:0] = member_q;
    re_padded[Entries-1:0]     = align_select_re;
    im_padded[Entries-1:0]     = align_select_im;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else if (align_select_clear) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      valid_s1 <= scan_q && member_padded[index_q];
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_s1 <= 1'b0;
      final_s2 <= 1'b0;
      final_s3 <= 1'b0;
      final_s4 <= 1'b0;
      final_s5 <= 1'b0;
    end else if (align_select_clear) begin
      final_s1 <= 1'b0;
      final_s2 <= 1'b0;
      final_s3 <= 1'b0;
      final_s4 <= 1'b0;
      final_s5 <= 1'b0;
    end else begin
      final_s1 <= scan_q && (index_q == last_q);
      final_s2 <= final_s1;
      final_s3 <= final_s2;
      final_s4 <= final_s3;
      final_s5 <= final_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_q) begin
      re_s1    <= re_padded[index_q];
      im_s1    <= im_padded[index_q];
      index_s1 <= index_q;
    end
    re_s2 <= ScaledWidth'(re_s1 >>> shift_q);
    im_s2 <= ScaledWidth'(im_s1 >>> shift_q);
    index_s2 <= index_s1;
    square_re_s3 <= re_s2 * re_s2;
    square_im_s3 <= im_s2 * im_s2;
    index_s3 <= index_s2;
    low_s4       <= (HalfWidth + 1)'(square_re_s3[HalfWidth-1:0]) +
        (HalfWidth + 1)'(square_im_s3[HalfWidth-1:0]);
    high_s4 <= square_re_s3[SquareWidth-1:HalfWidth] + square_im_s3[SquareWidth-1:HalfWidth];
    index_s4 <= index_s3;
    power_s5 <= '{high: high_s4 + HalfWidth'(low_s4[HalfWidth]), low: low_s4[HalfWidth-1:0]};
    index_s5 <= index_s4;
  end

  // Running best, compared as two halves
  assign greater = (power_s5.high > best_q.high) ||
      ((power_s5.high == best_q.high) && (power_s5.low > best_q.low));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid_q <= 1'b0;
      best_q <= '0;
      winner_q <= '0;
      done_q <= 1'b0;
    end else if (align_select_clear) begin
      best_valid_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      if (align_select_start) begin
        best_valid_q <= 1'b0;
      end else if (valid_s5 && (!best_valid_q || greater)) begin
        best_valid_q <= 1'b1;
        best_q <= power_s5;
        winner_q <= index_s5;
      end
      done_q <= final_s5;
    end
  end

  assign select_align_done   = done_q;
  assign select_align_winner = winner_q;

endmodule
