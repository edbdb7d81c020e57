// Operation decode of the solver's sequencer
//
// The decode turns the sequencer's counters into the FMA operation of the current program
// statement: its operand sources and signs, register ports, destination, factor RAM address
// and accumulator entry. It is combinational, and every field follows from the phase, the
// column, term, instruction and lane counters and two flags of the reciprocal phase.
module lbg_solver_decode
  import lbg_adapt_pkg::*;
  import lbg_solver_pkg::*;
(
    input  lbg_solver_phase_e  seq_decode_phase,
    input  lbg_lane_t          seq_decode_col,
    input  lbg_lane_t          seq_decode_term,
    input  lbg_instr_t         seq_decode_instr,
    input  lbg_lane_t          seq_decode_lane,
    input  logic               seq_decode_first_solve,
    input  logic               seq_decode_u_step,
    input  logic               seq_decode_u_imag,
    output lbg_solver_op_t     decode_seq_op,
    output lbg_solver_stream_t decode_seq_stream
);

  // Row bases of the packed triangles, over the whole lane range so that no select leaves the
  // table. Entries past the last row are never used.
  localparam int unsigned LaneSlots = 1 << LaneWidth;

  typedef logic [LaneSlots-1:0][FactorAddrWidth-1:0] factor_base_t;
  typedef logic [LaneSlots-1:0][AccumIndexWidth-1:0] accum_base_t;

  function automatic factor_base_t factor_bases();
    factor_bases = '0;
    for (int i = 0; i < NumBasis; i++) begin
      factor_bases[i] = FactorAddrWidth'(i * (i - 1) / 2);
    end
  endfunction

  function automatic accum_base_t accum_bases();
    accum_bases = '0;
    for (int r = 0; r < NumBasis; r++) begin
      accum_bases[r] = AccumIndexWidth'(r * NumBasis - r * (r - 1) / 2);
    end
  endfunction

  localparam factor_base_t FactorRowBase = factor_bases();
  localparam accum_base_t AccumRowBase = accum_bases();
  localparam logic [AccumIndexWidth-1:0] VectorBase = AccumIndexWidth'(MatrixEntries);

  // Operation templates
  function automatic lbg_solver_operand_t opnd(input lbg_solver_src_e src, input logic neg);
    opnd = '{src: src, neg: neg};
  endfunction

  function automatic lbg_solver_port_t port(input lbg_vreg_t vreg, input lbg_lane_t at);
    port = '{used: 1'b1, vreg: vreg, alt: vreg, swap: 1'b0, lane: at};
  endfunction

  function automatic lbg_solver_port_t swap_port(input lbg_vreg_t vreg, input lbg_vreg_t alt,
                                                 input lbg_lane_t at);
    swap_port = '{used: 1'b1, vreg: vreg, alt: alt, swap: 1'b1, lane: at};
  endfunction

  lbg_solver_phase_e phase;
  lbg_lane_t         column;
  lbg_lane_t         term;
  lbg_instr_t        instruction;
  lbg_lane_t         lane;
  logic              first_solve;
  logic              u_step;
  logic              u_imag;

  assign phase       = seq_decode_phase;
  assign column      = seq_decode_col;
  assign term        = seq_decode_term;
  assign instruction = seq_decode_instr;
  assign lane        = seq_decode_lane;
  assign first_solve = seq_decode_first_solve;
  assign u_step      = seq_decode_u_step;
  assign u_imag      = seq_decode_u_imag;

  // Matrix element A(lane, col) of the residual and the factor
  lbg_lane_t                       row_low;
  lbg_lane_t                       row_high;
  logic      [AccumIndexWidth-1:0] element_index;
  logic                            element_lower;
  logic                            element_diag;

  assign row_low       = (lane < column) ? lane : column;
  assign row_high      = (lane < column) ? column : lane;
  assign element_index = AccumRowBase[row_low] + AccumIndexWidth'(row_high - row_low);
  assign element_lower = (lane > column);
  assign element_diag  = (lane == column);

  // Factor words L(lane, term), L(col, lane), L(lane, col) and L(term, lane)
  lbg_factor_addr_t column_addr;
  lbg_factor_addr_t row_addr;
  lbg_factor_addr_t scale_addr;
  lbg_factor_addr_t back_addr;
  lbg_factor_addr_t next_addr;

  assign column_addr = FactorRowBase[lane] + FactorAddrWidth'(term);
  assign row_addr    = FactorRowBase[column] + FactorAddrWidth'(lane);
  assign scale_addr  = FactorRowBase[lane] + FactorAddrWidth'(column);
  assign back_addr   = FactorRowBase[term] + FactorAddrWidth'(lane);
  assign next_addr   = FactorRowBase[column+1'b1] + FactorAddrWidth'(lane);

  // Residual instruction within one error-free product, and the product's vectors
  logic      [2:0] product_step;
  logic      [1:0] product_index;
  logic            product_tail;
  logic            res_imag_comp;
  lbg_vreg_t       sum_from;
  lbg_vreg_t       sum_to;
  lbg_vreg_t       low_sum;
  lbg_vreg_t       x_vector;
  logic            part_imag;
  logic            part_neg;
  logic            low_imag;
  logic            low_neg;

  // Instructions 0-13 and 16-29 are two products each, 14-15 and 30-31 the low-part terms
  always_comb begin
    res_imag_comp = instruction[4];
    product_tail = (instruction[3:0] >= 4'd14);
    product_index = {instruction[4], (instruction[3:0] >= 4'd7)};
    product_step = (instruction[3:0] >= 4'd7) ? 3'(instruction[3:0] - 4'd7) : instruction[2:0];
    sum_from      = res_imag_comp ? ((product_index[0]) ? VregSi1 : VregSi0)
                                  : ((product_index[0]) ? VregSr1 : VregSr0);
    sum_to        = res_imag_comp ? ((product_index[0]) ? VregSi0 : VregSi1)
                                  : ((product_index[0]) ? VregSr0 : VregSr1);
    low_sum = res_imag_comp ? VregCi : VregCr;

    // Products -ar*xr, ai*xi for the real part, -ar*xi, -ai*xr for the imaginary part
    unique case (product_index)
      2'd0: begin
        part_imag = 1'b0;
        part_neg  = 1'b1;
        x_vector  = VregXr;
      end
      2'd1: begin
        part_imag = 1'b1;
        part_neg  = 1'b0;
        x_vector  = VregXi;
      end
      2'd2: begin
        part_imag = 1'b0;
        part_neg  = 1'b1;
        x_vector  = VregXi;
      end
      default: begin
        part_imag = 1'b1;
        part_neg  = 1'b1;
        x_vector  = VregXr;
      end
    endcase

    // Low terms -alr*xr, ali*xi and -alr*xi, -ali*xr
    low_imag = instruction[0];
    low_neg  = !(instruction[0] && !res_imag_comp);
    if (product_tail) begin
      x_vector = (instruction[0] ^ res_imag_comp) ? VregXi : VregXr;
    end
  end

  // Operation of the current counters
  lbg_solver_op_t     op;
  lbg_solver_stream_t stream;

  always_comb begin
    op = '{
        a: opnd(SrcOne, 1'b0),
        b: opnd(SrcOne, 1'b0),
        c: opnd(SrcMinusZero, 1'b0),
        x: '0,
        y: '0,
        dest: DestVreg,
        dest_vreg: VregP,
        dest_lane: lane,
        ram_addr: '0,
        swap_write: 1'b0,
        pivot_check: 1'b0
    };
    stream = '0;

    unique case (phase)
      // Two-sum of the diagonal's high part and lambda, then the low part
      SeqPrep: begin
        stream.accum_read  = 1'b1;
        stream.accum_index = AccumRowBase[lane];
        unique case (instruction)
          5'd0: begin
            op.a = opnd(SrcAccum, 1'b0);
            op.c = opnd(SrcLambda, 1'b0);
            op.dest_vreg = VregP;
          end
          5'd1: begin
            op.x = port(VregP, lane);
            op.a = opnd(SrcX, 1'b0);
            op.c = opnd(SrcAccum, 1'b1);
            op.dest_vreg = VregQ;
          end
          5'd2: begin
            op.x = port(VregP, lane);
            op.y = port(VregQ, lane);
            op.a = opnd(SrcX, 1'b0);
            op.c = opnd(SrcY, 1'b1);
            op.dest_vreg = VregDl;
            stream.accum_read = 1'b0;
          end
          5'd3: begin
            op.y = port(VregQ, lane);
            op.a = opnd(SrcLambda, 1'b0);
            op.c = opnd(SrcY, 1'b1);
            op.dest_vreg = VregQ;
            stream.accum_read = 1'b0;
          end
          5'd4: begin
            op.x = port(VregDl, lane);
            op.a = opnd(SrcAccum, 1'b0);
            op.c = opnd(SrcX, 1'b1);
            op.dest_vreg = VregDl;
          end
          5'd5: begin
            op.x = port(VregDl, lane);
            op.y = port(VregQ, lane);
            op.a = opnd(SrcX, 1'b0);
            op.c = opnd(SrcY, 1'b0);
            op.dest_vreg = VregQ;
            stream.accum_read = 1'b0;
          end
          5'd6: begin
            op.x = port(VregQ, lane);
            op.a = opnd(SrcX, 1'b0);
            op.c = opnd(SrcAccum, 1'b0);
            op.dest_vreg = VregQ;
            stream.accum_low = 1'b1;
          end
          5'd7: begin
            op.x = port(VregP, lane);
            op.y = port(VregQ, lane);
            op.a = opnd(SrcMax, 1'b0);
            op.c = opnd(SrcMin, 1'b0);
            op.dest_vreg = VregDh;
            op.swap_write = 1'b1;
            stream.accum_read = 1'b0;
          end
          5'd8: begin
            op.x = port(VregDh, lane);
            op.y = swap_port(VregP, VregQ, lane);
            op.a = opnd(SrcX, 1'b0);
            op.c = opnd(SrcY, 1'b1);
            op.dest_vreg = VregDl;
            stream.accum_read = 1'b0;
          end
          default: begin
            op.x = swap_port(VregQ, VregP, lane);
            op.y = port(VregDl, lane);
            op.a = opnd(SrcX, 1'b0);
            op.c = opnd(SrcY, 1'b1);
            op.dest_vreg = VregDl;
            stream.accum_read = 1'b0;
          end
        endcase
      end

      // Column 0 starts as the first column of the matrix
      SeqCopy: begin
        stream.accum_read = 1'b1;
        stream.accum_index = AccumIndexWidth'(lane);
        stream.accum_imag = instruction[0];
        stream.accum_diag = element_diag;
        op.a = opnd(SrcAccum, instruction[0] && element_lower);
        op.dest_vreg = instruction[0] ? VregWi : VregWr;
      end

      // u_k = d_k * L(col, k)
      SeqU: begin
        stream.ram_read = 1'b1;
        stream.ram_imag = instruction[0];
        op.ram_addr = row_addr;
        op.x = port(VregWr, lane);
        op.a = opnd(SrcX, 1'b0);
        op.b = opnd(SrcRam, 1'b0);
        op.dest_vreg = instruction[0] ? VregUi : VregUr;
      end

      // W(i, col) -= L(i, k) * conj(u_k), the first term starting from A(i, col)
      SeqTerms: begin
        stream.ram_read = 1'b1;
        stream.ram_imag = (instruction == 5'd1) || (instruction == 5'd2);
        op.ram_addr = column_addr;
        op.x = port(instruction[1] ? VregUi : VregUr, term);
        op.y = port(instruction[0] ? VregWi : VregWr, lane);
        op.a = opnd(SrcRam, instruction != 5'd3);
        op.b = opnd(SrcX, 1'b0);
        op.c = opnd(SrcY, 1'b0);
        op.dest_vreg = instruction[0] ? VregWi : VregWr;
        if (term == '0 && !instruction[1]) begin
          op.y = '0;
          op.c = opnd(SrcAccum, instruction[0] && element_lower);
          stream.accum_read = 1'b1;
          stream.accum_index = element_index;
          stream.accum_imag = instruction[0];
          stream.accum_diag = element_diag;
        end
      end

      // Reciprocal of d by the seed and one cubic step
      SeqNewton: begin
        op.dest_lane = column;
        if (u_step) begin
          stream.ram_read = 1'b1;
          stream.ram_imag = u_imag;
          op.ram_addr = next_addr;
          op.x = port(VregWr, lane);
          op.a = opnd(SrcX, 1'b0);
          op.b = opnd(SrcRam, 1'b0);
          op.dest_lane = lane;
          op.dest_vreg = u_imag ? VregUi : VregUr;
        end else begin
          unique case (instruction)
            5'd0: begin
              op.x = port(VregWr, column);
              op.a = opnd(SrcX, 1'b1);
              op.b = opnd(SrcSeed, 1'b0);
              op.c = opnd(SrcOne, 1'b0);
              op.dest_vreg = VregP;
              op.pivot_check = 1'b1;
            end
            5'd1: begin
              op.x = port(VregP, column);
              op.a = opnd(SrcX, 1'b0);
              op.b = opnd(SrcX, 1'b0);
              op.c = opnd(SrcX, 1'b0);
              op.dest_vreg = VregQ;
            end
            default: begin
              op.x = port(VregWr, column);
              op.y = port(VregQ, column);
              op.a = opnd(SrcSeed, 1'b0);
              op.b = opnd(SrcY, 1'b0);
              op.c = opnd(SrcSeed, 1'b0);
              op.dest_vreg = VregWi;
            end
          endcase
        end
      end

      // L(i, col) = W(i, col) / d_col into the RAM
      SeqScale: begin
        op.x = port(instruction[0] ? VregWi : VregWr, lane);
        op.y = port(VregWi, column);
        op.a = opnd(SrcX, 1'b0);
        op.b = opnd(SrcY, 1'b0);
        op.dest = instruction[0] ? DestRamIm : DestRamRe;
        op.ram_addr = scale_addr;
      end

      // Right-hand side of the first solve
      SeqBinit: begin
        stream.accum_read = 1'b1;
        stream.accum_index = VectorBase + AccumIndexWidth'(lane);
        stream.accum_imag = instruction[0];
        op.a = opnd(SrcAccum, 1'b0);
        op.dest_vreg = instruction[0] ? VregCi : VregCr;
      end

      // y(i) -= L(i, k) * y(k)
      SeqForward: begin
        stream.ram_read = 1'b1;
        stream.ram_imag = instruction[1];
        op.ram_addr = column_addr;
        op.x = port((instruction[0] ^ instruction[1]) ? VregCi : VregCr, term);
        op.y = port(instruction[0] ? VregCi : VregCr, lane);
        op.a = opnd(SrcRam, instruction != 5'd2);
        op.b = opnd(SrcX, 1'b0);
        op.c = opnd(SrcY, 1'b0);
        op.dest_vreg = instruction[0] ? VregCi : VregCr;
      end

      SeqDiagonal: begin
        op.x = port(instruction[0] ? VregCi : VregCr, lane);
        op.y = port(VregWi, lane);
        op.a = opnd(SrcX, 1'b0);
        op.b = opnd(SrcY, 1'b0);
        op.dest_vreg = instruction[0] ? VregCi : VregCr;
      end

      // y(i) -= conj(L(k, i)) * y(k)
      SeqBack: begin
        stream.ram_read = 1'b1;
        stream.ram_imag = instruction[1];
        op.ram_addr = back_addr;
        op.x = port((instruction[0] ^ instruction[1]) ? VregCi : VregCr, term);
        op.y = port(instruction[0] ? VregCi : VregCr, lane);
        op.a = opnd(SrcRam, instruction != 5'd3);
        op.b = opnd(SrcX, 1'b0);
        op.c = opnd(SrcY, 1'b0);
        op.dest_vreg = instruction[0] ? VregCi : VregCr;
      end

      // x = y after the first solve, x += y after a correction
      SeqUpdate: begin
        op.x = port(instruction[0] ? VregCi : VregCr, lane);
        op.a = opnd(SrcX, 1'b0);
        op.dest_vreg = instruction[0] ? VregXi : VregXr;
        if (!first_solve) begin
          op.y = port(instruction[0] ? VregXi : VregXr, lane);
          op.c = opnd(SrcY, 1'b0);
        end
      end

      // High and low sums start from b
      SeqResInit: begin
        stream.accum_read = 1'b1;
        stream.accum_index = VectorBase + AccumIndexWidth'(lane);
        stream.accum_imag = instruction[0];
        stream.accum_low = instruction[1];
        op.a = opnd(SrcAccum, 1'b0);
        unique case (instruction[1:0])
          2'd0: op.dest_vreg = VregSr0;
          2'd1: op.dest_vreg = VregSi0;
          2'd2: op.dest_vreg = VregCr;
          default: op.dest_vreg = VregCi;
        endcase
      end

      // Error-free products of A(i, col) and x(col) into the sums of row i
      SeqResTerms: begin
        stream.accum_index = element_index;
        stream.accum_diag  = element_diag;
        if (product_tail) begin
          stream.accum_read = 1'b1;
          stream.accum_imag = low_imag;
          stream.accum_low = 1'b1;
          op.x = port(x_vector, column);
          op.y = port(low_sum, lane);
          op.a = opnd(SrcAccum, low_neg ^ (low_imag && element_lower));
          op.b = opnd(SrcX, 1'b0);
          op.c = opnd(SrcY, 1'b0);
          op.dest_vreg = low_sum;
        end else begin
          unique case (product_step)
            3'd0: begin
              stream.accum_read = 1'b1;
              stream.accum_imag = part_imag;
              op.x = port(x_vector, column);
              op.a = opnd(SrcAccum, part_neg ^ (part_imag && element_lower));
              op.b = opnd(SrcX, 1'b0);
              op.dest_vreg = VregP;
            end
            3'd1: begin
              stream.accum_read = 1'b1;
              stream.accum_imag = part_imag;
              op.x = port(x_vector, column);
              op.y = port(VregP, lane);
              op.a = opnd(SrcAccum, part_neg ^ (part_imag && element_lower));
              op.b = opnd(SrcX, 1'b0);
              op.c = opnd(SrcY, 1'b1);
              op.dest_vreg = VregQ;
            end
            3'd2, 3'd6: begin
              op.x = port(VregQ, lane);
              op.y = port(low_sum, lane);
              op.a = opnd(SrcX, 1'b0);
              op.c = opnd(SrcY, 1'b0);
              op.dest_vreg = low_sum;
            end
            3'd3: begin
              op.x = port(sum_from, lane);
              op.y = port(VregP, lane);
              op.a = opnd(SrcMax, 1'b0);
              op.c = opnd(SrcMin, 1'b0);
              op.dest_vreg = sum_to;
              op.swap_write = 1'b1;
            end
            3'd4: begin
              op.x = port(sum_to, lane);
              op.y = swap_port(sum_from, VregP, lane);
              op.a = opnd(SrcX, 1'b0);
              op.c = opnd(SrcY, 1'b1);
              op.dest_vreg = VregQ;
            end
            default: begin
              op.x = swap_port(VregP, sum_from, lane);
              op.y = port(VregQ, lane);
              op.a = opnd(SrcX, 1'b0);
              op.c = opnd(SrcY, 1'b1);
              op.dest_vreg = VregQ;
            end
          endcase
        end
      end

      // r = S + C, the input of the correction solve
      SeqResFinal: begin
        op.x = port(instruction[0] ? VregSi0 : VregSr0, lane);
        op.y = port(instruction[0] ? VregCi : VregCr, lane);
        op.a = opnd(SrcX, 1'b0);
        op.c = opnd(SrcY, 1'b0);
        op.dest_vreg = instruction[0] ? VregCi : VregCr;
      end

      // K(c) = step * 2^s(c)
      SeqOutScale: begin
        op.a = opnd(SrcStep, 1'b0);
        op.b = opnd(SrcPow2, 1'b0);
        op.dest_vreg = VregP;
      end

      SeqOutCoef: begin
        op.x = port(instruction[0] ? VregXi : VregXr, lane);
        op.y = port(VregP, lane);
        op.a = opnd(SrcX, 1'b0);
        op.b = opnd(SrcY, 1'b0);
        op.dest = instruction[0] ? DestCoefIm : DestCoefRe;
      end

      default: begin
      end
    endcase
  end

  assign decode_seq_op     = op;
  assign decode_seq_stream = stream;

endmodule
