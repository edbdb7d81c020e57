// Bound checker of the GMP actuator: read timing, one half per sample, no read-write collision
module lbg_gmp_chk
  import lbg_pkg::*;
#(
    localparam int unsigned NumHalves  = 2,
    localparam int unsigned ActLatency = 36
) (
    input logic clk,
    input logic rst_n,

    input logic          chain_act_clear,
    input logic          cfr_act_valid,
    input lbg_beat_sel_t switcher_act_sel,

    input logic [NumBranches-1:0][NumHalves-1:0][Lanes-1:0] read_en,
    input logic [NumBranches-1:0][NumHalves-1:0]            write_en,

    input logic             act_blank_valid,
    input logic [Lanes-1:0] act_blank_blank,
    input logic [      1:0] act_chain_sat_count
);

  localparam int unsigned SelToRead = ActLutReadDelay - SwitchLead;
  localparam int unsigned SelToOut = ActLatency - SwitchLead;
  localparam int unsigned WarmupWidth = $clog2(ActLatency + 2);
  localparam logic [WarmupWidth-1:0] WarmupDone = WarmupWidth'(ActLatency + 1);

  // History of the inputs, index k is k clocks ago
  logic [ActLatency:1] valid_past_q;
  logic [ActLatency:1] clear_past_q;
  lbg_beat_sel_t [SelToOut:1] sel_past_q;
  logic [WarmupWidth-1:0] warmup_q;
  logic warm;

  // Synchronous reset, as rst_n also feeds disable iff
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_past_q <= '0;
      clear_past_q <= '0;
      warmup_q     <= '0;
    end else begin
      valid_past_q <= {valid_past_q[ActLatency-1:1], cfr_act_valid};
      clear_past_q <= {clear_past_q[ActLatency-1:1], chain_act_clear};
      if (warmup_q != WarmupDone) begin
        warmup_q <= warmup_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    sel_past_q <= {sel_past_q[SelToOut-1:1], switcher_act_sel};
  end

  assign warm = warmup_q == WarmupDone;

  // A beat survives unless a clear came while it was in the actuator
  logic read_due;
  logic out_due;

  assign read_due = valid_past_q[ActLutReadDelay] && !(|clear_past_q[ActLutReadDelay:1]);
  assign out_due  = valid_past_q[ActLatency] && !(|clear_past_q[ActLatency:1]);

  // Control outputs known
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(act_blank_valid));
  a_sat_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(act_chain_sat_count));
  a_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(read_en));
  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(write_en));

  // Output beat timing
  a_out_timing :
  assert property (@(posedge clk) disable iff (!rst_n) warm |-> act_blank_valid == out_due);

  a_sat_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      act_chain_sat_count <= 2'(Lanes) && (act_blank_valid || act_chain_sat_count == '0));

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane

    a_blank_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
        warm && act_blank_valid |-> act_blank_blank[lane] == sel_past_q[SelToOut][lane].blank);

    // One half per sample
    a_one_half :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(read_en[0][0][lane] && read_en[0][1][lane]));

    // Read exactly ActLutReadDelay clocks after the beat, in the half of its select
    for (genvar half = 0; half < NumHalves; half++) begin : g_half
      a_read_when_due :
      assert property (@(posedge clk) disable iff (!rst_n)
          warm && read_due && !sel_past_q[SelToRead][lane].blank
          && (sel_past_q[SelToRead][lane].half == 1'(half)) |-> read_en[0][half][lane]);

      a_read_only_when_due :
      assert property (@(posedge clk) disable iff (!rst_n)
          warm && read_en[0][half][lane] |-> read_due && !sel_past_q[SelToRead][lane].blank
          && (sel_past_q[SelToRead][lane].half == 1'(half)));
    end

  end

  for (genvar branch = 0; branch < NumBranches; branch++) begin : g_branch

    // Every branch of a sample reads the same half
    a_same_half :
    assert property (@(posedge clk) disable iff (!rst_n) read_en[branch] == read_en[0]);

    a_write_same :
    assert property (@(posedge clk) disable iff (!rst_n) write_en[branch] == write_en[0]);

    // No write into a half that is read on the same clock
    for (genvar half = 0; half < NumHalves; half++) begin : g_half
      a_no_collision :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(write_en[branch][half] && (|read_en[branch][half])));
    end

  end

  // Coverage of the cases the switcher relies on
  for (genvar half = 0; half < NumHalves; half++) begin : g_cover
    c_write_then_read :
    cover property (@(posedge clk) disable iff (!rst_n) write_en[0][half] ##1 (|read_en[0][half]));
    c_read_then_write :
    cover property (@(posedge clk) disable iff (!rst_n) (|read_en[0][half]) ##1 write_en[0][half]);
  end

  if (Lanes > 1) begin : g_split_cover
    c_lanes_split :
    cover property (@(posedge clk) disable iff (!rst_n) read_en[0][0][0] && read_en[0][1][Lanes-1]);
  end

endmodule
