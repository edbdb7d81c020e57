// Program sequencer of the solver
//
// The sequencer walks the solver's program one vector instruction at a time and emits one FMA
// operation per clock whenever the issue queue has credit. Every phase is a nest of counters
// over columns, terms, instructions and lanes, and lbg_solver_decode forms the operation from
// the counters alone. Two fences stop the walk: after the regularized diagonal until every
// result has returned, and before the last term of each factor column until the previous
// column's RAM stores are written. A RAM read also waits for a clock in which a store writes.
module lbg_solver_seq
  import lbg_adapt_pkg::*;
  import lbg_solver_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   solver_seq_start,
    input  logic                   solver_seq_stop,
    input  logic             [1:0] solver_seq_refine_steps,
    input  logic                   solver_seq_credit,
    input  logic                   solver_seq_all_returned,
    input  logic                   solver_seq_stores_written,
    input  logic                   solver_seq_store_due,
    output lbg_solver_emit_t       seq_solver_emit,
    output logic                   seq_solver_finished
);

  localparam lbg_lane_t LastLane = LaneWidth'(NumBasis - 1);


  // Counters
  lbg_solver_phase_e       phase_q;
  lbg_lane_t               col_q;
  lbg_lane_t               term_q;
  lbg_instr_t              instr_q;
  lbg_lane_t               lane_q;
  logic              [1:0] passes_q;
  logic                    first_solve_q;
  logic                    u_step_q;
  logic                    u_imag_q;

  lbg_solver_phase_e       phase_d;
  lbg_lane_t               col_d;
  lbg_lane_t               term_d;
  lbg_instr_t              instr_d;
  lbg_lane_t               lane_d;
  logic              [1:0] passes_d;
  logic                    first_solve_d;
  logic                    u_step_d;
  logic                    u_imag_d;
  logic                    newton_done;
  logic                    u_left;
  logic                    chunk_end;

  logic                    emitting;
  logic                    emit;

  // Loop nests
  always_comb begin
    phase_d       = phase_q;
    col_d         = col_q;
    term_d        = term_q;
    instr_d       = instr_q;
    lane_d        = lane_q;
    passes_d      = passes_q;
    first_solve_d = first_solve_q;
    u_step_d      = u_step_q;
    u_imag_d      = u_imag_q;
    newton_done   = 1'b0;

    unique case (phase_q)
      SeqIdle: begin
      end

      // Ten instructions over every lane
      SeqPrep: begin
        if (emit) begin
          lane_d = lane_q + 1'b1;
          if (lane_q == LastLane) begin
            lane_d  = '0;
            instr_d = instr_q + 1'b1;
            if (instr_q == InstrWidth'(9)) begin
              phase_d = SeqPrepFence;
            end
          end
        end
      end

      SeqPrepFence: begin
        if (solver_seq_all_returned) begin
          phase_d = SeqCopy;
          col_d   = '0;
          lane_d  = '0;
          instr_d = '0;
        end
      end

      // Lanes with two instructions each, column 0 only
      SeqCopy: begin
        if (emit) begin
          instr_d = instr_q + 1'b1;
          if (instr_q == InstrWidth'(1)) begin
            instr_d = '0;
            lane_d  = lane_q + 1'b1;
            if (lane_q == LastLane) begin
              phase_d  = SeqNewton;
              lane_d   = '0;
              u_step_d = 1'b0;
              u_imag_d = 1'b0;
            end
          end
        end
      end

      // The last term of a column reads the factor column that the previous scaling stored
      SeqRamFence: begin
        if (solver_seq_stores_written) begin
          phase_d = SeqU;
          lane_d  = col_q - 1'b1;
          instr_d = '0;
        end
      end

      // u for the last term, k = col-1
      SeqU: begin
        if (emit) begin
          instr_d = instr_q + 1'b1;
          if (instr_q == InstrWidth'(1)) begin
            instr_d = '0;
            phase_d = SeqTerms;
            term_d  = col_q - 1'b1;
            lane_d  = col_q;
          end
        end
      end

      // Terms k = 0..col-1, four instructions over rows col..n-1, with the fence before the
      // last one
      SeqTerms: begin
        if (emit) begin
          lane_d = lane_q + 1'b1;
          if (lane_q == LastLane) begin
            lane_d  = col_q;
            instr_d = instr_q + 1'b1;
            if (instr_q == InstrWidth'(3)) begin
              instr_d = '0;
              term_d  = term_q + 1'b1;
              if (term_q == col_q - 1'b1) begin
                phase_d  = SeqNewton;
                lane_d   = '0;
                u_step_d = 1'b0;
                u_imag_d = 1'b0;
              end else if (term_q == col_q - LaneWidth'(2)) begin
                phase_d = SeqRamFence;
              end
            end
          end
        end
      end

      // Three dependent operations on lane col, each followed by a chunk of the next column's
      // u (k = 0..col-1): lanes 0-7, 8-15 and the rest
      SeqNewton: begin
        if (emit) begin
          if (!u_step_q) begin
            if (u_left) begin
              u_step_d = 1'b1;
            end else if (instr_q == InstrWidth'(2)) begin
              newton_done = 1'b1;
            end else begin
              instr_d = instr_q + 1'b1;
            end
          end else begin
            u_imag_d = !u_imag_q;
            if (u_imag_q) begin
              lane_d = lane_q + 1'b1;
              if (chunk_end) begin
                u_step_d = 1'b0;
                if (instr_q == InstrWidth'(2)) begin
                  newton_done = 1'b1;
                end else begin
                  instr_d = instr_q + 1'b1;
                end
              end
            end
          end
          if (newton_done) begin
            instr_d  = '0;
            u_step_d = 1'b0;
            if (col_q == LastLane) begin
              phase_d = SeqBinit;
              lane_d  = '0;
            end else begin
              phase_d = SeqScale;
              lane_d  = col_q + 1'b1;
            end
          end
        end
      end

      // Rows col+1..n-1, real and imaginary part of each, then the early terms of the next
      // column, which wait in the queue behind the scaling
      SeqScale: begin
        if (emit) begin
          instr_d = instr_q + 1'b1;
          if (instr_q == InstrWidth'(1)) begin
            instr_d = '0;
            lane_d  = lane_q + 1'b1;
            if (lane_q == LastLane) begin
              col_d  = col_q + 1'b1;
              term_d = '0;
              lane_d = col_q + 1'b1;
              if (col_q == '0) begin
                phase_d = SeqRamFence;
              end else begin
                phase_d = SeqTerms;
              end
            end
          end
        end
      end

      SeqBinit: begin
        if (emit) begin
          instr_d = instr_q + 1'b1;
          if (instr_q == InstrWidth'(1)) begin
            instr_d = '0;
            lane_d  = lane_q + 1'b1;
            if (lane_q == LastLane) begin
              phase_d = SeqForward;
              term_d  = '0;
              lane_d  = LaneWidth'(1);
            end
          end
        end
      end

      // Steps k = 0..n-2, four instructions over rows k+1..n-1
      SeqForward: begin
        if (emit) begin
          lane_d = lane_q + 1'b1;
          if (lane_q == LastLane) begin
            lane_d  = term_q + LaneWidth'(2);
            instr_d = instr_q + 1'b1;
            if (instr_q == InstrWidth'(3)) begin
              instr_d = '0;
              term_d  = term_q + 1'b1;
              if (term_q == LastLane - 1'b1) begin
                phase_d = SeqDiagonal;
                lane_d  = LastLane;
              end
            end else begin
              lane_d = term_q + 1'b1;
            end
          end
        end
      end

      // Rows n-1 down to 0, real and imaginary part of each
      SeqDiagonal: begin
        if (emit) begin
          instr_d = instr_q + 1'b1;
          if (instr_q == InstrWidth'(1)) begin
            instr_d = '0;
            lane_d  = lane_q - 1'b1;
            if (lane_q == '0) begin
              phase_d = SeqBack;
              term_d  = LastLane;
              lane_d  = LastLane - 1'b1;
            end
          end
        end
      end

      // Steps k = n-1 down to 1, four instructions over rows k-1 down to 0
      SeqBack: begin
        if (emit) begin
          lane_d = lane_q - 1'b1;
          if (lane_q == '0) begin
            lane_d  = term_q - 1'b1;
            instr_d = instr_q + 1'b1;
            if (instr_q == InstrWidth'(3)) begin
              instr_d = '0;
              term_d  = term_q - 1'b1;
              lane_d  = term_q - LaneWidth'(2);
              if (term_q == LaneWidth'(1)) begin
                phase_d = SeqUpdate;
                lane_d  = '0;
              end
            end
          end
        end
      end

      SeqUpdate: begin
        if (emit) begin
          instr_d = instr_q + 1'b1;
          if (instr_q == InstrWidth'(1)) begin
            instr_d = '0;
            lane_d  = lane_q + 1'b1;
            if (lane_q == LastLane) begin
              lane_d        = '0;
              first_solve_d = 1'b0;
              if (passes_q != '0) begin
                phase_d  = SeqResInit;
                passes_d = passes_q - 1'b1;
              end else begin
                phase_d = SeqOutScale;
              end
            end
          end
        end
      end

      SeqResInit: begin
        if (emit) begin
          instr_d = instr_q + 1'b1;
          if (instr_q == InstrWidth'(3)) begin
            instr_d = '0;
            lane_d  = lane_q + 1'b1;
            if (lane_q == LastLane) begin
              phase_d = SeqResTerms;
              col_d   = '0;
              lane_d  = '0;
            end
          end
        end
      end

      // Columns j = 0..n-1, 32 instructions over every row
      SeqResTerms: begin
        if (emit) begin
          lane_d = lane_q + 1'b1;
          if (lane_q == LastLane) begin
            lane_d  = '0;
            instr_d = instr_q + 1'b1;
            if (instr_q == InstrWidth'(31)) begin
              instr_d = '0;
              col_d   = col_q + 1'b1;
              if (col_q == LastLane) begin
                phase_d = SeqResFinal;
              end
            end
          end
        end
      end

      SeqResFinal: begin
        if (emit) begin
          instr_d = instr_q + 1'b1;
          if (instr_q == InstrWidth'(1)) begin
            instr_d = '0;
            lane_d  = lane_q + 1'b1;
            if (lane_q == LastLane) begin
              phase_d = SeqForward;
              term_d  = '0;
              lane_d  = LaneWidth'(1);
            end
          end
        end
      end

      SeqOutScale: begin
        if (emit) begin
          lane_d = lane_q + 1'b1;
          if (lane_q == LastLane) begin
            phase_d = SeqOutCoef;
            lane_d  = '0;
          end
        end
      end

      SeqOutCoef: begin
        if (emit) begin
          instr_d = instr_q + 1'b1;
          if (instr_q == InstrWidth'(1)) begin
            instr_d = '0;
            lane_d  = lane_q + 1'b1;
            if (lane_q == LastLane) begin
              phase_d = SeqFinish;
            end
          end
        end
      end

      SeqFinish: begin
      end

      default: begin
        phase_d = SeqIdle;
      end
    endcase

    // A stop ends the walk, and a start begins a new one from any phase
    if (solver_seq_stop) begin
      phase_d = SeqIdle;
    end else if (solver_seq_start) begin
      phase_d       = SeqPrep;
      instr_d       = '0;
      lane_d        = '0;
      passes_d      = solver_seq_refine_steps;
      first_solve_d = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q       <= SeqIdle;
      col_q         <= '0;
      term_q        <= '0;
      instr_q       <= '0;
      lane_q        <= '0;
      passes_q      <= '0;
      first_solve_q <= 1'b0;
      u_step_q      <= 1'b0;
      u_imag_q      <= 1'b0;
    end else begin
      phase_q       <= phase_d;
      col_q         <= col_d;
      term_q        <= term_d;
      instr_q       <= instr_d;
      lane_q        <= lane_d;
      passes_q      <= passes_d;
      first_solve_q <= first_solve_d;
      u_step_q      <= u_step_d;
      u_imag_q      <= u_imag_d;
    end
  end

  assign seq_solver_finished = (phase_q == SeqFinish);

  // Operation of the current counters
  lbg_solver_op_t     op;
  lbg_solver_stream_t stream;

  lbg_solver_decode u_decode (
      .seq_decode_phase      (phase_q),
      .seq_decode_col        (col_q),
      .seq_decode_term       (term_q),
      .seq_decode_instr      (instr_q),
      .seq_decode_lane       (lane_q),
      .seq_decode_first_solve(first_solve_q),
      .seq_decode_u_step     (u_step_q),
      .seq_decode_u_imag     (u_imag_q),
      .decode_seq_op         (op),
      .decode_seq_stream     (stream)
  );

  // A RAM read waits while a store takes the port in the next clock
  assign emitting = !(phase_q inside {SeqIdle, SeqPrepFence, SeqRamFence, SeqFinish});
  assign emit = emitting && solver_seq_credit && !solver_seq_stop &&
      !(stream.ram_read && solver_seq_store_due);

  // Next column's u still to emit in the reciprocal phase, and the ends of its chunks
  assign u_left = (col_q != LastLane) && (lane_q < col_q);
  assign chunk_end = (lane_q + 1'b1 == col_q) ||
      ((instr_q == InstrWidth'(0)) && (lane_q == LaneWidth'(7))) ||
      ((instr_q == InstrWidth'(1)) && (lane_q == LaneWidth'(15)));

  // Emitted operation
  logic               emit_valid_q;
  lbg_solver_op_t     emit_op_q;
  lbg_solver_stream_t emit_stream_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_valid_q <= 1'b0;
    end else begin
      emit_valid_q <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      emit_op_q     <= op;
      emit_stream_q <= stream;
    end
  end

  assign seq_solver_emit = '{valid: emit_valid_q, op: emit_op_q, stream: emit_stream_q};

endmodule
