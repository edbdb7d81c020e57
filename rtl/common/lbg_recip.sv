// Pipelined reciprocal (Rsqrt = 0) or reciprocal square root (Rsqrt = 1) of a 32-bit operand.
// The operand is normalized by its leading-zero count, a 16-bit seed is read from a constant
// table and one Newton step refines it. We compute the residual X*s0^2 - 1 (or X*s0 - 1) from
// three partial products and keep only its low 15 bits, because it is always below 2^-8.
module lbg_recip
  import lbg_pkg::*;
  import lbg_recip_seed_pkg::*;
#(
    parameter bit Rsqrt = 1'b1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       advance,
    input  logic [               31:0] operand,
    output logic [ RecipMantWidth-1:0] mantissa,
    output logic [RecipShiftWidth-1:0] shift
);

  localparam int unsigned OperandWidth = 32;
  localparam int unsigned LeadWidth = 5;
  localparam int unsigned ByteWidth = 8;
  localparam int unsigned Bytes = OperandWidth / ByteWidth;
  localparam int unsigned ByteLeadWidth = $clog2(ByteWidth);
  localparam int unsigned ByteIndexWidth = LeadWidth - ByteLeadWidth;
  localparam int unsigned NibbleWidth = ByteWidth / 2;
  localparam int unsigned NibbleLeadWidth = ByteLeadWidth - 1;
  localparam int unsigned NormWidth = 23;
  localparam int unsigned PartWidth = 18;
  localparam int unsigned PartLowWidth = NormWidth - PartWidth;
  localparam int unsigned SquareWidth = 2 * SeedWidth;
  localparam int unsigned HighWidth = 2 * PartWidth;
  localparam int unsigned CrossWidth = PartWidth + PartLowWidth + 1;
  localparam int unsigned ResidualWidth = 15;
  localparam int unsigned CorrectionWidth = SeedWidth + ResidualWidth;
  localparam int unsigned RefinedWidth = SeedWidth + 8;
  localparam int unsigned RoundedWidth = RecipMantWidth + 2;
  localparam int unsigned RefinedGuard = 6;
  localparam int unsigned HighDrop = 12;
  localparam int unsigned CrossDrop = 17;
  localparam int unsigned CorrectionDrop = Rsqrt ? 17 : 16;
  localparam int unsigned SquareDrop = 9;
  localparam int unsigned RecipSeedLift = NormWidth - SeedWidth;
  localparam int unsigned RoundDrop = 4;
  localparam logic [RoundedWidth-1:0] MantMin = RoundedWidth'(1) << (RecipMantWidth - 1);
  localparam logic [RoundedWidth-1:0] MantMax = (RoundedWidth'(1) << RecipMantWidth) - 1'b1;
  localparam logic [RecipShiftWidth-1:0] RsqrtShiftBase = RecipShiftWidth'(16);
  localparam logic [RecipShiftWidth-1:0] RecipShiftBase = RecipShiftWidth'(32);
  localparam int unsigned Stages = 14;

  if (Stages != RecipLatency) begin : g_latency_check
    $error("lbg_recip pipeline depth differs from RecipLatency");
  end

  // Leading zeros of one nibble, three when it is empty
  function automatic logic [NibbleLeadWidth-1:0] nibble_lead(input logic [NibbleWidth-1:0] value);
    casez (value)
      4'b1???: nibble_lead = NibbleLeadWidth'(0);
      4'b01??: nibble_lead = NibbleLeadWidth'(1);
      4'b001?: nibble_lead = NibbleLeadWidth'(2);
      default: nibble_lead = NibbleLeadWidth'(3);
    endcase
  endfunction

  // Leading zeros of one nonzero byte
  function automatic logic [ByteLeadWidth-1:0] byte_lead(input logic [ByteWidth-1:0] value);
    if (value[ByteWidth-1-:NibbleWidth] != '0) begin
      byte_lead = {1'b0, nibble_lead(value[ByteWidth-1-:NibbleWidth])};
    end else begin
      byte_lead = {1'b1, nibble_lead(value[NibbleWidth-1:0])};
    end
  endfunction

  // Leading-zero count of a nonzero word, per-byte counts and then the highest nonzero byte
  function automatic logic [LeadWidth-1:0] lead_zeros(input logic [OperandWidth-1:0] value);
    logic [Bytes-1:0][ByteLeadWidth-1:0] counts;
    logic [Bytes-1:0]                    occupied;
    for (int b = 0; b < Bytes; b++) begin
      counts[b]   = byte_lead(value[b*ByteWidth+:ByteWidth]);
      occupied[b] = value[b*ByteWidth+:ByteWidth] != '0;
    end
    lead_zeros = '0;
    for (int b = 0; b < Bytes; b++) begin
      if (occupied[b]) begin
        lead_zeros = {ByteIndexWidth'(Bytes - 1 - b), counts[b]};
      end
    end
  endfunction

  // Operand register
  logic [OperandWidth-1:0] operand_q1;

  always_ff @(posedge clk) begin
    if (advance) begin
      operand_q1 <= operand;
    end
  end

  // Leading zeros
  logic [OperandWidth-1:0] operand_q2;
  logic [   LeadWidth-1:0] lead_q2;
  logic                    zero_q2;

  always_ff @(posedge clk) begin
    if (advance) begin
      operand_q2 <= operand_q1;
      lead_q2    <= lead_zeros(operand_q1);
      zero_q2    <= (operand_q1 == '0);
    end
  end

  // Coarse shift and result shift
  logic [      LeadWidth-1:0] norm_shift_d2;
  logic [   OperandWidth-1:0] norm_q3;
  logic [                2:0] fine_q3;
  logic [RecipShiftWidth-1:0] shift_q3;
  logic                       zero_q3;

  // The square root needs an even normalization shift
  assign norm_shift_d2 = Rsqrt ? {lead_q2[LeadWidth-1:1], 1'b0} : lead_q2;

  always_ff @(posedge clk) begin
    if (advance) begin
      norm_q3 <= operand_q2 << {norm_shift_d2[LeadWidth-1:3], 3'b000};
      fine_q3 <= norm_shift_d2[2:0];
      shift_q3 <= Rsqrt ? RsqrtShiftBase - RecipShiftWidth'(norm_shift_d2[LeadWidth-1:1])
                        : RecipShiftBase - RecipShiftWidth'(norm_shift_d2);
      zero_q3 <= zero_q2;
    end
  end

  // Fine shift
  logic [   OperandWidth-1:0] norm_q4;
  logic [RecipShiftWidth-1:0] shift_q4;
  logic                       zero_q4;

  always_ff @(posedge clk) begin
    if (advance) begin
      norm_q4  <= norm_q3 << fine_q3;
      shift_q4 <= shift_q3;
      zero_q4  <= zero_q3;
    end
  end

  // Seed lookup
  logic [      SeedWidth-1:0] seed_d4;
  logic [      NormWidth-1:0] scaled_d4;
  logic [      SeedWidth-1:0] seed_q5;
  logic [      NormWidth-1:0] scaled_q5;
  logic [RecipShiftWidth-1:0] shift_q5;
  logic                       zero_q5;

  if (Rsqrt) begin : g_rsqrt_seed
    logic [8:0] seed_index_d4;
    logic [8:0] unused_norm;

    // Each octave of the normalized operand has its own 256 entries
    assign seed_index_d4 = {norm_q4[31], norm_q4[31] ? norm_q4[30:23] : norm_q4[29:22]};
    assign seed_d4 = SeedRsqrt[seed_index_d4];
    assign scaled_d4 = norm_q4[31:9];
    assign unused_norm = norm_q4[8:0];
  end else begin : g_recip_seed
    logic [9:0] unused_norm;

    assign seed_d4 = SeedRecip[norm_q4[30:23]];
    assign scaled_d4 = {1'b0, norm_q4[31:10]};
    assign unused_norm = norm_q4[9:0];
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      seed_q5   <= seed_d4;
      scaled_q5 <= scaled_d4;
      shift_q5  <= shift_q4;
      zero_q5   <= zero_q4;
    end
  end

  // Seed square
  logic [    SquareWidth-1:0] square_d5;
  logic [    SquareWidth-1:0] square_q6;
  logic [      SeedWidth-1:0] seed_q6;
  logic [      NormWidth-1:0] scaled_q6;
  logic [RecipShiftWidth-1:0] shift_q6;
  logic                       zero_q6;

  if (Rsqrt) begin : g_rsqrt_square
    assign square_d5 = seed_q5 * seed_q5;
  end else begin : g_recip_square
    assign square_d5 = {seed_q5, {SeedWidth{1'b0}}};
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      square_q6 <= square_d5;
      seed_q6   <= seed_q5;
      scaled_q6 <= scaled_q5;
      shift_q6  <= shift_q5;
      zero_q6   <= zero_q5;
    end
  end

  // Partial products of X
  logic [      NormWidth-1:0] term_d6;
  logic [      PartWidth-1:0] scaled_high_d6;
  logic [   PartLowWidth-1:0] scaled_low_d6;
  logic [      PartWidth-1:0] term_high_d6;
  logic [   PartLowWidth-1:0] term_low_d6;
  logic [      HighWidth-1:0] part_high_q7;
  logic [   CrossWidth - 2:0] part_mixed_q7;
  logic [   CrossWidth - 2:0] part_swapped_q7;
  logic [      SeedWidth-1:0] seed_q7;
  logic [RecipShiftWidth-1:0] shift_q7;
  logic                       zero_q7;

  if (Rsqrt) begin : g_rsqrt_term
    logic [SquareDrop-1:0] unused_square_low;

    assign term_d6 = square_q6[SquareWidth-1:SquareDrop];
    assign unused_square_low = square_q6[SquareDrop-1:0];
  end else begin : g_recip_term
    logic [SquareWidth-1:0] unused_square;

    // The reciprocal multiplies X by the seed itself
    assign term_d6 = NormWidth'(seed_q6) << RecipSeedLift;
    assign unused_square = square_q6;
  end

  assign scaled_high_d6 = scaled_q6[NormWidth-1:PartLowWidth];
  assign scaled_low_d6 = scaled_q6[PartLowWidth-1:0];
  assign term_high_d6 = term_d6[NormWidth-1:PartLowWidth];
  assign term_low_d6 = term_d6[PartLowWidth-1:0];

  always_ff @(posedge clk) begin
    if (advance) begin
      part_high_q7    <= scaled_high_d6 * term_high_d6;
      part_mixed_q7   <= scaled_high_d6 * term_low_d6;
      part_swapped_q7 <= scaled_low_d6 * term_high_d6;
      seed_q7         <= seed_q6;
      shift_q7        <= shift_q6;
      zero_q7         <= zero_q6;
    end
  end

  // Cross terms
  logic [          ResidualWidth-1:0] high_q8;
  logic [             CrossWidth-1:0] cross_q8;
  logic [              SeedWidth-1:0] seed_q8;
  logic [        RecipShiftWidth-1:0] shift_q8;
  logic                               zero_q8;
  logic [HighWidth-ResidualWidth-1:0] unused_high;

  // Only the residual below 2^14 matters, so the high product keeps bits 26:12
  assign unused_high = {
    part_high_q7[HighWidth-1:HighDrop+ResidualWidth], part_high_q7[HighDrop-1:0]
  };

  always_ff @(posedge clk) begin
    if (advance) begin
      high_q8  <= part_high_q7[HighDrop+:ResidualWidth];
      cross_q8 <= CrossWidth'(part_mixed_q7) + CrossWidth'(part_swapped_q7);
      seed_q8  <= seed_q7;
      shift_q8 <= shift_q7;
      zero_q8  <= zero_q7;
    end
  end

  // Residual in Q.22, modulo 2^15
  logic [  ResidualWidth-1:0] residual_q9;
  logic [      SeedWidth-1:0] seed_q9;
  logic [RecipShiftWidth-1:0] shift_q9;
  logic                       zero_q9;
  logic [      CrossDrop-1:0] unused_cross;

  assign unused_cross = cross_q8[CrossDrop-1:0];

  always_ff @(posedge clk) begin
    if (advance) begin
      residual_q9 <= high_q8 + ResidualWidth'(cross_q8[CrossWidth-1:CrossDrop]);
      seed_q9     <= seed_q8;
      shift_q9    <= shift_q8;
      zero_q9     <= zero_q8;
    end
  end

  // Seed times residual
  logic signed [CorrectionWidth-1:0] correction_q10;
  logic        [      SeedWidth-1:0] seed_q10;
  logic        [RecipShiftWidth-1:0] shift_q10;
  logic                              zero_q10;

  always_ff @(posedge clk) begin
    if (advance) begin
      correction_q10 <= $signed({1'b0, seed_q9}) * $signed(residual_q9);
      seed_q10       <= seed_q9;
      shift_q10      <= shift_q9;
      zero_q10       <= zero_q9;
    end
  end

  // Newton update in Q.22
  logic signed [   RefinedWidth-1:0] correction_d10;
  logic signed [   RefinedWidth-1:0] refined_q11;
  logic        [RecipShiftWidth-1:0] shift_q11;
  logic                              zero_q11;
  logic        [ CorrectionDrop-1:0] unused_correction;

  assign correction_d10 = RefinedWidth'(correction_q10 >>> CorrectionDrop);
  assign unused_correction = correction_q10[CorrectionDrop-1:0];

  always_ff @(posedge clk) begin
    if (advance) begin
      refined_q11 <= $signed({2'b00, seed_q10, {RefinedGuard{1'b0}}}) - correction_d10;
      shift_q11   <= shift_q10;
      zero_q11    <= zero_q10;
    end
  end

  // Round to Q1.17
  logic signed [   RoundedWidth-1:0] rounded_q12;
  logic        [RecipShiftWidth-1:0] shift_q12;
  logic                              zero_q12;
  logic        [      RoundDrop-1:0] unused_refined;

  assign unused_refined = refined_q11[RoundDrop-1:0];

  always_ff @(posedge clk) begin
    if (advance) begin
      rounded_q12 <= RoundedWidth'(refined_q11 >>> RoundDrop) + $signed(
          RoundedWidth'(refined_q11[RoundDrop-1])
      );
      shift_q12 <= shift_q11;
      zero_q12 <= zero_q11;
    end
  end

  // Clamp and zero operand
  logic [ RecipMantWidth-1:0] mant_d12;
  logic [ RecipMantWidth-1:0] mant_q13;
  logic [RecipShiftWidth-1:0] shift_q13;

  always_comb begin
    if (rounded_q12 < $signed(MantMin)) begin
      mant_d12 = MantMin[RecipMantWidth-1:0];
    end else if (rounded_q12 > $signed(MantMax)) begin
      mant_d12 = MantMax[RecipMantWidth-1:0];
    end else begin
      mant_d12 = rounded_q12[RecipMantWidth-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      mant_q13  <= zero_q12 ? MantMax[RecipMantWidth-1:0] : mant_d12;
      shift_q13 <= zero_q12 ? '0 : shift_q12;
    end
  end

  // Output register
  logic [ RecipMantWidth-1:0] mant_q14;
  logic [RecipShiftWidth-1:0] shift_q14;

  always_ff @(posedge clk) begin
    if (advance) begin
      mant_q14  <= mant_q13;
      shift_q14 <= shift_q13;
    end
  end

  assign mantissa = mant_q14;
  assign shift = shift_q14;

  // The pipeline holds no control state, so the reset is not used
  logic unused_reset;

  assign unused_reset = rst_n;

endmodule
