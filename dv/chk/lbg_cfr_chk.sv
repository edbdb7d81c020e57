// Allocation and pipeline invariants of one CFR stage
module lbg_cfr_chk
  import lbg_pkg::*;
#(
    parameter int unsigned Cpgs = CpgsPerStage,
    parameter int unsigned StageLatency = 39
) (
    input logic            clk,
    input logic            rst_n,
    input logic            clear,
    input logic            in_valid,
    input logic            out_valid,
    input logic            request,
    input logic [Cpgs-1:0] grant,
    input logic [Cpgs-1:0] cpg_free,
    input logic [Cpgs-1:0] cpg_busy,
    input logic            walk_valid,
    input logic            walk_enable,
    input logic [     1:0] drop_count,
    input logic            pulse_write_en,
    input logic            pulse_read_en
);

  // Checks start on the first clock after reset, since flops may start from any value
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Shadow of the beat valid, so every input beat leaves exactly StageLatency clocks later
  logic [StageLatency:1] shadow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= '0;
    end else if (clear) begin
      shadow_q <= '0;
    end else begin
      shadow_q <= {shadow_q[StageLatency-1:1], in_valid};
    end
  end

  // Lowest free CPG, one per clock
  logic [Cpgs-1:0] lowest_free;

  assign lowest_free = cpg_free & (~cpg_free + 1'b1);

  grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) $onehot0(grant));

  grant_only_free :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) (grant & ~cpg_free) == '0);

  grant_lowest_free :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
                   request && (cpg_free != '0) |-> grant == lowest_free);

  grant_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) !request |-> grant == '0);

  drop_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) drop_count <= 2'(Lanes));

  output_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) out_valid == shadow_q[StageLatency]);

  output_known :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) !$isunknown(out_valid));

  // The pulse changes or is read only while no beat walks it
  pulse_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
                   pulse_write_en |-> !(walk_valid && walk_enable && (cpg_busy != '0)));

  pulse_read_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
                   pulse_read_en |-> !(walk_valid && walk_enable && cpg_busy[0]));

  cov_cfr_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n || !active_q) request && (cpg_free == '0));

  cover_two_dropped :
  cover property (@(posedge clk) disable iff (!rst_n || !active_q) drop_count == 2'd2);

endmodule
