// Register file, scoreboard and FMA issue of the solver
//
// The head of the issue queue leaves when its register operands and its destination have no
// result pending, reading both ports from the register file on the way. The next clock forms
// the three FMA operands, checks the pivot, and registers the request together with its
// destination, which travels beside the FMA for exactly FmaLatency clocks so that each result
// is written back into its lane, or handed to the RAM store and the coefficient outputs.
module lbg_solver_issue
  import lbg_adapt_pkg::*;
  import lbg_solver_pkg::*;
  import lbg_solver_seed_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              solver_issue_clear,
    input  logic                                              solver_issue_flush,
    input  lbg_fp32_t                                         solver_issue_lambda,
    input  lbg_fp32_t                                         solver_issue_step,
    input  lbg_fp32_t                                         solver_issue_threshold,
    input  logic               [NumBasis-1:0][ShiftWidth-1:0] solver_issue_shift,
    input  logic                                              queue_issue_empty,
    input  lbg_solver_queued_t                                queue_issue_head,
    output logic                                              issue_queue_pop,
    output lbg_fma_req_t                                      solver_fma_req,
    input  lbg_fma_rsp_t                                      fma_solver_rsp,
    output lbg_solver_wb_t                                    issue_solver_wb,
    output logic                                              issue_solver_pivot_fail,
    output logic                                              issue_solver_idle,
    output logic                                              issue_solver_store_due,
    output lbg_fp32_t          [NumBasis-1:0]                 issue_solver_diag_high,
    output lbg_fp32_t          [NumBasis-1:0]                 issue_solver_diag_low
);

  localparam int unsigned ExpWidth = 8;
  localparam int unsigned MagWidth = Fp32Width - 1;
  localparam int unsigned FractionWidth = 23;
  localparam logic [ExpWidth-1:0] ExpMax = 8'hFF;
  localparam logic [ExpWidth-1:0] PivotExpLimit = 8'd252;
  localparam logic [ExpWidth-1:0] SeedExpBase = 8'd253;
  localparam logic [ExpWidth-1:0] ExpBias = 8'd127;

  // Register file and scoreboard. The file is flops, because a clock can read two lanes and
  // write another, which no RAM macro offers.
  lbg_fp32_t [NumVregs-1:0][NumBasis-1:0] vreg_q;
  logic      [NumVregs-1:0][NumBasis-1:0] pending_q;
  logic      [NumBasis-1:0]               swap_q;

  // Read views padded to the whole index range, so that no select leaves its array
  localparam int unsigned LaneSlots = 1 << LaneWidth;
  localparam int unsigned VregSlots = 1 << VregWidth;

  typedef lbg_fp32_t [LaneSlots-1:0] lane_row_t;

  lane_row_t [VregSlots-1:0]                 vreg_view;
  logic      [VregSlots-1:0][ LaneSlots-1:0] pending_view;
  logic      [LaneSlots-1:0]                 swap_view;
  logic      [LaneSlots-1:0][ShiftWidth-1:0] shift_view;

  always_comb begin
    for (int v = 0; v < VregSlots; v++) begin
      vreg_view[v]    = '0;
      pending_view[v] = '0;
      if (v < NumVregs) begin
        for (int l = 0; l < NumBasis; l++) begin
          vreg_view[v][l] = vreg_q[v][l];
        end
        pending_view[v][NumBasis-1:0] = pending_q[v];
      end
    end
    swap_view                = '0;
    swap_view[NumBasis-1:0]  = swap_q;
    shift_view               = '0;
    shift_view[NumBasis-1:0] = solver_issue_shift;
  end

  // Issue stage 1: the queue head
  lbg_solver_op_t head_op;
  lbg_vreg_t      x_vreg;
  lbg_vreg_t      y_vreg;
  logic           x_blocked;
  logic           y_blocked;
  logic           dest_blocked;
  logic           ready;

  // Issue stage 2
  logic           stage_valid_q;
  lbg_solver_op_t stage_op_q;
  lbg_fp32_t      stage_x_q;
  lbg_fp32_t      stage_y_q;
  lbg_fp32_t      stage_ram_q;
  lbg_fp32_t      stage_accum_q;
  logic           stage_to_vreg;

  assign head_op = queue_issue_head.op;
  assign stage_to_vreg = stage_valid_q && (stage_op_q.dest == DestVreg);

  // The swap flag of a Max/Min operation is written in stage 2, and the operations that read it
  // come a whole vector later, so stage 1 always sees it written
  assign x_vreg = (head_op.x.swap && swap_view[head_op.x.lane]) ? head_op.x.alt : head_op.x.vreg;
  assign y_vreg = (head_op.y.swap && swap_view[head_op.y.lane]) ? head_op.y.alt : head_op.y.vreg;

  // A lane is busy while a result is pending for it, including the operation in stage 2
  function automatic logic lane_busy(input lbg_vreg_t vreg, input lbg_lane_t lane,
                                     input logic [VregSlots-1:0][LaneSlots-1:0] pending,
                                     input logic stage_writes, input lbg_vreg_t stage_vreg,
                                     input lbg_lane_t stage_lane);
    lane_busy = pending[vreg][lane] || (stage_writes && (stage_vreg == vreg) &&
        (stage_lane == lane));
  endfunction

  assign x_blocked = head_op.x.used && lane_busy(
      x_vreg,
      head_op.x.lane,
      pending_view,
      stage_to_vreg,
      stage_op_q.dest_vreg,
      stage_op_q.dest_lane
  );
  assign y_blocked = head_op.y.used && lane_busy(
      y_vreg,
      head_op.y.lane,
      pending_view,
      stage_to_vreg,
      stage_op_q.dest_vreg,
      stage_op_q.dest_lane
  );
  assign dest_blocked = (head_op.dest == DestVreg) && lane_busy(
      head_op.dest_vreg,
      head_op.dest_lane,
      pending_view,
      stage_to_vreg,
      stage_op_q.dest_vreg,
      stage_op_q.dest_lane
  );

  assign ready = !queue_issue_empty && !solver_issue_flush && !x_blocked && !y_blocked &&
      !dest_blocked;
  assign issue_queue_pop = ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= ready;
    end
  end

  // Stage 2 data follow stage_valid_q and need no enable
  always_ff @(posedge clk) begin
    stage_op_q    <= head_op;
    stage_x_q     <= vreg_view[x_vreg][head_op.x.lane];
    stage_y_q     <= vreg_view[y_vreg][head_op.y.lane];
    stage_ram_q   <= queue_issue_head.ram_data;
    stage_accum_q <= queue_issue_head.accum_data;
  end

  // Operand formation
  logic      stage_swap;
  lbg_fp32_t seed;
  lbg_fp32_t pow2;
  lbg_fp32_t operand_a;
  lbg_fp32_t operand_b;
  lbg_fp32_t operand_c;

  assign stage_swap = stage_y_q[MagWidth-1:0] > stage_x_q[MagWidth-1:0];

  // Seed of port X, biased exponent 253 - E and nine table bits below the leading one
  assign seed = {
    1'b0,
    SeedExpBase - stage_x_q[FractionWidth+:ExpWidth],
    SeedFraction[stage_x_q[FractionWidth-1-:SeedIndexWidth]],
    (FractionWidth - SeedFractionWidth)'(0)
  };

  assign pow2 = {1'b0, ExpBias + ExpWidth'(shift_view[stage_op_q.dest_lane]), FractionWidth'(0)};

  function automatic lbg_fp32_t operand(
      input lbg_solver_operand_t sel, input lbg_fp32_t x, input lbg_fp32_t y, input lbg_fp32_t ram,
      input lbg_fp32_t accum, input lbg_fp32_t lambda, input lbg_fp32_t step,
      input lbg_fp32_t seed_value, input lbg_fp32_t pow2_value, input logic swap);
    lbg_fp32_t value;
    unique case (sel.src)
      SrcX:         value = x;
      SrcY:         value = y;
      SrcRam:       value = ram;
      SrcAccum:     value = accum;
      SrcOne:       value = Fp32One;
      SrcMinusZero: value = Fp32MinusZero;
      SrcLambda:    value = lambda;
      SrcStep:      value = step;
      SrcSeed:      value = seed_value;
      SrcPow2:      value = pow2_value;
      SrcMax:       value = swap ? y : x;
      SrcMin:       value = swap ? x : y;
      default:      value = Fp32PlusZero;
    endcase
    operand = {value[Fp32Width-1] ^ sel.neg, value[Fp32Width-2:0]};
  endfunction

  assign operand_a = operand(
      stage_op_q.a,
      stage_x_q,
      stage_y_q,
      stage_ram_q,
      stage_accum_q,
      solver_issue_lambda,
      solver_issue_step,
      seed,
      pow2,
      stage_swap
  );
  assign operand_b = operand(
      stage_op_q.b,
      stage_x_q,
      stage_y_q,
      stage_ram_q,
      stage_accum_q,
      solver_issue_lambda,
      solver_issue_step,
      seed,
      pow2,
      stage_swap
  );
  assign operand_c = operand(
      stage_op_q.c,
      stage_x_q,
      stage_y_q,
      stage_ram_q,
      stage_accum_q,
      solver_issue_lambda,
      solver_issue_step,
      seed,
      pow2,
      stage_swap
  );

  // Pivot check: positive normal below 2^126 and above the threshold. A threshold with its
  // sign set lies below every such pivot, and a NaN threshold lies below none.
  logic pivot_pass;
  logic threshold_nan;
  logic threshold_below;
  logic pivot_fail;

  assign threshold_nan = (solver_issue_threshold[FractionWidth+:ExpWidth] == ExpMax) &&
      (solver_issue_threshold[FractionWidth-1:0] != '0);
  assign threshold_below = !threshold_nan && (solver_issue_threshold[Fp32Width-1] ||
      (solver_issue_threshold[MagWidth-1:0] < stage_x_q[MagWidth-1:0]));
  assign pivot_pass = !stage_x_q[Fp32Width-1] && (stage_x_q[FractionWidth+:ExpWidth] != '0) &&
      (stage_x_q[FractionWidth+:ExpWidth] <= PivotExpLimit) && threshold_below;
  assign pivot_fail = stage_valid_q && stage_op_q.pivot_check && !pivot_pass;

  // Request and its destination
  logic                                 issue;
  logic               [FmaTagWidth-1:0] tag_q;
  logic                                 req_valid_q;
  logic               [FmaTagWidth-1:0] req_tag_q;
  lbg_fp32_t                            req_a_q;
  lbg_fp32_t                            req_b_q;
  lbg_fp32_t                            req_c_q;
  logic                                 flight_valid_q[FmaLatency+1];
  lbg_solver_flight_t                   flight_q      [FmaLatency+1];

  assign issue = stage_valid_q && !solver_issue_flush && !pivot_fail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      tag_q       <= '0;
      for (int s = 0; s <= FmaLatency; s++) begin
        flight_valid_q[s] <= 1'b0;
      end
    end else begin
      req_valid_q       <= issue;
      flight_valid_q[0] <= issue;
      for (int s = 1; s <= FmaLatency; s++) begin
        flight_valid_q[s] <= flight_valid_q[s-1];
      end
      if (solver_issue_clear) begin
        tag_q <= '0;
      end else if (issue) begin
        tag_q <= tag_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    req_tag_q <= tag_q;
    req_a_q <= operand_a;
    req_b_q <= operand_b;
    req_c_q <= operand_c;
    flight_q[0] <= '{
        valid: 1'b1,
        tag: tag_q,
        dest: stage_op_q.dest,
        vreg: stage_op_q.dest_vreg,
        lane: stage_op_q.dest_lane,
        ram_addr: stage_op_q.ram_addr
    };
    for (int s = 1; s <= FmaLatency; s++) begin
      flight_q[s] <= flight_q[s-1];
    end
  end

  assign solver_fma_req = '{
          valid: req_valid_q,
          tag: req_tag_q,
          a: req_a_q,
          b: req_b_q,
          c: req_c_q
      };

  // Write-back
  lbg_solver_flight_t returning;
  logic               write_vreg;

  always_comb begin
    returning       = flight_q[FmaLatency];
    returning.valid = flight_valid_q[FmaLatency];
  end

  assign write_vreg = returning.valid && fma_solver_rsp.valid && (returning.dest == DestVreg);

  always_ff @(posedge clk) begin
    for (int v = 0; v < NumVregs; v++) begin
      for (int l = 0; l < NumBasis; l++) begin
        if (write_vreg && (returning.vreg == VregWidth'(v)) && (returning.lane == LaneWidth'(l)))
        begin
          vreg_q[v][l] <= fma_solver_rsp.result;
        end
      end
    end
  end

  // Pending bits, set as an operation leaves stage 2 and cleared by its result. The set comes
  // from the stage flops alone to keep the wide enable off the pivot compare, so an operation
  // that a flush or a failed pivot drops leaves its bit set until the next start clears all.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      swap_q    <= '0;
    end else if (solver_issue_clear) begin
      pending_q <= '0;
      swap_q    <= '0;
    end else begin
      for (int v = 0; v < NumVregs; v++) begin
        for (int l = 0; l < NumBasis; l++) begin
          if (write_vreg && (returning.vreg == VregWidth'(v)) && (returning.lane == LaneWidth'(l)))
          begin
            pending_q[v][l] <= 1'b0;
          end
          if (stage_to_vreg && (stage_op_q.dest_vreg == VregWidth'(v)) &&
              (stage_op_q.dest_lane == LaneWidth'(l))) begin
            pending_q[v][l] <= 1'b1;
          end
        end
      end
      for (int l = 0; l < NumBasis; l++) begin
        if (stage_valid_q && stage_op_q.swap_write && (stage_op_q.dest_lane == LaneWidth'(l))) begin
          swap_q[l] <= stage_swap;
        end
      end
    end
  end

  assign issue_solver_wb = '{
          valid: returning.valid && fma_solver_rsp.valid,
          dest: returning.dest,
          lane: returning.lane,
          ram_addr: returning.ram_addr,
          result: fma_solver_rsp.result
      };

  // Status
  logic flights_empty;

  always_comb begin
    flights_empty = !stage_valid_q;
    for (int s = 0; s <= FmaLatency; s++) begin
      flights_empty = flights_empty && !flight_valid_q[s];
    end
  end

  assign issue_solver_pivot_fail = pivot_fail && !solver_issue_flush;

  // The tags and the stage's copy of the ports are checked by the bound checker only
  logic unused_tags;

  assign unused_tags = ^{fma_solver_rsp.tag, returning.tag, stage_op_q.x, stage_op_q.y};
  assign issue_solver_idle = flights_empty;

  // A RAM store returns this clock and takes the RAM port in the next one
  assign issue_solver_store_due = returning.valid && (returning.dest == DestRamIm);

  for (genvar l = 0; l < NumBasis; l++) begin : g_diag
    assign issue_solver_diag_high[l] = vreg_q[VregDh][l];
    assign issue_solver_diag_low[l]  = vreg_q[VregDl][l];
  end

endmodule
