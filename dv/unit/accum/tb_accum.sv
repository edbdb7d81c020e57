// Unit testbench of the normal-equation accumulator, driven by a command file
module tb_accum;
  import lbg_pkg::*;
  import lbg_adapt_pkg::*;

  localparam int unsigned ResetClocks = 5;
  localparam int unsigned ReadSpace = 1 << AccumIndexWidth;
  localparam int unsigned TakeGap = AccumClocksPerSample - 1;
  localparam int unsigned WaitLimit = 100000;

  logic                                                        clk;
  logic                                                        rst_n;
  logic                                                        adapt_accum_clear;
  lbg_xe_beat_t                                                adapt_accum_xe;
  logic                                                        accum_adapt_xe_ready;
  logic              [  NumBranches-1:0][BranchDelayWidth-1:0] adapt_accum_x_delay;
  logic              [  NumBranches-1:0][BranchDelayWidth-1:0] adapt_accum_mag_delay;
  lbg_solve_cfg_t                                              adapt_accum_cfg;
  lbg_accum_rd_req_t                                           solver_accum_rd;
  lbg_accum_rd_rsp_t                                           accum_solver_rd;
  logic              [     NumBasis-1:0][      ShiftWidth-1:0] accum_solver_shift;
  logic                                                        accum_solver_saturated;
  logic              [LutIndexWidth-1:0]                       accum_compiler_k_max;
  logic                                                        accum_adapt_clipped;
  logic                                                        accum_adapt_overflow;
  logic                                                        accum_adapt_idle;
  logic                                                        accum_adapt_done;

  lbg_neq_accum u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .adapt_accum_clear     (adapt_accum_clear),
      .adapt_accum_xe        (adapt_accum_xe),
      .accum_adapt_xe_ready  (accum_adapt_xe_ready),
      .adapt_accum_x_delay   (adapt_accum_x_delay),
      .adapt_accum_mag_delay (adapt_accum_mag_delay),
      .adapt_accum_cfg       (adapt_accum_cfg),
      .solver_accum_rd       (solver_accum_rd),
      .accum_solver_rd       (accum_solver_rd),
      .accum_solver_shift    (accum_solver_shift),
      .accum_solver_saturated(accum_solver_saturated),
      .accum_compiler_k_max  (accum_compiler_k_max),
      .accum_adapt_clipped   (accum_adapt_clipped),
      .accum_adapt_overflow  (accum_adapt_overflow),
      .accum_adapt_idle      (accum_adapt_idle),
      .accum_adapt_done      (accum_adapt_done)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int   cycle;
  int   out_fd;
  int   errors;
  int   last_take;
  logic idle_seen;
  int   k_max_seen;

  // Reads in flight, answered AccumReadLatency clocks after the request
  int   read_index [$];
  int   read_clock [$];

  task automatic fail(string message);
    $display("ERROR: clock %0d: %s", cycle, message);
    errors++;
  endtask

  // Arrive in the next clock and look at the outputs of that clock
  task automatic tick();
    @(negedge clk);
    cycle++;
    adapt_accum_clear = 1'b0;
    solver_accum_rd   = '0;
    if (accum_adapt_idle !== idle_seen) begin
      $fwrite(out_fd, "I %0d %0d\n", cycle, accum_adapt_idle);
      idle_seen = accum_adapt_idle;
    end
    if (accum_adapt_done) $fwrite(out_fd, "D %0d\n", cycle);
    if (int'(accum_compiler_k_max) != k_max_seen) begin
      $fwrite(out_fd, "M %0d %0d\n", cycle, accum_compiler_k_max);
      k_max_seen = int'(accum_compiler_k_max);
    end
    if (accum_adapt_xe_ready && last_take >= 0 && cycle - last_take <= TakeGap) begin
      fail($sformatf(
           "ready %0d clocks after the beat taken in clock %0d", cycle - last_take, last_take));
    end
    if (read_clock.size() > 0 && cycle > read_clock[0] + AccumReadLatency) begin
      fail($sformatf("no answer to the read of entry %0d in clock %0d", read_index[0], read_clock[0]
           ));
      void'(read_index.pop_front());
      void'(read_clock.pop_front());
    end
    if (accum_solver_rd.valid) begin
      if (read_clock.size() == 0) begin
        fail("read answer without a request");
      end else if (cycle != read_clock[0] + AccumReadLatency) begin
        fail($sformatf("read of clock %0d answered in clock %0d", read_clock[0], cycle));
        void'(read_index.pop_front());
        void'(read_clock.pop_front());
      end else begin
        $fwrite(out_fd, "R %0d %h %h\n", read_index[0], accum_solver_rd.re, accum_solver_rd.im);
        void'(read_index.pop_front());
        void'(read_clock.pop_front());
      end
    end
  endtask

  task automatic junk_beat();
    adapt_accum_xe.valid = 1'b0;
    adapt_accum_xe.hist = 1'($urandom);
    adapt_accum_xe.last = 1'($urandom);
    adapt_accum_xe.x = lbg_iq_t'($urandom);
    adapt_accum_xe.e = lbg_iq_t'($urandom);
  endtask

  task automatic drive_config(logic [23:0] x_delay, logic [23:0] mag_delay, logic [19:0] shifts);
    adapt_accum_x_delay = x_delay;
    adapt_accum_mag_delay = mag_delay;
    adapt_accum_cfg.order_shift = shifts;
    adapt_accum_cfg.auto_shift = 1'($urandom);
  endtask

  task automatic wait_idle();
    int waited;
    waited = 0;
    while (!accum_adapt_idle) begin
      tick();
      junk_beat();
      waited++;
      if (waited > WaitLimit) begin
        fail("idle never rose");
        break;
      end
    end
  endtask

  task automatic issue_read(int index);
    solver_accum_rd.valid = 1'b1;
    solver_accum_rd.index = AccumIndexWidth'(index);
    read_index.push_back(index);
    read_clock.push_back(cycle);
  endtask

  task automatic log_state();
    $fwrite(out_fd, "S %0d %h %0d %0d %0d %0d\n", cycle, accum_solver_shift, accum_solver_saturated,
            accum_adapt_clipped, accum_adapt_overflow, accum_compiler_k_max);
  endtask

  task automatic read_all(int mode);
    int order[];
    order = new[ReadSpace];
    foreach (order[i]) order[i] = i;
    if (mode != 0) order.shuffle();
    wait_idle();
    log_state();
    foreach (order[i]) begin
      issue_read(order[i]);
      tick();
      junk_beat();
      if (mode == 2) begin
        while ($urandom_range(
            3, 0
        ) == 0) begin
          tick();
          junk_beat();
        end
      end
      if (!accum_adapt_idle) fail("idle fell during the reads");
    end
    repeat (AccumReadLatency + 1) tick();
  endtask

  initial begin
    string cmd_path;
    string out_path;
    int cmd_fd;
    string kind;
    int gap;
    int hist;
    int last;
    int xi;
    int xq;
    int ei;
    int eq;
    logic [23:0] x_delay;
    logic [23:0] mag_delay;
    logic [19:0] shifts;
    int junk_config;
    int waited;
    int index;
    int fields;

    if (!$value$plusargs("cmds=%s", cmd_path) || !$value$plusargs("out=%s", out_path)) begin
      $fatal(1, "usage: +cmds=FILE +out=FILE");
    end
    cmd_fd = $fopen(cmd_path, "r");
    out_fd = $fopen(out_path, "w");
    if (cmd_fd == 0 || out_fd == 0) $fatal(1, "cannot open %s or %s", cmd_path, out_path);

    errors = 0;
    cycle = 0;
    last_take = -1;
    idle_seen = 1'b0;
    k_max_seen = 0;
    adapt_accum_clear = 1'b0;
    adapt_accum_cfg = '0;
    solver_accum_rd = '0;
    junk_beat();
    drive_config('0, '0, '0);
    rst_n = 1'b0;
    repeat (ResetClocks) @(negedge clk);
    rst_n = 1'b1;
    $fwrite(out_fd, "Z %0d\n", cycle);

    forever begin
      fields = $fscanf(cmd_fd, "%s", kind);
      if (fields != 1) break;
      case (kind)
        // beat: gap clocks of valid low, then held until taken
        "B", "K": begin
          void'($fscanf(
              cmd_fd,
              "%d %d %d %d %d %d %d %h %h %h %d\n",
              gap,
              hist,
              last,
              xi,
              xq,
              ei,
              eq,
              x_delay,
              mag_delay,
              shifts,
              junk_config
          ));
          repeat (gap) begin
            tick();
            junk_beat();
            if (junk_config != 0) drive_config(24'($urandom), 24'($urandom), 20'($urandom));
          end
          waited = 0;
          forever begin
            tick();
            adapt_accum_xe.valid = 1'b1;
            adapt_accum_xe.hist  = 1'(hist);
            adapt_accum_xe.last  = 1'(last);
            adapt_accum_xe.x.i   = 16'(xi);
            adapt_accum_xe.x.q   = 16'(xq);
            adapt_accum_xe.e.i   = 16'(ei);
            adapt_accum_xe.e.q   = 16'(eq);
            if (junk_config != 0) drive_config(24'($urandom), 24'($urandom), 20'($urandom));
            else drive_config(x_delay, mag_delay, shifts);
            if (accum_adapt_xe_ready) begin
              if (kind == "K") begin
                adapt_accum_clear = 1'b1;
                $fwrite(out_fd, "C %0d\n", cycle);
              end
              $fwrite(out_fd, "T %0d %0d %0d\n", cycle, hist, last);
              last_take = cycle;
              break;
            end
            waited++;
            if (waited > WaitLimit) begin
              fail("beat never taken");
              break;
            end
          end
          tick();
          junk_beat();
        end
        // clear after gap clocks
        "C": begin
          void'($fscanf(cmd_fd, "%d\n", gap));
          repeat (gap) begin
            tick();
            junk_beat();
          end
          tick();
          junk_beat();
          adapt_accum_clear = 1'b1;
          $fwrite(out_fd, "C %0d\n", cycle);
        end
        // read of one entry in the clock of a clear
        "Q": begin
          void'($fscanf(cmd_fd, "%d\n", index));
          wait_idle();
          tick();
          junk_beat();
          if (!accum_adapt_idle) fail("idle fell before the read");
          $fwrite(out_fd, "G %0d\n", cycle);
          issue_read(index);
          adapt_accum_clear = 1'b1;
          $fwrite(out_fd, "C %0d\n", cycle);
          repeat (AccumReadLatency + 1) tick();
        end
        "R": begin
          void'($fscanf(cmd_fd, "%d\n", gap));
          read_all(gap);
        end
        "W": begin
          void'($fscanf(cmd_fd, "%d\n", gap));
          repeat (gap) begin
            tick();
            junk_beat();
          end
        end
        default: $fatal(1, "unknown command %s", kind);
      endcase
    end

    repeat (100) tick();
    $fclose(cmd_fd);
    $fclose(out_fd);
    $display("tb_accum: %0d clocks, %0d errors", cycle, errors);
    $finish;
  end

endmodule
