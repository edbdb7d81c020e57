// Register file, scoreboard and FMA issue of the solver
//
// The head of the issue queue leaves when its register operands and its destination have no
// result pending, and sends both register reads to the vector RAM on the way. The next clock
// registers the read data, and the one after forms the three FMA operands, checks the pivot
// and registers the request together with its destination. The destination travels beside the
// FMA for exactly FmaLatency clocks, so that each result is written back into its lane, or
// handed to the RAM store and the coefficient outputs.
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

  // Scoreboard and swap flags. The vectors themselves sit in the RAM below.
  logic [NumVregs-1:0][NumBasis-1:0] pending_q;
  logic [NumBasis-1:0]               swap_q;

  // Read views padded to the whole index range, so that no select leaves its array
  localparam int unsigned LaneSlots = 1 << LaneWidth;
  localparam int unsigned VregSlots = 1 << VregWidth;

  logic [VregSlots-1:0][ LaneSlots-1:0] pending_view;
  logic [LaneSlots-1:0]                 swap_view;
  logic [LaneSlots-1:0][ShiftWidth-1:0] shift_view;

  always_comb begin
    for (int v = 0; v < VregSlots; v++) begin
      pending_view[v] = '0;
      if (v < NumVregs) begin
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

  // Issue stage 2: register read
  logic           read_valid_q;
  lbg_solver_op_t read_op_q;
  lbg_fp32_t      read_ram_q;
  lbg_fp32_t      read_accum_q;
  logic           read_to_vreg;

  // Issue stage 3: operands
  logic           stage_valid_q;
  lbg_solver_op_t stage_op_q;
  lbg_fp32_t      stage_x_q;
  lbg_fp32_t      stage_y_q;
  lbg_fp32_t      stage_ram_q;
  lbg_fp32_t      stage_accum_q;

  assign head_op = queue_issue_head.op;
  assign read_to_vreg = read_valid_q && (read_op_q.dest == DestVreg);

  // The swap flag of a Max/Min operation is written in stage 3. Every operation that reads it
  // also reads the Max/Min result, directly or through the next statement, so it reaches
  // stage 1 only after that result has been written back.
  assign x_vreg = (head_op.x.swap && swap_view[head_op.x.lane]) ? head_op.x.alt : head_op.x.vreg;
  assign y_vreg = (head_op.y.swap && swap_view[head_op.y.lane]) ? head_op.y.alt : head_op.y.vreg;

  // A lane is busy while a result is pending for it, including the operation in stage 2, whose
  // pending bit is set as it leaves
  function automatic logic lane_busy(input lbg_vreg_t vreg, input lbg_lane_t lane,
                                     input logic [VregSlots-1:0][LaneSlots-1:0] pending,
                                     input logic read_writes, input lbg_vreg_t read_vreg,
                                     input lbg_lane_t read_lane);
    lane_busy = pending[vreg][lane] || (read_writes && (read_vreg == vreg) && (read_lane == lane));
  endfunction

  assign x_blocked = head_op.x.used && lane_busy(
      x_vreg, head_op.x.lane, pending_view, read_to_vreg, read_op_q.dest_vreg, read_op_q.dest_lane
  );
  assign y_blocked = head_op.y.used && lane_busy(
      y_vreg, head_op.y.lane, pending_view, read_to_vreg, read_op_q.dest_vreg, read_op_q.dest_lane
  );
  assign dest_blocked = (head_op.dest == DestVreg) && lane_busy(
      head_op.dest_vreg,
      head_op.dest_lane,
      pending_view,
      read_to_vreg,
      read_op_q.dest_vreg,
      read_op_q.dest_lane
  );

  assign ready = !queue_issue_empty && !solver_issue_flush && !x_blocked && !y_blocked &&
      !dest_blocked;
  assign issue_queue_pop = ready;

  // Vector registers, lane l of vector v at word {l, v}, so the address needs no adder. Port A
  // serves X and port B serves Y. A port reads only for an operation that leaves with it, so
  // no read meets the write of a pending lane.
  localparam int unsigned VregAddrWidth = LaneWidth + VregWidth;
  localparam int unsigned VregWords = NumBasis << VregWidth;

  logic                                   x_read;
  logic                                   y_read;
  logic               [VregAddrWidth-1:0] x_addr;
  logic               [VregAddrWidth-1:0] y_addr;
  lbg_fp32_t                              x_data;
  lbg_fp32_t                              y_data;
  logic                                   write_vreg;
  logic               [VregAddrWidth-1:0] write_addr;
  lbg_solver_flight_t                     returning;

  assign x_read = ready && head_op.x.used;
  assign y_read = ready && head_op.y.used;
  assign x_addr = {head_op.x.lane, x_vreg};
  assign y_addr = {head_op.y.lane, y_vreg};
  assign write_addr = {returning.lane, returning.vreg};

  lbg_ram_2r1w #(
      .Depth(VregWords),
      .Width(Fp32Width)
  ) u_vregs (
      .clk        (clk),
      .write_en   (write_vreg),
      .write_addr (write_addr),
      .write_data (fma_solver_rsp.result),
      .read_a_en  (x_read),
      .read_a_addr(x_addr),
      .read_a_data(x_data),
      .read_b_en  (y_read),
      .read_b_addr(y_addr),
      .read_b_data(y_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q  <= 1'b0;
      stage_valid_q <= 1'b0;
    end else begin
      read_valid_q  <= ready;
      stage_valid_q <= read_valid_q && !solver_issue_flush;
    end
  end

  // Stage data follow the valid bits and need no enable
  always_ff @(posedge clk) begin
    read_op_q     <= head_op;
    read_ram_q    <= queue_issue_head.ram_data;
    read_accum_q  <= queue_issue_head.accum_data;
    stage_op_q    <= read_op_q;
    stage_x_q     <= x_data;
    stage_y_q     <= y_data;
    stage_ram_q   <= read_ram_q;
    stage_accum_q <= read_accum_q;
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
  always_comb begin
    returning       = flight_q[FmaLatency];
    returning.valid = flight_valid_q[FmaLatency];
  end

  assign write_vreg = returning.valid && fma_solver_rsp.valid && (returning.dest == DestVreg);

  // The diagonal vectors also stay in flops, because the fetch stage reads them by lane
  lbg_fp32_t [NumBasis-1:0] diag_high_q;
  lbg_fp32_t [NumBasis-1:0] diag_low_q;

  always_ff @(posedge clk) begin
    for (int l = 0; l < NumBasis; l++) begin
      if (write_vreg && (returning.vreg == VregDh) && (returning.lane == LaneWidth'(l))) begin
        diag_high_q[l] <= fma_solver_rsp.result;
      end
      if (write_vreg && (returning.vreg == VregDl) && (returning.lane == LaneWidth'(l))) begin
        diag_low_q[l] <= fma_solver_rsp.result;
      end
    end
  end

  // Pending bits, set as an operation leaves stage 2 and cleared in the clock that writes its
  // result into both RAM copies. The set comes from the stage flops alone to keep the wide
  // enable off the scoreboard compare, so an operation that a flush or a failed pivot drops
  // leaves its bit set until the next start clears all.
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
          if (read_to_vreg && (read_op_q.dest_vreg == VregWidth'(v)) &&
              (read_op_q.dest_lane == LaneWidth'(l))) begin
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
    flights_empty = !read_valid_q && !stage_valid_q;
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

  assign issue_solver_diag_high = diag_high_q;
  assign issue_solver_diag_low = diag_low_q;

endmodule
