// Unit testbench of the solver and its FMA, with a behavioural accumulator read port
module tb_solver;
  import lbg_pkg::*;
  import lbg_adapt_pkg::*;

  localparam int unsigned ResetClocks = 5;
  localparam int unsigned ReadSpace = 1 << AccumIndexWidth;
  localparam int unsigned TimeoutClocks = 1000000;
  localparam int unsigned HoldClocks = 20;
  localparam int unsigned TagSpace = 1 << FmaTagWidth;

  logic                                             clk;
  logic                                             rst_n;
  logic                                             adapt_solver_start;
  logic                                             adapt_solver_abort;
  lbg_solve_cfg_t                                   adapt_solver_cfg;
  logic              [NumBasis-1:0][ShiftWidth-1:0] accum_solver_shift;
  lbg_accum_rd_req_t                                solver_accum_rd_req;
  lbg_accum_rd_rsp_t                                accum_solver_rd_rsp;
  lbg_fma_req_t                                     solver_fma_req;
  lbg_fma_rsp_t                                     fma_solver_rsp;
  logic                                             solver_adapt_busy;
  logic                                             solver_adapt_done;
  logic                                             solver_adapt_pivot_fail;
  logic                                             solver_adapt_nonfinite;
  lbg_cfp32_t        [NumBasis-1:0]                 solver_compiler_coef;

  lbg_solver u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .adapt_solver_start     (adapt_solver_start),
      .adapt_solver_abort     (adapt_solver_abort),
      .adapt_solver_cfg       (adapt_solver_cfg),
      .accum_solver_shift     (accum_solver_shift),
      .solver_accum_rd_req    (solver_accum_rd_req),
      .accum_solver_rd_rsp    (accum_solver_rd_rsp),
      .solver_fma_req         (solver_fma_req),
      .fma_solver_rsp         (fma_solver_rsp),
      .solver_adapt_busy      (solver_adapt_busy),
      .solver_adapt_done      (solver_adapt_done),
      .solver_adapt_pivot_fail(solver_adapt_pivot_fail),
      .solver_adapt_nonfinite (solver_adapt_nonfinite),
      .solver_compiler_coef   (solver_compiler_coef)
  );

  lbg_fp32_fma u_fma (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (solver_fma_req),
      .rsp  (fma_solver_rsp)
  );

  // The issue unit alone, driven only when the run asks for it
  logic issue_finished;

  tb_solver_issue_bench u_issue_bench (
      .clk           (clk),
      .bench_finished(issue_finished)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Accumulator contents, held for the whole solve
  logic signed [AccumWidth-1:0] entry_re[ReadSpace];
  logic signed [AccumWidth-1:0] entry_im[ReadSpace];

  // Reads in flight, answered AccumReadLatency clocks after the request
  int read_due[$];
  int read_index[$];

  // FMA issues waiting for their results
  int issue_clock[$];
  logic [FmaTagWidth-1:0] issue_tag[$];

  int cycle;
  int out_fd;
  int errors;
  int issues;
  int results;
  int reads;
  int last_issue;
  int first_latency;
  logic tracing;
  logic check_zero;

  task automatic fail(string message);
    $display("ERROR: clock %0d: %s", cycle, message);
    errors++;
  endtask

  function automatic logic coef_all_zero();
    return solver_compiler_coef == '0;
  endfunction

  // Arrive in the next clock, look at the outputs of that clock and answer the ports
  task automatic tick();
    @(negedge clk);
    cycle++;
    adapt_solver_start  = 1'b0;
    adapt_solver_abort  = 1'b0;

    // Accumulator read port
    accum_solver_rd_rsp = '0;
    if (read_due.size() > 0 && read_due[0] == cycle) begin
      accum_solver_rd_rsp.valid = 1'b1;
      accum_solver_rd_rsp.re = entry_re[read_index[0]];
      accum_solver_rd_rsp.im = entry_im[read_index[0]];
      void'(read_due.pop_front());
      void'(read_index.pop_front());
    end
    if (solver_accum_rd_req.valid) begin
      if (!solver_adapt_busy) fail("accumulator read while not busy");
      read_due.push_back(cycle + AccumReadLatency);
      read_index.push_back(int'(solver_accum_rd_req.index));
      reads++;
    end

    // FMA port
    if (solver_fma_req.valid) begin
      if (!solver_adapt_busy) fail("FMA issue while not busy");
      if (solver_fma_req.tag != FmaTagWidth'(issues % TagSpace)) begin
        fail($sformatf("FMA issue %0d has tag %0d", issues, solver_fma_req.tag));
      end
      if (tracing) begin
        $fwrite(out_fd, "F %h %h %h\n", solver_fma_req.a, solver_fma_req.b, solver_fma_req.c);
      end
      issue_clock.push_back(cycle);
      issue_tag.push_back(solver_fma_req.tag);
      issues++;
      last_issue = cycle;
    end
    if (fma_solver_rsp.valid) begin
      if (issue_clock.size() == 0) begin
        fail("FMA result without an issue");
      end else begin
        if (fma_solver_rsp.tag != issue_tag[0]) begin
          fail($sformatf("FMA result tag %0d, issue tag %0d", fma_solver_rsp.tag, issue_tag[0]));
        end
        if (first_latency < 0) first_latency = cycle - issue_clock[0];
        void'(issue_clock.pop_front());
        void'(issue_tag.pop_front());
        results++;
      end
    end

    if (check_zero && !coef_all_zero()) begin
      $fwrite(out_fd, "P %0d\n", cycle);
      check_zero = 1'b0;
    end
  endtask

  task automatic drive_config(int unsigned regularization, int unsigned step_size,
                              int unsigned pivot_threshold, int refine_steps,
                              logic [NumBasis*ShiftWidth-1:0] shifts);
    adapt_solver_cfg.regularization = regularization;
    adapt_solver_cfg.step_size = step_size;
    adapt_solver_cfg.pivot_threshold = pivot_threshold;
    adapt_solver_cfg.refine_steps = 2'(refine_steps);
    adapt_solver_cfg.order_shift = 20'($urandom);
    adapt_solver_cfg.auto_shift = 1'($urandom);
    adapt_solver_cfg.proc_samples = ProcCountWidth'($urandom);
    accum_solver_shift = shifts;
  endtask

  task automatic junk_config();
    drive_config($urandom, $urandom, $urandom, int'($urandom_range(3, 0)), {
                 $urandom, $urandom, $urandom, $urandom, $urandom});
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    adapt_solver_start = 1'b0;
    adapt_solver_abort = 1'b0;
    accum_solver_rd_rsp = '0;
    read_due.delete();
    read_index.delete();
    issue_clock.delete();
    issue_tag.delete();
    repeat (ResetClocks) begin
      @(negedge clk);
      cycle++;
    end
    rst_n = 1'b1;
  endtask

  task automatic log_coef(string kind);
    for (int c = 0; c < NumBasis; c++) begin
      $fwrite(out_fd, "%s %0d %h %h\n", kind, c, solver_compiler_coef[c].re,
              solver_compiler_coef[c].im);
    end
  endtask

  initial begin
    string case_path;
    string out_path;
    int case_fd;
    int id;
    int unsigned regularization;
    int unsigned step_size;
    int unsigned pivot_threshold;
    int refine_steps;
    int abort_at;
    int reset_at;
    int restart_at;
    int junk;
    int trace;
    int gap;
    int start_clock;
    int waited;
    int ended;
    logic [NumBasis*ShiftWidth-1:0] shifts;
    logic [AccumWidth-1:0] re;
    logic [AccumWidth-1:0] im;
    lbg_cfp32_t [NumBasis-1:0] held;

    if ($test$plusargs("issue_cases=")) begin
      rst_n = 1'b0;
      adapt_solver_start = 1'b0;
      adapt_solver_abort = 1'b0;
      accum_solver_rd_rsp = '0;
      @(posedge issue_finished);
    end else begin
      if (!$value$plusargs("cases=%s", case_path) || !$value$plusargs("out=%s", out_path)) begin
        $fatal(1, "usage: +cases=FILE +out=FILE, or +issue_cases=FILE +issue_out=FILE");
      end
      case_fd = $fopen(case_path, "r");
      out_fd  = $fopen(out_path, "w");
      if (case_fd == 0 || out_fd == 0) $fatal(1, "cannot open %s or %s", case_path, out_path);

      errors = 0;
      cycle = 0;
      tracing = 1'b0;
      check_zero = 1'b0;
      solver_accum_rd_req = '0;
      junk_config();
      apply_reset();
      if (!coef_all_zero()) fail("coefficients not +0 after reset");

      forever begin
        if ($fscanf(
                case_fd,
                "case %d %h %h %h %d %d %d %d %d %d %d %h\n",
                id,
                regularization,
                step_size,
                pivot_threshold,
                refine_steps,
                abort_at,
                reset_at,
                restart_at,
                junk,
                trace,
                gap,
                shifts
            ) != 12) begin
          break;
        end
        for (int e = 0; e < ReadSpace; e++) begin
          entry_re[e] = '0;
          entry_im[e] = '0;
        end
        for (int e = 0; e < AccumEntries + 1; e++) begin
          if ($fscanf(case_fd, "%h %h\n", re, im) != 2) $fatal(1, "short accumulator contents");
          entry_re[e] = re;
          entry_im[e] = im;
        end

        // Idle gap with junk on the configuration, then the start
        repeat (gap) begin
          tick();
          junk_config();
        end
        tick();
        drive_config(regularization, step_size, pivot_threshold, refine_steps, shifts);
        adapt_solver_start = 1'b1;
        start_clock = cycle;
        issues = 0;
        results = 0;
        reads = 0;
        last_issue = -1;
        first_latency = -1;
        tracing = (trace != 0);
        $fwrite(out_fd, "C %0d %0d\n", id, start_clock);

        waited = 0;
        ended  = 0;
        forever begin
          tick();
          waited++;
          if (junk != 0) junk_config();
          if (solver_adapt_nonfinite && !solver_adapt_done) fail("nonfinite high outside done");
          if (waited == 1) begin
            check_zero = 1'b1;
            if (!solver_adapt_busy) fail("busy low in the clock after the start");
          end
          if (solver_adapt_done) begin
            check_zero = 1'b0;
            if (solver_adapt_busy) fail("busy high in the done clock");
            if (results != issues)
              fail($sformatf("%0d FMA results of %0d at done", results, issues));
            $fwrite(out_fd, "D %0d %0d %0d\n", cycle, solver_adapt_pivot_fail,
                    solver_adapt_nonfinite);
            // Reads in the first clock the scoreboard allows, as the bound checker counts them
            $fwrite(out_fd, "H %0d %0d %0d %0d\n", u_dut.u_solver_chk.first_read_x_q,
                    u_dut.u_solver_chk.first_read_y_q, u_dut.u_solver_chk.first_read_swap_q,
                    u_dut.u_solver_chk.first_dest_q);
            ended = 1;
            break;
          end
          if (restart_at >= 0 && waited == restart_at) begin
            // a start while busy is ignored, whatever the configuration
            adapt_solver_start = 1'b1;
            junk_config();
            $fwrite(out_fd, "X %0d\n", cycle);
          end
          if (abort_at >= 0 && waited == abort_at) begin
            adapt_solver_abort = 1'b1;
            $fwrite(out_fd, "B %0d %0d\n", cycle, issues - results);
          end
          if (abort_at >= 0 && waited > abort_at && !solver_adapt_busy) begin
            check_zero = 1'b0;
            if (results != issues)
              fail($sformatf("busy fell with %0d of %0d results", results, issues));
            if (!coef_all_zero()) fail("coefficients not +0 after an abort");
            $fwrite(out_fd, "E %0d\n", cycle);
            ended = 2;
            break;
          end
          if (reset_at >= 0 && waited == reset_at) begin
            check_zero = 1'b0;
            $fwrite(out_fd, "Z %0d %0d\n", cycle, issues - results);
            apply_reset();
            ended = 3;
            break;
          end
          if (waited > TimeoutClocks) begin
            fail("solve did not end");
            break;
          end
        end
        tracing = 1'b0;
        $fwrite(out_fd, "N %0d %0d %0d %0d %0d\n", issues, results, reads, last_issue,
                first_latency);

        // Coefficients are held until the next start, and nothing moves after the end
        held = solver_compiler_coef;
        for (int hold = 0; hold < HoldClocks; hold++) begin
          tick();
          junk_config();
          // an abort while idle is ignored
          if (hold == HoldClocks / 2) adapt_solver_abort = 1'b1;
          if (solver_compiler_coef != held) fail("coefficients changed after the end");
          if (solver_adapt_busy) fail("busy after the end");
          if (solver_adapt_done) fail("second done pulse");
          if (solver_fma_req.valid || solver_accum_rd_req.valid) fail("request after the end");
        end
        if (ended == 3 && !coef_all_zero()) fail("coefficients not +0 after reset");
        log_coef("K");
      end

      $fclose(case_fd);
      $fclose(out_fd);
      $display("tb_solver: %0d clocks, %0d errors", cycle, errors);
    end
    $finish;
  end

endmodule
