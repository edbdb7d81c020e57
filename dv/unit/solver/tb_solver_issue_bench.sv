// Operation player for lbg_solver_issue alone: it offers programs of operations at the queue
// port, with gaps, and logs every pop, FMA request and write-back for the run script's model
module tb_solver_issue_bench
  import lbg_adapt_pkg::*;
  import lbg_solver_pkg::*;
(
    input  logic clk,
    output logic bench_finished
);

  localparam int unsigned ResetClocks = 5;
  localparam int unsigned MaxOps = 4096;
  localparam int unsigned TimeoutClocks = 200000;

  logic                                              rst_n;
  logic                                              solver_issue_clear;
  logic                                              solver_issue_flush;
  lbg_fp32_t                                         solver_issue_lambda;
  lbg_fp32_t                                         solver_issue_step;
  lbg_fp32_t                                         solver_issue_threshold;
  logic               [NumBasis-1:0][ShiftWidth-1:0] solver_issue_shift;
  logic                                              queue_issue_empty;
  lbg_solver_queued_t                                queue_issue_head;
  logic                                              issue_queue_pop;
  lbg_fma_req_t                                      solver_fma_req;
  lbg_fma_rsp_t                                      fma_solver_rsp;
  lbg_solver_wb_t                                    issue_solver_wb;
  logic                                              issue_solver_pivot_fail;
  logic                                              issue_solver_idle;
  logic                                              issue_solver_store_due;
  lbg_fp32_t          [NumBasis-1:0]                 issue_solver_diag_high;
  lbg_fp32_t          [NumBasis-1:0]                 issue_solver_diag_low;

  lbg_solver_issue u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .solver_issue_clear     (solver_issue_clear),
      .solver_issue_flush     (solver_issue_flush),
      .solver_issue_lambda    (solver_issue_lambda),
      .solver_issue_step      (solver_issue_step),
      .solver_issue_threshold (solver_issue_threshold),
      .solver_issue_shift     (solver_issue_shift),
      .queue_issue_empty      (queue_issue_empty),
      .queue_issue_head       (queue_issue_head),
      .issue_queue_pop        (issue_queue_pop),
      .solver_fma_req         (solver_fma_req),
      .fma_solver_rsp         (fma_solver_rsp),
      .issue_solver_wb        (issue_solver_wb),
      .issue_solver_pivot_fail(issue_solver_pivot_fail),
      .issue_solver_idle      (issue_solver_idle),
      .issue_solver_store_due (issue_solver_store_due),
      .issue_solver_diag_high (issue_solver_diag_high),
      .issue_solver_diag_low  (issue_solver_diag_low)
  );

  lbg_fp32_fma u_fma (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (solver_fma_req),
      .rsp  (fma_solver_rsp)
  );

  // One program, with the clocks the queue stays empty before each operation
  lbg_solver_queued_t ops      [MaxOps];
  int                 gaps     [MaxOps];
  int                 op_count;

  int                 cycle;
  int                 out_fd;
  int                 errors;

  task automatic fail(string message);
    $display("ERROR: issue bench clock %0d: %s", cycle, message);
    errors++;
  endtask

  // The pop answers the queue head combinationally, so it is taken at the edge that ends its
  // clock, and seen from the next clock on
  logic pop_q;

  always_ff @(posedge clk) begin
    pop_q <= issue_queue_pop;
  end

  // Arrive in the next clock and log what the design shows in it
  task automatic tick();
    @(negedge clk);
    cycle++;
    solver_issue_clear = 1'b0;
    if (pop_q) $fwrite(out_fd, "P %0d\n", cycle - 1);
    if (solver_fma_req.valid) begin
      $fwrite(out_fd, "F %0d %h %h %h\n", cycle, solver_fma_req.a, solver_fma_req.b,
              solver_fma_req.c);
    end
    if (issue_solver_wb.valid) begin
      $fwrite(out_fd, "W %0d %0d %0d %0d %h\n", cycle, issue_solver_wb.dest, issue_solver_wb.lane,
              issue_solver_wb.ram_addr, issue_solver_wb.result);
    end
    if (issue_solver_pivot_fail) fail("pivot failure in a program without pivot checks");
  endtask

  function automatic lbg_solver_port_t read_port(int fd);
    int used, vreg, alt, swap, lane;
    if ($fscanf(fd, " %d %d %d %d %d", used, vreg, alt, swap, lane) != 5) begin
      $fatal(1, "short port");
    end
    return
    '{
        used: 1'(used),
        vreg: VregWidth'(vreg),
        alt: VregWidth'(alt),
        swap: 1'(swap),
        lane: LaneWidth'(lane)
    }
    ;
  endfunction

  function automatic lbg_solver_operand_t read_operand(int fd);
    int src, negate;
    if ($fscanf(fd, " %d %d", src, negate) != 2) $fatal(1, "short operand");
    return '{src: lbg_solver_src_e'(src), neg: 1'(negate)};
  endfunction

  task automatic run(string case_path, string out_path);
    int case_fd;
    int id;
    int unsigned lambda;
    int unsigned step;
    int unsigned threshold;
    int flush_at;
    logic [NumBasis*ShiftWidth-1:0] shifts;
    int dest;
    int dest_vreg;
    int dest_lane;
    int ram_addr;
    int swap_write;
    int unsigned ram_data;
    int unsigned accum_data;
    int next;
    int wait_left;
    int started;
    int flushed;
    lbg_solver_op_t op;

    case_fd = $fopen(case_path, "r");
    out_fd  = $fopen(out_path, "w");
    if (case_fd == 0 || out_fd == 0) $fatal(1, "cannot open %s or %s", case_path, out_path);

    cycle = 0;
    errors = 0;
    rst_n = 1'b0;
    solver_issue_clear = 1'b0;
    solver_issue_flush = 1'b0;
    queue_issue_empty = 1'b1;
    queue_issue_head = '0;
    repeat (ResetClocks) tick();
    rst_n = 1'b1;

    forever begin
      if ($fscanf(
              case_fd, "case %d %h %h %h %d %h\n", id, lambda, step, threshold, flush_at, shifts
          ) != 6) begin
        break;
      end
      if ($fscanf(case_fd, "ops %d\n", op_count) != 1 || op_count > MaxOps) $fatal(1, "bad count");
      for (int n = 0; n < op_count; n++) begin
        if ($fscanf(case_fd, "op %d", gaps[n]) != 1) $fatal(1, "short operation %0d", n);
        op   = '0;
        op.a = read_operand(case_fd);
        op.b = read_operand(case_fd);
        op.c = read_operand(case_fd);
        op.x = read_port(case_fd);
        op.y = read_port(case_fd);
        if ($fscanf(
                case_fd,
                " %d %d %d %d %d %h %h\n",
                dest,
                dest_vreg,
                dest_lane,
                ram_addr,
                swap_write,
                ram_data,
                accum_data
            ) != 7) begin
          $fatal(1, "short operation %0d", n);
        end
        op.dest = lbg_solver_dest_e'(dest);
        op.dest_vreg = VregWidth'(dest_vreg);
        op.dest_lane = LaneWidth'(dest_lane);
        op.ram_addr = FactorAddrWidth'(ram_addr);
        op.swap_write = 1'(swap_write);
        ops[n] = '{op: op, ram_data: ram_data, accum_data: accum_data};
      end

      // The start clears the scoreboard and the swap flags
      solver_issue_lambda = lambda;
      solver_issue_step = step;
      solver_issue_threshold = threshold;
      solver_issue_shift = shifts;
      tick();
      solver_issue_clear = 1'b1;
      started = cycle;
      $fwrite(out_fd, "C %0d %0d\n", id, cycle);

      next = 0;
      wait_left = (op_count > 0) ? gaps[0] : 0;
      flushed = 0;
      queue_issue_empty = 1'b1;
      forever begin
        tick();
        if (pop_q) begin
          next++;
          wait_left = (next < op_count) ? gaps[next] : 0;
        end else if (wait_left > 0) begin
          wait_left--;
        end
        // The flush waits for a clock with a request going out, so results are in flight
        if (flush_at >= 0 && !flushed && cycle - started >= flush_at && solver_fma_req.valid) begin
          solver_issue_flush = 1'b1;
          flushed = 1;
          $fwrite(out_fd, "Q %0d\n", cycle);
        end
        queue_issue_empty = flushed || (next >= op_count) || (wait_left > 0);
        queue_issue_head  = (next < op_count) ? ops[next] : '0;
        if ((flushed || next >= op_count) && issue_solver_idle) break;
        if (cycle - started > TimeoutClocks) begin
          fail("program did not drain");
          break;
        end
      end
      solver_issue_flush = 1'b0;
      queue_issue_empty  = 1'b1;
      tick();
      for (int l = 0; l < NumBasis; l++) begin
        $fwrite(out_fd, "G %0d %h %h\n", l, issue_solver_diag_high[l], issue_solver_diag_low[l]);
      end
      $fwrite(out_fd, "E %0d %0d\n", next, cycle);
    end
    $fclose(case_fd);
    $fclose(out_fd);
    $display("tb_solver issue bench: %0d clocks, %0d errors", cycle, errors);
  endtask

  initial begin
    string case_path;
    string out_path;
    bench_finished = 1'b0;
    rst_n = 1'b0;
    solver_issue_clear = 1'b0;
    solver_issue_flush = 1'b0;
    solver_issue_lambda = '0;
    solver_issue_step = '0;
    solver_issue_threshold = '0;
    solver_issue_shift = '0;
    queue_issue_empty = 1'b1;
    queue_issue_head = '0;
    if ($value$plusargs("issue_cases=%s", case_path)) begin
      if (!$value$plusargs("issue_out=%s", out_path))
        $fatal(1, "usage: +issue_cases=F +issue_out=F");
      run(case_path, out_path);
    end
    bench_finished = 1'b1;
  end

endmodule
