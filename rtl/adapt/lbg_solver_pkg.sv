// Operation records and register names of the solver's vector machine
package lbg_solver_pkg;

  import lbg_adapt_pkg::*;

  // Each submodule of the solver uses only part of the package
  /* verilator lint_off UNUSEDPARAM */

  // Register file: vectors of one binary32 per matrix row
  localparam int unsigned NumVregs = 13;
  localparam int unsigned VregWidth = 4;
  localparam int unsigned LaneWidth = $clog2(NumBasis);

  // Factor RAM: L strictly below the diagonal, row by row
  localparam int unsigned FactorWords = NumBasis * (NumBasis - 1) / 2;
  localparam int unsigned FactorAddrWidth = $clog2(FactorWords);
  localparam int unsigned ComplexWidth = 2 * Fp32Width;

  // Clocks through lbg_solver_conv
  localparam int unsigned ConvLatency = 8;

  typedef logic [VregWidth-1:0] lbg_vreg_t;
  typedef logic [LaneWidth-1:0] lbg_lane_t;
  typedef logic [FactorAddrWidth-1:0] lbg_factor_addr_t;

  // Factor: accumulators, then d and 1/d at the finished lanes. WI keeps 1/d to the end.
  localparam lbg_vreg_t VregWr = 4'd0;
  localparam lbg_vreg_t VregWi = 4'd1;
  localparam lbg_vreg_t VregUr = 4'd2;
  localparam lbg_vreg_t VregUi = 4'd3;
  localparam lbg_vreg_t VregDh = 4'd4;
  localparam lbg_vreg_t VregDl = 4'd5;
  localparam lbg_vreg_t VregXr = 4'd6;
  localparam lbg_vreg_t VregXi = 4'd7;
  // Substitution vector, also the low residual sums
  localparam lbg_vreg_t VregCr = 4'd8;
  localparam lbg_vreg_t VregCi = 4'd9;
  localparam lbg_vreg_t VregP = 4'd10;
  localparam lbg_vreg_t VregQ = 4'd11;
  localparam lbg_vreg_t VregS = 4'd12;

  // The residual's high sums alternate between two vectors per component and reuse registers
  // that only the factor needs
  localparam lbg_vreg_t VregSr0 = VregUr;
  localparam lbg_vreg_t VregSr1 = VregUi;
  localparam lbg_vreg_t VregSi0 = VregWr;
  localparam lbg_vreg_t VregSi1 = VregS;

  // Sequencer phases
  localparam int unsigned InstrWidth = 5;

  typedef logic [InstrWidth-1:0] lbg_instr_t;

  typedef enum logic [4:0] {
    SeqIdle      = 5'd0,
    SeqPrep      = 5'd1,
    SeqPrepFence = 5'd2,
    SeqCopy      = 5'd3,
    SeqRamFence  = 5'd4,
    SeqU         = 5'd5,
    SeqTerms     = 5'd6,
    SeqNewton    = 5'd7,
    SeqScale     = 5'd8,
    SeqBinit     = 5'd9,
    SeqForward   = 5'd10,
    SeqDiagonal  = 5'd11,
    SeqBack      = 5'd12,
    SeqUpdate    = 5'd13,
    SeqResInit   = 5'd14,
    SeqResTerms  = 5'd15,
    SeqResFinal  = 5'd16,
    SeqOutScale  = 5'd17,
    SeqOutCoef   = 5'd18,
    SeqFinish    = 5'd19
  } lbg_solver_phase_e;

  // binary32 constants
  localparam lbg_fp32_t Fp32One = 32'h3F80_0000;
  localparam lbg_fp32_t Fp32MinusZero = 32'h8000_0000;
  localparam lbg_fp32_t Fp32PlusZero = 32'h0000_0000;

  // Operand sources. Max and Min take the larger and smaller magnitude of ports X and Y,
  // Y only when its magnitude is strictly larger. Seed is the reciprocal seed of port X, and
  // Pow2 is 2^shift of the destination lane's column.
  typedef enum logic [3:0] {
    SrcX         = 4'd0,
    SrcY         = 4'd1,
    SrcRam       = 4'd2,
    SrcAccum     = 4'd3,
    SrcOne       = 4'd4,
    SrcMinusZero = 4'd5,
    SrcLambda    = 4'd6,
    SrcStep      = 4'd7,
    SrcSeed      = 4'd8,
    SrcPow2      = 4'd9,
    SrcMax       = 4'd10,
    SrcMin       = 4'd11
  } lbg_solver_src_e;

  typedef enum logic [2:0] {
    DestVreg   = 3'd0,
    DestRamRe  = 3'd1,
    DestRamIm  = 3'd2,
    DestCoefRe = 3'd3,
    DestCoefIm = 3'd4
  } lbg_solver_dest_e;

  typedef struct packed {
    lbg_solver_src_e src;
    logic            neg;
  } lbg_solver_operand_t;

  // Register read port. With swap set, the lane's swap flag (written by the last Max/Min
  // operation of that lane) selects alt instead of vreg.
  typedef struct packed {
    logic      used;
    lbg_vreg_t vreg;
    lbg_vreg_t alt;
    logic      swap;
    lbg_lane_t lane;
  } lbg_solver_port_t;

  // One FMA operation as the sequencer emits it. ram_addr is the read address of a RAM
  // operand or the store address of a RAM destination, never both.
  typedef struct packed {
    lbg_solver_operand_t a;
    lbg_solver_operand_t b;
    lbg_solver_operand_t c;
    lbg_solver_port_t    x;
    lbg_solver_port_t    y;
    lbg_solver_dest_e    dest;
    lbg_vreg_t           dest_vreg;
    lbg_lane_t           dest_lane;
    lbg_factor_addr_t    ram_addr;
    logic                swap_write;
    logic                pivot_check;
  } lbg_solver_op_t;

  // Stream reads of an operation. A diagonal accumulator operand is replaced by the
  // regularized diagonal of lane diag_lane (real part) or +0 (imaginary part).
  typedef struct packed {
    logic                       ram_read;
    logic                       ram_imag;
    logic                       accum_read;
    logic [AccumIndexWidth-1:0] accum_index;
    logic                       accum_imag;
    logic                       accum_low;
    logic                       accum_diag;
  } lbg_solver_stream_t;

  typedef struct packed {
    logic               valid;
    lbg_solver_op_t     op;
    lbg_solver_stream_t stream;
  } lbg_solver_emit_t;

  // Operation with its stream operands, as queued for issue
  typedef struct packed {
    lbg_solver_op_t op;
    lbg_fp32_t      ram_data;
    lbg_fp32_t      accum_data;
  } lbg_solver_queued_t;

  // Destination of an issued operation, carried alongside the FMA
  typedef struct packed {
    logic                   valid;
    logic [FmaTagWidth-1:0] tag;
    lbg_solver_dest_e       dest;
    lbg_vreg_t              vreg;
    lbg_lane_t              lane;
    lbg_factor_addr_t       ram_addr;
  } lbg_solver_flight_t;

  // Write-back of one FMA result
  typedef struct packed {
    logic             valid;
    lbg_solver_dest_e dest;
    lbg_lane_t        lane;
    lbg_factor_addr_t ram_addr;
    lbg_fp32_t        result;
  } lbg_solver_wb_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
