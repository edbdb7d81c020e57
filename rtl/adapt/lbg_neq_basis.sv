// Basis values of the normal-equation accumulator. Each beat's magnitude goes through the shared
// magnitude unit and one multiplier forms its second to fourth powers, after which x and the
// powers enter an eight-beat history. For a sample, every branch then picks x(n - d_b) and the
// powers of n - e_b and runs the five orders through its own pair of multipliers, with the
// column shift and the rounding to 16 bits, into the operand buffer that the ring loads from.
module lbg_neq_basis
  import lbg_pkg::*;
  import lbg_adapt_pkg::*;
#(
    // Branches served, each with its own multiplier pair and operand buffer
    parameter  int unsigned Branches = NumBranches,
    localparam int unsigned Columns  = Branches * NumOrders,
    localparam int unsigned Operands = Columns + 1
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              flush,
    input  logic                                              take,
    input  logic                                              beat_hist,
    input  logic                                              beat_last,
    input  lbg_iq_t                                           beat_x,
    input  lbg_iq_t                                           beat_e,
    input  logic    [     Branches-1:0][BranchDelayWidth-1:0] x_delay,
    input  logic    [     Branches-1:0][BranchDelayWidth-1:0] mag_delay,
    input  logic    [    NumOrders-1:0][      ShiftWidth-1:0] order_shift,
    output logic                                              basis_accum_pre,
    output logic                                              basis_accum_load,
    output logic                                              basis_accum_last,
    output logic                                              basis_accum_index_valid,
    output logic    [LutIndexWidth-1:0]                       basis_accum_index,
    output lbg_iq_t [     Operands-1:0]                       basis_accum_operand,
    output logic                                              basis_accum_clipped
);

  // Clock offsets from the take of a beat
  localparam int unsigned MagStage = 1 + MagLatency;
  localparam int unsigned PowerStage = MagStage + 1;
  localparam int unsigned HistStage = PowerStage + 6;
  localparam int unsigned SelectStage = HistStage + 1;
  localparam int unsigned OrderStage = SelectStage + 1;
  localparam int unsigned ProductStage = OrderStage + 1;
  localparam int unsigned RoundStage = ProductStage + 1;
  localparam int unsigned ClipStage = RoundStage + 1;
  localparam int unsigned BufferStage = ClipStage + 1;
  localparam int unsigned PreStage = BufferStage + NumOrders - 1;
  localparam int unsigned LoadStage = PreStage + 1;

  localparam int unsigned PowerWidth = MagWidth;
  localparam int unsigned PowerProductWidth = 2 * PowerWidth;
  localparam int unsigned OperandWidth = PowerWidth + 1;
  localparam int unsigned ProductWidth = 2 * SampleWidth;
  localparam int unsigned HistDepth = 1 << BranchDelayWidth;
  localparam int unsigned HighPowers = NumOrders - 1;
  localparam logic [OperandWidth-1:0] PowerOne = OperandWidth'(1 << PowerWidth);
  localparam logic [PowerProductWidth-1:0] PowerHalf = PowerProductWidth'(1 << (PowerWidth - 1));
  localparam logic signed [SampleWidth-1:0] SampleMax = {1'b0, {(SampleWidth - 1) {1'b1}}};
  localparam logic signed [SampleWidth-1:0] SampleMin = {1'b1, {(SampleWidth - 1) {1'b0}}};

  typedef struct packed {
    logic valid;
    logic hist;
    logic last;
  } token_t;

  typedef logic [PowerWidth-1:0] power_t;

  typedef struct packed {
    power_t [HighPowers-1:0] power;
    lbg_iq_t                 x;
  } hist_entry_t;

  // Stage tokens, token_q[k] in clock take + k
  token_t [LoadStage:1] token_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_q <= '0;
    end else if (flush) begin
      token_q <= '0;
    end else begin
      token_q[1] <= '{valid: take, hist: beat_hist, last: beat_last};
      for (int k = 2; k <= LoadStage; k++) begin
        token_q[k] <= token_q[k-1];
      end
    end
  end

  // Input register
  lbg_iq_t in_x_q;
  lbg_iq_t in_e_q;

  always_ff @(posedge clk) begin
    if (take) begin
      in_x_q <= beat_x;
      in_e_q <= beat_e;
    end
  end

  // Magnitude
  logic [MagWidth-1:0] mag;

  lbg_magnitude u_magnitude (
      .clk    (clk),
      .rst_n  (rst_n),
      .advance(1'b1),
      .in_data(in_x_q),
      .out_mag(mag)
  );

  // Powers on one multiplier: m*m, then P2*m, then P3*m
  power_t                          mag_q;
  power_t                          factor_q;
  logic    [PowerProductWidth-1:0] power_product_q;
  power_t                          power2_q;
  power_t                          power3_q;
  power_t                          power4_q;
  lbg_iq_t                         power_x_q;
  lbg_iq_t                         power_e_q;
  power_t                          power_rounded;
  logic                            power_multiply;

  assign power_rounded = power_t'((power_product_q + PowerHalf) >> (PowerWidth));
  assign power_multiply = token_q[PowerStage].valid || token_q[PowerStage+2].valid ||
      token_q[PowerStage+4].valid;

  always_ff @(posedge clk) begin
    if (token_q[MagStage].valid) begin
      mag_q     <= mag;
      factor_q  <= mag;
      power_x_q <= in_x_q;
      power_e_q <= in_e_q;
    end
    if (power_multiply) begin
      power_product_q <= mag_q * factor_q;
    end
    if (token_q[PowerStage+1].valid) begin
      power2_q <= power_rounded;
      factor_q <= power_rounded;
    end
    if (token_q[PowerStage+3].valid) begin
      power3_q <= power_rounded;
      factor_q <= power_rounded;
    end
    if (token_q[PowerStage+5].valid) begin
      power4_q <= power_rounded;
    end
  end

  // History, entry k holds the beat taken k beats ago
  hist_entry_t [HistDepth-1:0] hist_q;

  always_ff @(posedge clk) begin
    if (flush) begin
      hist_q <= '0;
    end else if (token_q[HistStage].valid) begin
      hist_q[0] <= '{power: {power4_q, power3_q, power2_q, mag_q}, x: power_x_q};
      for (int k = 1; k < HistDepth; k++) begin
        hist_q[k] <= hist_q[k-1];
      end
    end
  end

  // Order pipeline, one order per clock for five clocks
  logic [$clog2(NumOrders)-1:0] order_index;
  logic order_valid;
  logic buffer_hist;
  logic [$clog2(NumOrders)-1:0] order_index_q;
  logic [$clog2(NumOrders)-1:0] product_index_q;
  logic [$clog2(NumOrders)-1:0] round_index_q;
  logic product_valid_q;
  logic round_valid_q;
  logic phi_valid_q;
  logic buffer_valid_q;

  always_comb begin
    order_valid = 1'b0;
    order_index = '0;
    buffer_hist = 1'b0;
    for (int k = 0; k < NumOrders; k++) begin
      if (token_q[OrderStage+k].valid) begin
        order_valid = 1'b1;
        order_index = ($clog2(NumOrders))'(k);
      end
      if (token_q[BufferStage+k].valid && token_q[BufferStage+k].hist) buffer_hist = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid_q <= 1'b0;
      round_valid_q   <= 1'b0;
      phi_valid_q     <= 1'b0;
      buffer_valid_q  <= 1'b0;
    end else if (flush) begin
      product_valid_q <= 1'b0;
      round_valid_q   <= 1'b0;
      phi_valid_q     <= 1'b0;
      buffer_valid_q  <= 1'b0;
    end else begin
      product_valid_q <= order_valid;
      round_valid_q   <= product_valid_q;
      phi_valid_q     <= round_valid_q;
      buffer_valid_q  <= phi_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (order_valid) begin
      order_index_q <= order_index;
    end
    if (product_valid_q) begin
      product_index_q <= order_index_q;
    end
    if (round_valid_q) begin
      round_index_q <= product_index_q;
    end
  end

  // Rounding constant 2^(14-s) and right shift 15-s of each order
  logic [ShiftWidth-1:0] product_shift;
  logic [ShiftWidth-1:0] round_shift;
  logic signed [ProductWidth-1:0] round_constant;

  always_comb begin
    product_shift = '0;
    round_shift   = '0;
    for (int k = 0; k < NumOrders; k++) begin
      if (product_index_q == ($clog2(NumOrders))'(k)) product_shift = order_shift[k];
      if (round_index_q == ($clog2(NumOrders))'(k)) round_shift = order_shift[k];
    end
  end
  assign round_constant = (product_shift == ShiftWidth'(PowerWidth)) ? '0 :
      ProductWidth'(1) << (PowerWidth - 1 - 32'(product_shift));

  // Branch datapaths
  logic [Branches-1:0] branch_clip;
  lbg_iq_t [Branches-1:0][NumOrders-1:0] buffer_q;

  for (genvar b = 0; b < Branches; b++) begin : g_branch
    lbg_iq_t                        select_x_q;
    power_t      [  HighPowers-1:0] select_power_q;
    logic        [OperandWidth-1:0] branch_factor_q;
    logic signed [ProductWidth-1:0] product_i_q;
    logic signed [ProductWidth-1:0] product_q_q;
    logic signed [ProductWidth-1:0] round_i_q;
    logic signed [ProductWidth-1:0] round_q_q;
    logic signed [ProductWidth-1:0] shifted_i;
    logic signed [ProductWidth-1:0] shifted_q;
    logic                           clip_i;
    logic                           clip_q;
    lbg_iq_t                        phi;
    lbg_iq_t                        phi_q;
    logic                           phi_clip_q;

    // Delayed sample and delayed powers
    always_ff @(posedge clk) begin
      if (token_q[SelectStage].valid) begin
        select_x_q     <= hist_q[x_delay[b]].x;
        select_power_q <= hist_q[mag_delay[b]].power;
      end
    end

    // Power of the order, 2^15 for order 1
    logic [OperandWidth-1:0] branch_factor;

    always_comb begin
      branch_factor = PowerOne;
      for (int k = 1; k < NumOrders; k++) begin
        if (order_index == ($clog2(NumOrders))'(k)) begin
          branch_factor = OperandWidth'(select_power_q[k-1]);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (order_valid) begin
        branch_factor_q <= branch_factor;
      end
    end

    // x * P, at most 2^30 in magnitude
    logic signed [ProductWidth-1:0] full_i;
    logic signed [ProductWidth-1:0] full_q;

    assign full_i = select_x_q.i * $signed({1'b0, branch_factor_q});
    assign full_q = select_x_q.q * $signed({1'b0, branch_factor_q});

    always_ff @(posedge clk) begin
      if (product_valid_q) begin
        product_i_q <= full_i;
        product_q_q <= full_q;
      end
    end

    // Rounding constant
    always_ff @(posedge clk) begin
      if (round_valid_q) begin
        round_i_q <= product_i_q + round_constant;
        round_q_q <= product_q_q + round_constant;
      end
    end

    // Shift and saturation
    assign shifted_i = round_i_q >>> (PowerWidth - 32'(round_shift));
    assign shifted_q = round_q_q >>> (PowerWidth - 32'(round_shift));
    assign clip_i = (shifted_i > ProductWidth'(SampleMax)) ||
        (shifted_i < ProductWidth'(SampleMin));
    assign clip_q = (shifted_q > ProductWidth'(SampleMax)) ||
        (shifted_q < ProductWidth'(SampleMin));

    always_comb begin
      phi.i = shifted_i[SampleWidth-1:0];
      phi.q = shifted_q[SampleWidth-1:0];
      if (clip_i) phi.i = shifted_i[ProductWidth-1] ? SampleMin : SampleMax;
      if (clip_q) phi.q = shifted_q[ProductWidth-1] ? SampleMin : SampleMax;
    end

    always_ff @(posedge clk) begin
      if (phi_valid_q) begin
        phi_q      <= phi;
        phi_clip_q <= clip_i || clip_q;
      end
    end

    assign branch_clip[b] = phi_clip_q;

    // Operand buffer, order 1 ends deepest
    always_ff @(posedge clk) begin
      if (buffer_valid_q) begin
        buffer_q[b][0] <= phi_q;
        for (int k = 1; k < NumOrders; k++) begin
          buffer_q[b][k] <= buffer_q[b][k-1];
        end
      end
    end
  end

  // Error sample of the operand buffer
  lbg_iq_t buffer_e_q;

  always_ff @(posedge clk) begin
    if (token_q[BufferStage].valid) begin
      buffer_e_q <= power_e_q;
    end
  end

  // Column 5b + p-1 is order p of branch b
  for (genvar b = 0; b < Branches; b++) begin : g_column
    for (genvar p = 0; p < NumOrders; p++) begin : g_order
      assign basis_accum_operand[b*NumOrders+p] = buffer_q[b][NumOrders-1-p];
    end
  end

  assign basis_accum_operand[Columns] = buffer_e_q;

  // Ring timing and the clip flag of samples
  logic clipped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clipped_q <= 1'b0;
    end else begin
      clipped_q <= !flush && buffer_valid_q && !buffer_hist && (|branch_clip);
    end
  end

  // LUT index of a sample, the top bits of its magnitude as the actuator takes them
  assign basis_accum_index_valid = token_q[PowerStage].valid && !token_q[PowerStage].hist;
  assign basis_accum_index = mag_q[PowerWidth-1-:LutIndexWidth];

  assign basis_accum_pre = token_q[PreStage].valid && !token_q[PreStage].hist;
  assign basis_accum_load = token_q[LoadStage].valid && !token_q[LoadStage].hist;
  assign basis_accum_last = token_q[LoadStage].last;
  assign basis_accum_clipped = clipped_q;

endmodule
