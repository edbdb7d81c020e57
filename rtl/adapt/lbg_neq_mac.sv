// One complex MAC of the normal-equation accumulator with its bank of accumulator entries.
// In slot t of a frame it multiplies the operands at its ring taps into conj(a) * b, swapping
// the two where the pair wraps the ring, and adds the product into word t of its bank with a
// 48-bit saturating add split at bit 24. The bank is also the read port of the solver and is
// zeroed by the clear sweep.
module lbg_neq_mac
  import lbg_pkg::*;
  import lbg_adapt_pkg::*;
  import lbg_neq_pkg::*;
#(
    parameter int unsigned Mac = 0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  logic                       lead_valid,
    input  logic    [NeqSlotWidth-1:0] lead_slot,
    input  lbg_iq_t                    ring_first,
    input  lbg_iq_t                    ring_second,
    input  lbg_iq_t                    ring_third,
    input  logic                       sweep_valid,
    input  logic    [NeqSlotWidth-1:0] sweep_slot,
    input  logic                       read_valid,
    input  logic    [NeqSlotWidth-1:0] read_slot,
    output logic    [2*AccumWidth-1:0] mac_accum_read_data,
    output logic                       mac_accum_overflow
);

  localparam int unsigned Slots = neq_mac_slots(Mac);
  localparam int unsigned SwitchSlot = neq_switch_slot(Mac);
  localparam logic [NeqSlots-1:0] SwapMask = neq_swap_mask(Mac);
  // Slot numbers past the frame select zero
  localparam logic [(1 << NeqSlotWidth)-1:0] SwapSelect = (1 << NeqSlotWidth)'(SwapMask);
  localparam int unsigned ProductWidth = 2 * SampleWidth;
  localparam int unsigned LowWidth = AccumWidth / 2;
  localparam int unsigned HighWidth = AccumWidth - LowWidth;
  localparam int unsigned SumWidth = LowWidth + 2;
  localparam int unsigned ProductHighWidth = ProductWidth - LowWidth;
  localparam int unsigned PairHighWidth = ProductHighWidth + 1;
  localparam int unsigned TotalHighWidth = HighWidth + 2;
  localparam logic signed [TotalHighWidth-1:0] HighMax = TotalHighWidth'((1 << (HighWidth - 1)) - 1);
  localparam logic signed [TotalHighWidth-1:0] HighMin = -TotalHighWidth'(1 << (HighWidth - 1));
  localparam logic [AccumWidth-1:0] AccumMax = {1'b0, {(AccumWidth - 1) {1'b1}}};
  localparam logic [AccumWidth-1:0] AccumMin = {1'b1, {(AccumWidth - 1) {1'b0}}};

  typedef struct packed {
    logic signed [AccumWidth-1:0] im;
    logic signed [AccumWidth-1:0] re;
  } entry_t;

  // Slot controls, in the clock the ring shows the slot
  logic                    slot_valid_q;
  logic [NeqSlotWidth-1:0] slot_q;
  logic                    slot_third_q;
  logic                    slot_swap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
    end else begin
      slot_valid_q <= !flush && lead_valid && (32'(lead_slot) < Slots);
    end
  end

  always_ff @(posedge clk) begin
    if (lead_valid) begin
      slot_q       <= lead_slot;
      slot_third_q <= 32'(lead_slot) >= SwitchSlot;
      slot_swap_q  <= SwapSelect[lead_slot];
    end
  end

  // Operand registers
  lbg_iq_t                    second;
  lbg_iq_t                    operand_a_q;
  lbg_iq_t                    operand_b_q;
  logic                       operand_valid_q;
  logic    [NeqSlotWidth-1:0] operand_slot_q;

  assign second = slot_third_q ? ring_third : ring_second;

  always_ff @(posedge clk) begin
    if (slot_valid_q) begin
      operand_a_q    <= slot_swap_q ? second : ring_first;
      operand_b_q    <= slot_swap_q ? ring_first : second;
      operand_slot_q <= slot_q;
    end
  end

  // Products of conj(a) * b
  logic signed [ProductWidth-1:0] product_ii_q;
  logic signed [ProductWidth-1:0] product_qq_q;
  logic signed [ProductWidth-1:0] product_iq_q;
  logic signed [ProductWidth-1:0] product_qi_q;
  logic                           product_valid_q;
  logic        [NeqSlotWidth-1:0] product_slot_q;

  always_ff @(posedge clk) begin
    if (operand_valid_q) begin
      product_ii_q   <= operand_a_q.i * operand_b_q.i;
      product_qq_q   <= operand_a_q.q * operand_b_q.q;
      product_iq_q   <= operand_a_q.i * operand_b_q.q;
      product_qi_q   <= operand_a_q.q * operand_b_q.i;
      product_slot_q <= operand_slot_q;
    end
  end

  // Bank read of the word the products go to
  entry_t                    bank_read_data;
  logic                      bank_read_en;
  logic   [NeqSlotWidth-1:0] bank_read_addr;

  assign bank_read_en   = operand_valid_q || read_valid;
  assign bank_read_addr = operand_valid_q ? operand_slot_q : read_slot;

  // Low halves, re = ii + qq and im = iq - qi with the subtrahend inverted plus one
  logic        [ ProductWidth-1:0] product_qi_inverted;
  logic        [     SumWidth-1:0] low_re;
  logic        [     SumWidth-1:0] low_im;
  logic signed [PairHighWidth-1:0] pair_re;
  logic signed [PairHighWidth-1:0] pair_im;

  assign product_qi_inverted = ~product_qi_q;
  assign low_re = SumWidth'(bank_read_data.re[LowWidth-1:0]) +
      SumWidth'(product_ii_q[LowWidth-1:0]) + SumWidth'(product_qq_q[LowWidth-1:0]);
  assign low_im = SumWidth'(bank_read_data.im[LowWidth-1:0]) +
      SumWidth'(product_iq_q[LowWidth-1:0]) + SumWidth'(product_qi_inverted[LowWidth-1:0]) +
      SumWidth'(1);
  assign pair_re = PairHighWidth'($signed(
      product_ii_q[ProductWidth-1:LowWidth]
  )) + PairHighWidth'($signed(
      product_qq_q[ProductWidth-1:LowWidth]
  ));
  assign pair_im = PairHighWidth'($signed(
      product_iq_q[ProductWidth-1:LowWidth]
  )) + PairHighWidth'($signed(
      product_qi_inverted[ProductWidth-1:LowWidth]
  ));

  logic        [     SumWidth-1:0] low_re_q;
  logic        [     SumWidth-1:0] low_im_q;
  logic signed [PairHighWidth-1:0] pair_re_q;
  logic signed [PairHighWidth-1:0] pair_im_q;
  logic signed [    HighWidth-1:0] old_re_q;
  logic signed [    HighWidth-1:0] old_im_q;
  logic                            low_valid_q;
  logic        [ NeqSlotWidth-1:0] low_slot_q;

  always_ff @(posedge clk) begin
    if (product_valid_q) begin
      low_re_q   <= low_re;
      low_im_q   <= low_im;
      pair_re_q  <= pair_re;
      pair_im_q  <= pair_im;
      old_re_q   <= bank_read_data.re[AccumWidth-1:LowWidth];
      old_im_q   <= bank_read_data.im[AccumWidth-1:LowWidth];
      low_slot_q <= product_slot_q;
    end
  end

  // High halves with the registered carry, then saturation
  logic signed [TotalHighWidth-1:0] high_re;
  logic signed [TotalHighWidth-1:0] high_im;
  logic                             overflow_re;
  logic                             overflow_im;
  entry_t                           sum;

  assign high_re = TotalHighWidth'(old_re_q) + TotalHighWidth'(pair_re_q) +
      TotalHighWidth'({1'b0, low_re_q[SumWidth-1:LowWidth]});
  assign high_im = TotalHighWidth'(old_im_q) + TotalHighWidth'(pair_im_q) +
      TotalHighWidth'({1'b0, low_im_q[SumWidth-1:LowWidth]});
  assign overflow_re = (high_re > HighMax) || (high_re < HighMin);
  assign overflow_im = (high_im > HighMax) || (high_im < HighMin);

  always_comb begin
    sum.re = {high_re[HighWidth-1:0], low_re_q[LowWidth-1:0]};
    sum.im = {high_im[HighWidth-1:0], low_im_q[LowWidth-1:0]};
    if (overflow_re) sum.re = high_re[TotalHighWidth-1] ? AccumMin : AccumMax;
    if (overflow_im) sum.im = high_im[TotalHighWidth-1] ? AccumMin : AccumMax;
  end

  // Bank write, the sweep writes zero and takes the port
  logic                      bank_write_en;
  logic   [NeqSlotWidth-1:0] bank_write_addr;
  entry_t                    bank_write_data;

  logic                      sweep_here;

  assign sweep_here = sweep_valid && (32'(sweep_slot) < Slots);
  assign bank_write_en = sweep_here || (low_valid_q && !sweep_valid);
  assign bank_write_addr = sweep_valid ? sweep_slot : low_slot_q;
  assign bank_write_data = sweep_valid ? '0 : sum;

  lbg_ram_1r1w #(
      .Depth(Slots),
      .Width(2 * AccumWidth)
  ) u_bank (
      .clk       (clk),
      .write_en  (bank_write_en),
      .write_addr(bank_write_addr),
      .write_data(bank_write_data),
      .read_en   (bank_read_en),
      .read_addr (bank_read_addr),
      .read_data (bank_read_data)
  );

  assign mac_accum_read_data = bank_read_data;

  // Stage valids and the overflow event
  logic overflow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_valid_q <= 1'b0;
      product_valid_q <= 1'b0;
      low_valid_q     <= 1'b0;
      overflow_q      <= 1'b0;
    end else begin
      operand_valid_q <= !flush && slot_valid_q;
      product_valid_q <= !flush && operand_valid_q;
      low_valid_q     <= !flush && product_valid_q;
      overflow_q      <= !flush && low_valid_q && (overflow_re || overflow_im);
    end
  end

  assign mac_accum_overflow = overflow_q;

endmodule
