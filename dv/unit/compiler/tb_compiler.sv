// Unit testbench of the LUT compiler and its FMA against a behavioural beam-store port
module tb_compiler;
  import lbg_pkg::*;
  import lbg_adapt_pkg::*;

  localparam int unsigned ResetClocks = 5;
  localparam int unsigned DrainClocks = 64;
  localparam int unsigned TimeoutClocks = 200000;
  localparam int unsigned ReadRamDelay = 2;
  localparam int unsigned ReadAnswerDelay = 3;
  localparam int unsigned WriteAnswerDelay = 1;

  logic                               clk;
  logic                               rst_n;
  logic                               adapt_compiler_start;
  lbg_chain_id_t                      adapt_compiler_chain;
  lbg_slot_id_t                       adapt_compiler_source;
  lbg_slot_id_t                       adapt_compiler_target;
  logic                               adapt_compiler_abort;
  lbg_cfp32_t                         solver_compiler_coef     [NumBasis];
  logic           [LutIndexWidth-1:0] accum_compiler_k_max;
  lbg_fma_req_t                       compiler_fma_req;
  lbg_fma_rsp_t                       fma_compiler_rsp;
  lbg_store_req_t                     compiler_store_req;
  lbg_store_rsp_t                     store_compiler_rsp;
  lbg_chain_id_t                      compiler_adapt_chain;
  logic                               compiler_adapt_busy;
  logic                               compiler_adapt_done;
  logic                               compiler_adapt_error;
  logic           [             10:0] compiler_adapt_sat_count;

  lbg_lut_compiler u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .adapt_compiler_start    (adapt_compiler_start),
      .adapt_compiler_chain    (adapt_compiler_chain),
      .adapt_compiler_source   (adapt_compiler_source),
      .adapt_compiler_target   (adapt_compiler_target),
      .adapt_compiler_abort    (adapt_compiler_abort),
      .solver_compiler_coef    (solver_compiler_coef),
      .accum_compiler_k_max    (accum_compiler_k_max),
      .compiler_fma_req        (compiler_fma_req),
      .fma_compiler_rsp        (fma_compiler_rsp),
      .compiler_store_req      (compiler_store_req),
      .store_compiler_rsp      (store_compiler_rsp),
      .compiler_adapt_chain    (compiler_adapt_chain),
      .compiler_adapt_busy     (compiler_adapt_busy),
      .compiler_adapt_done     (compiler_adapt_done),
      .compiler_adapt_error    (compiler_adapt_error),
      .compiler_adapt_sat_count(compiler_adapt_sat_count)
  );

  lbg_fp32_fma u_fma (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (compiler_fma_req),
      .rsp  (fma_compiler_rsp)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Slot memory and states of the behavioural store
  lbg_slot_word_t                slot_mem             [NumSlots][LutEntries];
  logic           [NumSlots-1:0] slot_target;

  // The one outstanding request
  logic                          pending;
  lbg_store_req_t                pending_req;
  int                            pending_ram_clock;
  int                            pending_answer_clock;
  logic                          pending_ok;
  lbg_slot_word_t                pending_rdata;

  int                            cycle;
  int                            out_fd;
  int                            errors;
  int                            store_requests;
  int                            refuse_index;
  int                            extra_max;

  task automatic fail(string message);
    $display("ERROR: clock %0d: %s", cycle, message);
    errors++;
  endtask

  task automatic store_idle();
    store_compiler_rsp = '0;
  endtask

  // One clock of the behavioural store: requests are seen in the clock they are valid, the RAM is
  // used ReadRamDelay clocks later plus a random wait, as a preload or a window access would cause
  task automatic store_clock();
    store_compiler_rsp = '0;
    if (compiler_store_req.valid) begin
      if (!compiler_adapt_busy) fail("store request while not busy");
      if (pending) begin
        fail("second store request outstanding");
      end else begin
        int extra;
        extra = (extra_max > 0) ? $urandom_range(extra_max, 0) : 0;
        pending = 1'b1;
        pending_req = compiler_store_req;
        pending_ram_clock = cycle + ReadRamDelay + extra;
        pending_answer_clock = pending_ram_clock +
            ((compiler_store_req.op == StoreOpRead) ? ReadAnswerDelay : WriteAnswerDelay);
        pending_ok = (store_requests != refuse_index);
        $fwrite(out_fd, "S %0d %0d %0d %0d %0d %h\n", cycle, compiler_store_req.op,
                compiler_store_req.beam, compiler_store_req.slot, compiler_store_req.entry,
                compiler_store_req.wdata);
        store_requests++;
      end
    end
    if (pending && cycle == pending_ram_clock) begin
      case (pending_req.op)
        StoreOpRead: begin
          if (pending_req.slot >= NumSlots) pending_ok = 1'b0;
          else pending_rdata = slot_mem[pending_req.slot][pending_req.entry];
        end
        StoreOpWrite: begin
          if (pending_req.slot >= NumSlots || !slot_target[pending_req.slot]) begin
            pending_ok = 1'b0;
          end
          if (pending_ok) slot_mem[pending_req.slot][pending_req.entry] = pending_req.wdata;
        end
        default: pending_ok = 1'b0;
      endcase
    end
    if (pending && cycle == pending_answer_clock) begin
      store_compiler_rsp.valid = 1'b1;
      store_compiler_rsp.ok = pending_ok;
      store_compiler_rsp.slot = pending_req.slot;
      store_compiler_rsp.generation = '0;
      store_compiler_rsp.rdata = (pending_req.op == StoreOpRead && pending_ok) ? pending_rdata : '0;
      $fwrite(out_fd, "A %0d %0d\n", cycle, pending_ok);
      pending = 1'b0;
    end
  endtask

  logic busy_seen;

  int   debug_clocks;

  task automatic log_clock();
    if (cycle < debug_clocks) begin
      $display("clock %0d: busy %b fma %b %h store %b %0d rsp %b %b", cycle, compiler_adapt_busy,
               compiler_fma_req.valid, compiler_fma_req.tag, compiler_store_req.valid,
               compiler_store_req.entry, store_compiler_rsp.valid, fma_compiler_rsp.valid);
    end
    if (compiler_adapt_busy !== busy_seen) begin
      $fwrite(out_fd, "U %0d %0d\n", cycle, compiler_adapt_busy);
      busy_seen = compiler_adapt_busy;
    end
    if (compiler_fma_req.valid) begin
      if (!compiler_adapt_busy) fail("FMA request while not busy");
      $fwrite(out_fd, "F %0d %h %h %h %h\n", cycle, compiler_fma_req.tag, compiler_fma_req.a,
              compiler_fma_req.b, compiler_fma_req.c);
    end
    if (fma_compiler_rsp.valid) begin
      $fwrite(out_fd, "Q %0d %h %h\n", cycle, fma_compiler_rsp.tag, fma_compiler_rsp.result);
    end
    if (compiler_adapt_done) begin
      $fwrite(out_fd, "D %0d %0d %0d %0d %0d\n", cycle, compiler_adapt_error,
              compiler_adapt_sat_count, compiler_adapt_busy, compiler_adapt_chain);
    end
  endtask

  task automatic step(logic start, logic abort);
    @(negedge clk);
    cycle++;
    log_clock();
    store_clock();
    adapt_compiler_start = start;
    adapt_compiler_abort = abort;
  endtask

  task automatic apply_reset();
    rst_n   = 1'b0;
    pending = 1'b0;
    store_idle();
    adapt_compiler_start = 1'b0;
    adapt_compiler_abort = 1'b0;
    repeat (ResetClocks) begin
      @(negedge clk);
      cycle++;
    end
    rst_n = 1'b1;
  endtask

  initial begin
    string case_path;
    string out_path;
    int case_fd;
    int id;
    int chain;
    int source;
    int target;
    int abort_at;
    int restart_at;
    int reset_at;
    int k_max;
    int fields;
    int start_clock;
    int waited;
    logic [Fp32Width-1:0] coef_re;
    logic [Fp32Width-1:0] coef_im;
    logic [NumBranches*IqWidth-1:0] word;

    if (!$value$plusargs("cases=%s", case_path) || !$value$plusargs("out=%s", out_path)) begin
      $fatal(1, "usage: +cases=FILE +out=FILE");
    end
    case_fd = $fopen(case_path, "r");
    out_fd  = $fopen(out_path, "w");
    if (case_fd == 0 || out_fd == 0) $fatal(1, "cannot open %s or %s", case_path, out_path);

    errors = 0;
    cycle = 0;
    busy_seen = 1'b0;
    if (!$value$plusargs("debug=%d", debug_clocks)) debug_clocks = 0;
    adapt_compiler_chain  = '0;
    adapt_compiler_source = '0;
    adapt_compiler_target = '0;
    foreach (solver_compiler_coef[c]) solver_compiler_coef[c] = '0;
    accum_compiler_k_max = '0;
    apply_reset();

    forever begin
      fields = $fscanf(
          case_fd,
          "case %d %d %d %d %d %d %d %d %d %d\n",
          id,
          chain,
          source,
          target,
          extra_max,
          refuse_index,
          abort_at,
          restart_at,
          reset_at,
          k_max
      );
      if (fields != 10) break;
      for (int c = 0; c < NumBasis; c++) begin
        if ($fscanf(case_fd, "%h %h\n", coef_re, coef_im) != 2) $fatal(1, "short coefficients");
        solver_compiler_coef[c].re = coef_re;
        solver_compiler_coef[c].im = coef_im;
      end
      for (int s = 0; s < NumSlots; s++) begin
        slot_target[s] = (s == target);
        for (int k = 0; k < LutEntries; k++) begin
          if ($fscanf(case_fd, "%h\n", word) != 1) $fatal(1, "short slot contents");
          slot_mem[s][k] = word;
        end
      end
      store_requests = 0;

      // Start, then run to the end of the compile
      step(1'b0, 1'b0);
      adapt_compiler_chain = lbg_chain_id_t'(chain);
      adapt_compiler_source = lbg_slot_id_t'(source);
      adapt_compiler_target = lbg_slot_id_t'(target);
      adapt_compiler_start = 1'b1;
      accum_compiler_k_max = LutIndexWidth'(k_max);
      start_clock = cycle;
      $fwrite(out_fd, "C %0d %0d\n", id, start_clock);
      waited = 0;
      forever begin
        logic restart;
        logic abort;
        restart = (restart_at >= 0 && waited == restart_at);
        abort   = (abort_at >= 0 && waited == abort_at);
        step(1'b0, 1'b0);
        waited++;
        // k_max counts only in the start clock
        accum_compiler_k_max = LutIndexWidth'($urandom);
        if (restart) begin
          // a second start while busy, with other slots, must be ignored
          adapt_compiler_start  = 1'b1;
          adapt_compiler_source = lbg_slot_id_t'((source + 1) % NumSlots);
          adapt_compiler_target = lbg_slot_id_t'((target + 1) % NumSlots);
          $fwrite(out_fd, "X %0d\n", cycle);
        end
        if (abort) begin
          adapt_compiler_abort = 1'b1;
          $fwrite(out_fd, "B %0d\n", cycle);
        end
        if (reset_at >= 0 && waited == reset_at) begin
          $fwrite(out_fd, "Z %0d\n", cycle);
          apply_reset();
          break;
        end
        if (compiler_adapt_done || (abort_at >= 0 && waited > abort_at && !compiler_adapt_busy
                                    && !pending)) begin
          break;
        end
        if (waited > TimeoutClocks) begin
          fail("compile did not end");
          break;
        end
      end
      if (!compiler_adapt_done) $fwrite(out_fd, "E %0d %0d\n", cycle, compiler_adapt_busy);

      // Nothing may move after the end
      repeat (DrainClocks) begin
        step(1'b0, 1'b0);
        if (compiler_adapt_busy) fail("busy after the end of the compile");
      end
      if (pending) fail("store request unanswered at the end");
      for (int s = 0; s < NumSlots; s++) begin
        for (int k = 0; k < LutEntries; k++) begin
          $fwrite(out_fd, "M %0d %0d %h\n", s, k, slot_mem[s][k]);
        end
      end
    end

    $fclose(case_fd);
    $fclose(out_fd);
    $display("tb_compiler: %0d clocks, %0d errors", cycle, errors);
    $finish;
  end

endmodule
