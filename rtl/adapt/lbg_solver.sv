// Regularized LDL^H solver with iterative refinement on the shared binary32 FMA
//
// A sequencer emits the solver's program one FMA operation per clock. Each operation reads
// its RAM and accumulator operands while it runs down a fixed delay line, where the 48-bit
// accumulator values are split into binary32 high and low parts, and then waits in a queue
// until its register operands are written. The factor L lives in a single-port RAM, the
// vectors in a two-read RAM, and the coefficients in output registers that the last
// instructions of the program write and that read +0 until done. Each coefficient component
// is checked for an infinity or a NaN as it is written, so the done clock flags a non-finite
// result without a further pass.
module lbg_solver
  import lbg_adapt_pkg::*;
  import lbg_solver_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             adapt_solver_start,
    input  logic                                             adapt_solver_abort,
    input  lbg_solve_cfg_t                                   adapt_solver_cfg,
    output lbg_accum_rd_req_t                                solver_accum_rd_req,
    input  lbg_accum_rd_rsp_t                                accum_solver_rd_rsp,
    input  logic              [NumBasis-1:0][ShiftWidth-1:0] accum_solver_shift,
    output lbg_fma_req_t                                     solver_fma_req,
    input  lbg_fma_rsp_t                                     fma_solver_rsp,
    output logic                                             solver_adapt_done,
    output logic                                             solver_adapt_pivot_fail,
    output logic                                             solver_adapt_nonfinite,
    output logic                                             solver_adapt_busy,
    output lbg_cfp32_t        [NumBasis-1:0]                 solver_compiler_coef
);

  localparam int unsigned QueueDepth = 24;
  localparam int unsigned FetchStages = AccumReadLatency + ConvLatency;
  localparam int unsigned RamDataStage = 2;
  localparam int unsigned CountWidth = 7;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + FetchStages + 2);
  localparam int unsigned ExpWidth = 8;
  localparam int unsigned FractionWidth = 23;

  typedef enum logic [1:0] {
    SolverIdle  = 2'd0,
    SolverRun   = 2'd1,
    SolverFlush = 2'd2,
    SolverDone  = 2'd3
  } solver_state_e;

  // Control
  solver_state_e state_q;
  logic          failed_q;
  logic          start;
  logic          start_q;
  logic          flush;
  logic          seq_finished;
  logic          issue_pivot_fail;
  logic          issue_idle;
  logic          all_returned;
  logic          stores_written;
  logic          store_due;
  logic          ram_write_q;
  logic          nonfinite_q;

  assign start = adapt_solver_start && (state_q inside {SolverIdle, SolverDone});
  assign flush = (state_q == SolverFlush);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= SolverIdle;
      failed_q <= 1'b0;
    end else begin
      unique case (state_q)
        SolverIdle, SolverDone: begin
          state_q <= start ? SolverRun : SolverIdle;
          if (start) begin
            failed_q <= 1'b0;
          end
        end
        // An abort while busy wins over a pivot failure, also one found before it, so that
        // no done follows the abort
        SolverRun: begin
          if (issue_pivot_fail || adapt_solver_abort) begin
            state_q  <= SolverFlush;
            failed_q <= issue_pivot_fail && !adapt_solver_abort;
          end else if (seq_finished && all_returned) begin
            state_q <= SolverDone;
          end
        end
        SolverFlush: begin
          if (adapt_solver_abort) begin
            failed_q <= 1'b0;
          end
          if (issue_idle && !ram_write_q) begin
            state_q <= (failed_q && !adapt_solver_abort) ? SolverDone : SolverIdle;
          end
        end
        default: begin
          state_q <= SolverIdle;
        end
      endcase
    end
  end

  assign solver_adapt_busy       = (state_q == SolverRun) || (state_q == SolverFlush);
  assign solver_adapt_done       = (state_q == SolverDone);
  assign solver_adapt_pivot_fail = (state_q == SolverDone) && failed_q;
  assign solver_adapt_nonfinite  = (state_q == SolverDone) && !failed_q && nonfinite_q;

  // Configuration taken with the start. The inputs are sampled on every clock and copied one
  // clock after the start, so that the wide load enable comes from a flop.
  lbg_fp32_t                                lambda_sample_q;
  lbg_fp32_t                                step_sample_q;
  lbg_fp32_t                                threshold_sample_q;
  logic      [NumBasis-1:0][ShiftWidth-1:0] shift_sample_q;
  lbg_fp32_t                                lambda_q;
  lbg_fp32_t                                step_q;
  lbg_fp32_t                                threshold_q;
  logic      [NumBasis-1:0][ShiftWidth-1:0] shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= start;
    end
  end

  always_ff @(posedge clk) begin
    lambda_sample_q    <= adapt_solver_cfg.regularization;
    step_sample_q      <= adapt_solver_cfg.step_size;
    threshold_sample_q <= adapt_solver_cfg.pivot_threshold;
    shift_sample_q     <= accum_solver_shift;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lambda_q    <= '0;
      step_q      <= '0;
      threshold_q <= '0;
      shift_q     <= '0;
    end else if (start_q) begin
      lambda_q    <= lambda_sample_q;
      step_q      <= step_sample_q;
      threshold_q <= threshold_sample_q;
      shift_q     <= shift_sample_q;
    end
  end

  // Sequencer
  lbg_solver_emit_t emit;
  logic             credit;

  lbg_solver_seq u_seq (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .solver_seq_start         (start),
      .solver_seq_stop          (flush),
      .solver_seq_refine_steps  (adapt_solver_cfg.refine_steps),
      .solver_seq_credit        (credit),
      .solver_seq_all_returned  (all_returned),
      .solver_seq_stores_written(stores_written),
      .solver_seq_store_due     (store_due),
      .seq_solver_emit          (emit),
      .seq_solver_finished      (seq_finished)
  );

  // Stream reads. The RAM serves one read or one store a clock. A store is known a clock
  // ahead from the operation returning from the FMA, and the sequencer holds any read back
  // for that clock.
  lbg_factor_addr_t                    ram_write_addr_q;
  logic             [ComplexWidth-1:0] ram_write_data_q;
  logic             [ComplexWidth-1:0] ram_rdata;
  logic                                ram_read;
  logic                                ram_en;
  lbg_factor_addr_t                    ram_addr;

  assign ram_read = emit.valid && emit.stream.ram_read;
  assign ram_en   = ram_read || ram_write_q;
  assign ram_addr = ram_write_q ? ram_write_addr_q : emit.op.ram_addr;

  lbg_ram_1rw #(
      .Depth(FactorWords),
      .Width(ComplexWidth)
  ) u_factor_ram (
      .clk  (clk),
      .en   (ram_en),
      .write(ram_write_q),
      .addr (ram_addr),
      .wdata(ram_write_data_q),
      .rdata(ram_rdata)
  );

  assign solver_accum_rd_req = '{
          valid: emit.valid && emit.stream.accum_read,
          index: emit.stream.accum_index
      };

  // Delay line that meets the stream data
  logic                                  line_valid_q [             1:FetchStages];
  lbg_solver_op_t                        line_op_q    [             1:FetchStages];
  lbg_solver_stream_t                    line_stream_q[             1:FetchStages];
  logic               [ComplexWidth-1:0] ram_word_q;
  lbg_fp32_t                             line_ram_q   [RamDataStage+1:FetchStages];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 1; s <= FetchStages; s++) begin
        line_valid_q[s] <= 1'b0;
      end
    end else begin
      line_valid_q[1] <= emit.valid && !flush;
      for (int s = 2; s <= FetchStages; s++) begin
        line_valid_q[s] <= line_valid_q[s-1] && !flush;
      end
    end
  end

  always_ff @(posedge clk) begin
    line_op_q[1]     <= emit.op;
    line_stream_q[1] <= emit.stream;
    for (int s = 2; s <= FetchStages; s++) begin
      line_op_q[s]     <= line_op_q[s-1];
      line_stream_q[s] <= line_stream_q[s-1];
    end
    ram_word_q <= ram_rdata;
    line_ram_q[RamDataStage+1] <= line_stream_q[RamDataStage].ram_imag ?
        ram_word_q[Fp32Width+:Fp32Width] : ram_word_q[Fp32Width-1:0];
    for (int s = RamDataStage + 2; s <= FetchStages; s++) begin
      line_ram_q[s] <= line_ram_q[s-1];
    end
  end

  // Accumulator values converted on the way
  logic signed [AccumWidth-1:0] conv_in;
  lbg_fp32_t                    conv_high;
  lbg_fp32_t                    conv_low;

  assign conv_in = line_stream_q[AccumReadLatency].accum_imag ? accum_solver_rd_rsp.im
                                                                : accum_solver_rd_rsp.re;

  lbg_solver_conv u_conv (
      .clk     (clk),
      .in_value(conv_in),
      .out_high(conv_high),
      .out_low (conv_low)
  );

  // A diagonal element is the regularized diagonal, which is final from the first factor
  // column on because the sequencer fences after computing it
  lbg_fp32_t          [      NumBasis-1:0] diag_high;
  lbg_fp32_t          [      NumBasis-1:0] diag_low;
  logic                                    last_diag;
  logic                                    last_imag;
  logic                                    last_low;
  lbg_fp32_t                               accum_value;
  lbg_solver_queued_t                      queue_push_data;

  // Padded so that the lane select never leaves the array
  lbg_fp32_t          [(1<<LaneWidth)-1:0] diag_high_view;
  lbg_fp32_t          [(1<<LaneWidth)-1:0] diag_low_view;

  always_comb begin
    diag_high_view               = '0;
    diag_low_view                = '0;
    diag_high_view[NumBasis-1:0] = diag_high;
    diag_low_view[NumBasis-1:0]  = diag_low;
  end

  assign last_diag = line_stream_q[FetchStages].accum_diag;
  assign last_imag = line_stream_q[FetchStages].accum_imag;
  assign last_low  = line_stream_q[FetchStages].accum_low;

  always_comb begin
    if (last_diag) begin
      if (last_imag) begin
        accum_value = Fp32PlusZero;
      end else begin
        accum_value = last_low ? diag_low_view[line_op_q[FetchStages].dest_lane]
                               : diag_high_view[line_op_q[FetchStages].dest_lane];
      end
    end else begin
      accum_value = last_low ? conv_low : conv_high;
    end
  end

  assign queue_push_data = '{
          op: line_op_q[FetchStages],
          ram_data: line_ram_q[FetchStages],
          accum_data: accum_value
      };

  // Issue queue, with credit for every operation between the sequencer and its head
  lbg_solver_queued_t                              queue_head;
  logic                                            queue_empty;
  logic                                            queue_full;
  logic                                            queue_pop;
  logic               [$clog2(QueueDepth + 1)-1:0] queue_level;
  logic               [       QueueCountWidth-1:0] queued_q;

  lbg_fifo #(
      .Depth(QueueDepth),
      .Width($bits(lbg_solver_queued_t))
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .push     (line_valid_q[FetchStages] && !flush),
      .push_data(queue_push_data),
      .full     (queue_full),
      .pop      (queue_pop),
      .pop_data (queue_head),
      .empty    (queue_empty),
      .level    (queue_level)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
    end else if (start_q || flush) begin
      queued_q <= '0;
    end else begin
      queued_q <= queued_q + QueueCountWidth'(emit.valid) - QueueCountWidth'(queue_pop);
    end
  end

  assign credit = (queued_q + QueueCountWidth'(emit.valid)) < QueueCountWidth'(QueueDepth);

  // Issue
  lbg_solver_wb_t wb;

  lbg_solver_issue u_issue (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .solver_issue_clear     (start_q),
      .solver_issue_flush     (flush),
      .solver_issue_lambda    (lambda_q),
      .solver_issue_step      (step_q),
      .solver_issue_threshold (threshold_q),
      .solver_issue_shift     (shift_q),
      .queue_issue_empty      (queue_empty),
      .queue_issue_head       (queue_head),
      .issue_queue_pop        (queue_pop),
      .solver_fma_req         (solver_fma_req),
      .fma_solver_rsp         (fma_solver_rsp),
      .issue_solver_wb        (wb),
      .issue_solver_pivot_fail(issue_pivot_fail),
      .issue_solver_idle      (issue_idle),
      .issue_solver_store_due (store_due),
      .issue_solver_diag_high (diag_high),
      .issue_solver_diag_low  (diag_low)
  );

  // Fence counts: operations not yet written back, and RAM stores not yet written
  logic [CountWidth-1:0] outstanding_q;
  logic [CountWidth-1:0] stores_q;
  logic                  emit_store;

  assign emit_store = emit.valid && (emit.op.dest == DestRamIm);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      stores_q      <= '0;
    end else if (start_q) begin
      outstanding_q <= '0;
      stores_q      <= '0;
    end else begin
      outstanding_q <= outstanding_q + CountWidth'(emit.valid) - CountWidth'(wb.valid);
      stores_q      <= stores_q + CountWidth'(emit_store) - CountWidth'(ram_write_q);
    end
  end

  assign all_returned   = (outstanding_q == '0) && !emit.valid;
  assign stores_written = (stores_q == '0) && !emit_store;

  // RAM stores pair the real part with the imaginary part that follows it
  lbg_fp32_t store_real_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_write_q <= 1'b0;
    end else begin
      ram_write_q <= wb.valid && (wb.dest == DestRamIm);
    end
  end

  always_ff @(posedge clk) begin
    if (wb.valid && (wb.dest == DestRamRe)) begin
      store_real_q <= wb.result;
    end
    if (wb.valid && (wb.dest == DestRamIm)) begin
      ram_write_addr_q <= wb.ram_addr;
      ram_write_data_q <= {wb.result, store_real_q};
    end
  end

  // Coefficients, shown from the done clock of a successful solve until the next start
  lbg_cfp32_t [NumBasis-1:0] coef_q;
  logic                      coef_shown_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_shown_q <= 1'b0;
    end else if (start) begin
      coef_shown_q <= 1'b0;
    end else if (state_q == SolverRun && seq_finished && all_returned && !issue_pivot_fail &&
                 !adapt_solver_abort) begin
      coef_shown_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumBasis; c++) begin
      if (wb.valid && (wb.dest == DestCoefRe) && (wb.lane == LaneWidth'(c))) begin
        coef_q[c].re <= wb.result;
      end
      if (wb.valid && (wb.dest == DestCoefIm) && (wb.lane == LaneWidth'(c))) begin
        coef_q[c].im <= wb.result;
      end
    end
  end

  assign solver_compiler_coef = coef_shown_q ? coef_q : '0;

  // Non-finite coefficients, exponent field all ones
  logic wb_coef;

  assign wb_coef = wb.valid && ((wb.dest == DestCoefRe) || (wb.dest == DestCoefIm));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonfinite_q <= 1'b0;
    end else if (start) begin
      nonfinite_q <= 1'b0;
    end else if (wb_coef && (&wb.result[FractionWidth+:ExpWidth])) begin
      nonfinite_q <= 1'b1;
    end
  end

  // The accumulator's own settings, the response valid and the queue status are observed by
  // the bound checker only
  logic unused_inputs;

  assign unused_inputs = ^{
    adapt_solver_cfg.order_shift,
    adapt_solver_cfg.auto_shift,
    adapt_solver_cfg.proc_samples,
    accum_solver_rd_rsp.valid,
    queue_full,
    queue_level
  };

endmodule
