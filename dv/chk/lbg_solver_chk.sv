// Port rules and internal invariants of lbg_solver
module lbg_solver_chk
  import lbg_adapt_pkg::*;
#(
    parameter int unsigned NumVregs  = 13,
    parameter int unsigned LaneWidth = 6,
    parameter int unsigned VregWidth = 4
) (
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic                                                      adapt_solver_start,
    input logic                                                      adapt_solver_abort,
    input lbg_accum_rd_req_t                                         solver_accum_rd_req,
    input lbg_accum_rd_rsp_t                                         accum_solver_rd_rsp,
    input lbg_fma_req_t                                              solver_fma_req,
    input lbg_fma_rsp_t                                              fma_solver_rsp,
    input logic                                                      solver_adapt_done,
    input logic                                                      solver_adapt_pivot_fail,
    input logic                                                      solver_adapt_nonfinite,
    input logic                                                      solver_adapt_busy,
    input lbg_cfp32_t        [           NumBasis-1:0]               solver_compiler_coef,
    // Internal state
    input logic                                                      queue_push,
    input logic                                                      queue_full,
    input logic                                                      ram_read,
    input logic                                                      ram_write,
    input logic                                                      accum_due,
    input logic                                                      vreg_write,
    input logic              [          VregWidth-1:0]               vreg_write_reg,
    input logic              [          LaneWidth-1:0]               vreg_write_lane,
    input logic              [           NumVregs-1:0][NumBasis-1:0] pending,
    input logic                                                      flight_valid,
    input logic              [        FmaTagWidth-1:0]               flight_tag,
    input logic                                                      swap_written,
    input logic              [          LaneWidth-1:0]               swap_lane,
    input logic                                                      head_valid,
    input logic                                                      head_reads_swap_x,
    input logic              [          LaneWidth-1:0]               head_x_lane,
    input logic                                                      head_reads_swap_y,
    input logic              [          LaneWidth-1:0]               head_y_lane,
    input logic                                                      read_stage_reads_swap_x,
    input logic              [          LaneWidth-1:0]               read_stage_x_lane,
    input logic                                                      read_stage_reads_swap_y,
    input logic              [          LaneWidth-1:0]               read_stage_y_lane,
    // Vector RAM ports and the queue head as it leaves
    input logic                                                      vreg_clear,
    input logic                                                      head_pop,
    input logic                                                      head_to_vreg,
    input logic              [          VregWidth-1:0]               head_dest_reg,
    input logic              [          LaneWidth-1:0]               head_dest_lane,
    input logic                                                      vreg_read_x,
    input logic              [LaneWidth+VregWidth-1:0]               vreg_read_x_addr,
    input logic                                                      vreg_read_y,
    input logic              [LaneWidth+VregWidth-1:0]               vreg_read_y_addr
);

  // Vector RAM words are {lane, register}
  logic [VregWidth-1:0] vreg_read_x_reg;
  logic [LaneWidth-1:0] vreg_read_x_lane;
  logic [VregWidth-1:0] vreg_read_y_reg;
  logic [LaneWidth-1:0] vreg_read_y_lane;

  assign {vreg_read_x_lane, vreg_read_x_reg} = vreg_read_x_addr;
  assign {vreg_read_y_lane, vreg_read_y_reg} = vreg_read_y_addr;

  // No solve takes longer, for any FmaLatency from 8 to 16 and refine_steps = 3
  localparam int unsigned SolveClockBound = 260000;
  localparam int unsigned CountWidth = 20;

  // Requests delayed by their latencies, the expected tag and the operations in flight. The
  // reset is sampled here because the properties are disabled by the same signal.
  logic [      FmaLatency:1]                  fma_sent_q;
  logic [      FmaLatency:1][FmaTagWidth-1:0] fma_tag_q;
  logic [AccumReadLatency:1]                  read_sent_q;
  logic [   FmaTagWidth-1:0]                  next_tag_q;
  logic [    CountWidth-1:0]                  in_flight_q;
  logic [    CountWidth-1:0]                  busy_clocks_q;
  logic                                       aborted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fma_sent_q    <= '0;
      read_sent_q   <= '0;
      next_tag_q    <= '0;
      in_flight_q   <= '0;
      busy_clocks_q <= '0;
      aborted_q     <= 1'b0;
    end else begin
      fma_sent_q <= {fma_sent_q[FmaLatency-1:1], solver_fma_req.valid};
      read_sent_q <= {read_sent_q[AccumReadLatency-1:1], solver_accum_rd_req.valid};
      in_flight_q <= in_flight_q + CountWidth'(solver_fma_req.valid) -
          CountWidth'(fma_sent_q[FmaLatency]);
      if (adapt_solver_start && !solver_adapt_busy) begin
        next_tag_q <= '0;
        aborted_q  <= 1'b0;
      end else if (solver_fma_req.valid) begin
        next_tag_q <= next_tag_q + 1'b1;
      end
      if (adapt_solver_abort && solver_adapt_busy) begin
        aborted_q <= 1'b1;
      end
      busy_clocks_q <= solver_adapt_busy ? busy_clocks_q + 1'b1 : '0;
    end
    fma_tag_q <= {fma_tag_q[FmaLatency-1:1], solver_fma_req.tag};
  end

  // Known control
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        solver_adapt_busy,
        solver_adapt_done,
        solver_adapt_pivot_fail,
        solver_fma_req.valid,
        solver_accum_rd_req.valid
      }
  ))
  else $error("lbg_solver: unknown control output");

  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) solver_fma_req.valid |-> !$isunknown(
      solver_fma_req
  ))
  else $error("lbg_solver: unknown operand or tag in an FMA issue");

  // FMA issue rules
  a_issue_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n) solver_fma_req.valid |-> solver_adapt_busy)
  else $error("lbg_solver: FMA issue while not busy");

  a_issue_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      solver_fma_req.valid |-> solver_fma_req.tag == next_tag_q)
  else $error("lbg_solver: FMA tag %0d, expected %0d", solver_fma_req.tag, next_tag_q);

  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      fma_sent_q[FmaLatency] |-> fma_solver_rsp.valid &&
      (fma_solver_rsp.tag == fma_tag_q[FmaLatency]))
  else $error("lbg_solver: issued tag not answered exactly %0d clocks later", FmaLatency);

  a_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      fma_solver_rsp.valid && solver_adapt_busy |-> fma_sent_q[FmaLatency])
  else $error("lbg_solver: FMA result without an issue %0d clocks earlier", FmaLatency);

  a_flight_matches_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      fma_sent_q[FmaLatency] |-> flight_valid && (flight_tag == fma_solver_rsp.tag))
  else $error("lbg_solver: result does not meet its destination record");

  // Accumulator read port
  a_read_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      solver_accum_rd_req.valid |-> solver_adapt_busy)
  else $error("lbg_solver: accumulator read while not busy");

  a_read_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      solver_accum_rd_req.valid |-> 32'(solver_accum_rd_req.index) < AccumEntries)
  else $error("lbg_solver: accumulator read of entry %0d", solver_accum_rd_req.index);

  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_sent_q[AccumReadLatency] |-> accum_solver_rd_rsp.valid)
  else $error("lbg_solver: accumulator read not answered %0d clocks later", AccumReadLatency);

  a_read_meets_data :
  assert property (@(posedge clk) disable iff (!rst_n) accum_due |-> accum_solver_rd_rsp.valid)
  else $error("lbg_solver: accumulator data due without a response");

  // Start, busy and done
  a_start_takes :
  assert property (@(posedge clk) disable iff (!rst_n)
      adapt_solver_start && !solver_adapt_busy |=> solver_adapt_busy)
  else $error("lbg_solver: start not taken");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) solver_adapt_done |=> !solver_adapt_done)
  else $error("lbg_solver: done longer than one clock");

  a_done_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) solver_adapt_done |-> !solver_adapt_busy)
  else $error("lbg_solver: busy in the done clock");

  a_done_ends_solve :
  assert property (@(posedge clk) disable iff (!rst_n) solver_adapt_done |-> $past(
      solver_adapt_busy
  ))
  else $error("lbg_solver: done without a solve");

  a_done_all_returned :
  assert property (@(posedge clk) disable iff (!rst_n) solver_adapt_done |-> (in_flight_q == '0))
  else $error("lbg_solver: done with %0d FMA results outstanding", in_flight_q);

  a_fail_with_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      solver_adapt_pivot_fail |-> solver_adapt_done)
  else $error("lbg_solver: pivot_fail without done");

  // Non-finite flag: done clock of a solve without pivot failure, and exactly when a shown
  // coefficient component has the exponent field 255
  logic coef_nonfinite;

  always_comb begin
    coef_nonfinite = 1'b0;
    for (int c = 0; c < NumBasis; c++) begin
      coef_nonfinite = coef_nonfinite || (&solver_compiler_coef[c].re[30:23]) ||
          (&solver_compiler_coef[c].im[30:23]);
    end
  end

  a_nonfinite_with_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      solver_adapt_nonfinite |-> solver_adapt_done && !solver_adapt_pivot_fail)
  else $error("lbg_solver: nonfinite outside the done clock of a solve");

  a_nonfinite_matches_coef :
  assert property (@(posedge clk) disable iff (!rst_n)
      solver_adapt_done && !solver_adapt_pivot_fail |-> solver_adapt_nonfinite == coef_nonfinite)
  else
    $error(
        "lbg_solver: nonfinite %0d, coefficients non-finite %0d",
        solver_adapt_nonfinite,
        coef_nonfinite
    );

  a_busy_ends :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      solver_adapt_busy
  ) |-> solver_adapt_done || aborted_q)
  else $error("lbg_solver: busy fell without done or abort");

  a_busy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) busy_clocks_q < CountWidth'(SolveClockBound))
  else $error("lbg_solver: solve longer than %0d clocks", SolveClockBound);

  a_coef_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !solver_adapt_busy && !adapt_solver_start |=> $stable(
      solver_compiler_coef
  ))
  else $error("lbg_solver: coefficients changed while idle");

  a_coef_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      adapt_solver_start && !solver_adapt_busy |=> (solver_compiler_coef == '0))
  else $error("lbg_solver: coefficients not cleared by the start");

  // Internal invariants
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_full)
  else $error("lbg_solver: operation pushed into a full issue queue");

  a_ram_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_read && ram_write))
  else $error("lbg_solver: factor RAM read and store in one clock");

  a_result_was_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      vreg_write |-> pending[vreg_write_reg][vreg_write_lane])
  else
    $error(
        "lbg_solver: result for register %0d lane %0d that was not pending",
        vreg_write_reg,
        vreg_write_lane
    );

  // The swap flag is read in stage 1 and written in stage 3, so neither stage 1 nor stage 2
  // may hold a reader of the lane whose flag is being written
  a_swap_written_before_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap_written |->
      !(head_valid && head_reads_swap_x && (head_x_lane == swap_lane)) &&
      !(head_valid && head_reads_swap_y && (head_y_lane == swap_lane)) &&
      !(read_stage_reads_swap_x && (read_stage_x_lane == swap_lane)) &&
      !(read_stage_reads_swap_y && (read_stage_y_lane == swap_lane)))
  else $error("lbg_solver: swap flag of lane %0d read while it is written", swap_lane);

  // Writes not yet in the vector RAM, kept apart from the design's scoreboard: set as the
  // operation leaves the queue and cleared in the clock that writes its result. A dropped
  // operation stays set until the next start, as in the design.
  localparam int unsigned VregSlots = 1 << VregWidth;
  localparam int unsigned LaneSlots = 1 << LaneWidth;

  logic [VregSlots-1:0][LaneSlots-1:0] unwritten_q;

  always_ff @(posedge clk) begin
    if (!rst_n || vreg_clear) begin
      unwritten_q <= '0;
    end else begin
      if (vreg_write) begin
        unwritten_q[vreg_write_reg][vreg_write_lane] <= 1'b0;
      end
      if (head_pop && head_to_vreg) begin
        unwritten_q[head_dest_reg][head_dest_lane] <= 1'b1;
      end
    end
  end

  // Reads in the first clock that the scoreboard allows, the clock after their word was
  // written, counted per solve for the unit testbench's log
  logic                        last_write_q;
  logic        [VregWidth-1:0] last_write_reg_q;
  logic        [LaneWidth-1:0] last_write_lane_q;
  int unsigned                 first_read_x_q;
  int unsigned                 first_read_y_q;
  int unsigned                 first_read_swap_q;
  int unsigned                 first_dest_q;
  logic                        x_follows_write;
  logic                        y_follows_write;
  logic                        dest_follows_write;

  assign x_follows_write = vreg_read_x && last_write_q && (vreg_read_x_reg == last_write_reg_q) &&
      (vreg_read_x_lane == last_write_lane_q);
  assign y_follows_write = vreg_read_y && last_write_q && (vreg_read_y_reg == last_write_reg_q) &&
      (vreg_read_y_lane == last_write_lane_q);
  assign dest_follows_write = head_pop && head_to_vreg && last_write_q &&
      (head_dest_reg == last_write_reg_q) && (head_dest_lane == last_write_lane_q);

  always_ff @(posedge clk) begin
    last_write_q      <= rst_n && vreg_write;
    last_write_reg_q  <= vreg_write_reg;
    last_write_lane_q <= vreg_write_lane;
    if (!rst_n || vreg_clear) begin
      first_read_x_q    <= 0;
      first_read_y_q    <= 0;
      first_read_swap_q <= 0;
      first_dest_q      <= 0;
    end else begin
      if (x_follows_write && !head_reads_swap_x) begin
        first_read_x_q <= first_read_x_q + 1;
      end
      if (y_follows_write && !head_reads_swap_y) begin
        first_read_y_q <= first_read_y_q + 1;
      end
      if ((x_follows_write && head_reads_swap_x) || (y_follows_write && head_reads_swap_y)) begin
        first_read_swap_q <= first_read_swap_q + 1;
      end
      if (dest_follows_write) begin
        first_dest_q <= first_dest_q + 1;
      end
    end
  end

  a_read_not_pending_x :
  assert property (@(posedge clk) disable iff (!rst_n)
      vreg_read_x |-> !unwritten_q[vreg_read_x_reg][vreg_read_x_lane])
  else
    $error(
        "lbg_solver: port X reads register %0d lane %0d before its write",
        vreg_read_x_reg,
        vreg_read_x_lane
    );

  a_read_not_pending_y :
  assert property (@(posedge clk) disable iff (!rst_n)
      vreg_read_y |-> !unwritten_q[vreg_read_y_reg][vreg_read_y_lane])
  else
    $error(
        "lbg_solver: port Y reads register %0d lane %0d before its write",
        vreg_read_y_reg,
        vreg_read_y_lane
    );

  a_one_write_per_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_pop && head_to_vreg |-> !unwritten_q[head_dest_reg][head_dest_lane])
  else
    $error(
        "lbg_solver: second write to register %0d lane %0d issued before the first",
        head_dest_reg,
        head_dest_lane
    );

  a_write_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      vreg_write |-> unwritten_q[vreg_write_reg][vreg_write_lane])
  else
    $error(
        "lbg_solver: write to register %0d lane %0d that no operation issued",
        vreg_write_reg,
        vreg_write_lane
    );

endmodule
