// LUT compiler. For each of the 64 entries it reads the beam's current slot word, evaluates the
// five-term update polynomial of every branch and component at k/64 by Horner's rule on the
// shared FMA, subtracts 2^14 times it from the old base value in a last FMA, converts the result
// to a saturated 16-bit integer and writes the word into the TARGET slot. The FMA work runs in
// rounds of the 16 chains of one entry, one request a clock, while the store port reads the
// next word and writes the last finished one in between. Above the hold entry, one past the
// accumulator's highest populated index, every entry evaluates the polynomial at the hold entry
// and leaves the saturation count alone. An entry adds to the count when its Write is answered.
module lbg_lut_compiler
  import lbg_pkg::*;
  import lbg_adapt_pkg::*;
#(
    localparam int unsigned SatCountWidth = $clog2(2 * NumBranches * LutEntries) + 1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               adapt_compiler_start,
    input  lbg_chain_id_t                      adapt_compiler_chain,
    input  lbg_slot_id_t                       adapt_compiler_source,
    input  lbg_slot_id_t                       adapt_compiler_target,
    input  logic                               adapt_compiler_abort,
    input  lbg_cfp32_t                         solver_compiler_coef    [NumBasis],
    input  logic           [LutIndexWidth-1:0] accum_compiler_k_max,
    output lbg_fma_req_t                       compiler_fma_req,
    input  lbg_fma_rsp_t                       fma_compiler_rsp,
    output lbg_store_req_t                     compiler_store_req,
    input  lbg_store_rsp_t                     store_compiler_rsp,
    output lbg_chain_id_t                      compiler_adapt_chain,
    output logic                               compiler_adapt_busy,
    output logic                               compiler_adapt_done,
    output logic                               compiler_adapt_error,
    output logic           [SatCountWidth-1:0] compiler_adapt_sat_count
);

  localparam int unsigned Chains = 2 * NumBranches;
  localparam int unsigned ChainWidth = $clog2(Chains);
  localparam int unsigned Steps = NumOrders;
  localparam int unsigned StepWidth = $clog2(Steps);
  localparam int unsigned FinalStep = Steps - 1;
  localparam int unsigned TermWidth = $clog2(Steps - 1);
  localparam int unsigned RoundClocks = (FmaLatency + 2 > Chains) ? FmaLatency + 2 : Chains;
  localparam int unsigned PosWidth = $clog2(RoundClocks);
  localparam int unsigned EntryWidth = LutIndexWidth + 1;
  localparam int unsigned OutstandingWidth = $clog2(FmaLatency + 2) + 1;
  localparam logic [EntryWidth-1:0] EntryEnd = EntryWidth'(LutEntries);
  localparam logic [LutIndexWidth-1:0] LastEntry = LutIndexWidth'(LutEntries - 1);
  localparam lbg_fp32_t MinusScale = 32'hC680_0000;

  // binary32 fields
  localparam int unsigned ExpWidth = 8;
  localparam int unsigned FractionWidth = 23;
  localparam int unsigned MantWidth = FractionWidth + 1;
  localparam logic [ExpWidth-1:0] ExpBias = 8'd127;
  localparam logic [ExpWidth-1:0] ExpHalf = 8'd126;
  localparam logic [ExpWidth-1:0] ExpBig = 8'd143;
  localparam logic [ExpWidth-1:0] ExpShiftBase = 8'd150;
  localparam logic [SampleWidth-1:0] PositiveLimit = {1'b0, {(SampleWidth - 1) {1'b1}}};
  localparam logic [SampleWidth-1:0] NegativeLimit = {1'b1, {(SampleWidth - 1) {1'b0}}};
  localparam logic signed [SampleWidth-1:0] SampleMax = 16'sh7FFF;
  localparam logic signed [SampleWidth-1:0] SampleMin = -16'sh8000;

  typedef enum logic [1:0] {
    BufferEmpty   = 2'd0,
    BufferWaiting = 2'd1,
    BufferConvert = 2'd2,
    BufferFull    = 2'd3
  } buffer_state_e;

  typedef enum logic [1:0] {
    WordFree    = 2'd0,
    WordFilling = 2'd1,
    WordFull    = 2'd2
  } word_state_e;

  // Entry k/64 as binary32, exact
  function automatic lbg_fp32_t entry_ratio(logic [LutIndexWidth-1:0] k);
    lbg_fp32_t value;
    value = '0;
    for (int p = 0; p < LutIndexWidth; p++) begin
      if (k[p]) begin
        value = {
          1'b0,
          ExpWidth'(int'(ExpBias) - LutIndexWidth + p),
          FractionWidth'((32'(k) << (FractionWidth - p)) & ((1 << FractionWidth) - 1))
        };
      end
    end
    return value;
  endfunction

  // 16-bit integer as binary32, exact
  function automatic lbg_fp32_t integer_to_fp32(logic signed [SampleWidth-1:0] v);
    logic [SampleWidth:0] magnitude;
    lbg_fp32_t value;
    magnitude = v[SampleWidth-1] ?
        (SampleWidth + 1)'(-$signed({v[SampleWidth-1], v})) : (SampleWidth + 1)'(v);
    value = '0;
    for (int p = 0; p <= SampleWidth; p++) begin
      if (magnitude[p]) begin
        value = {
          v[SampleWidth-1],
          ExpWidth'(int'(ExpBias) + p),
          FractionWidth'((32'(magnitude) << (FractionWidth - p)) & ((1 << FractionWidth) - 1))
        };
      end
    end
    return value;
  endfunction

  // Start, stop and end
  logic                              busy_q;
  logic                              stop_q;
  logic                              abort_q;
  logic                              done_q;
  logic                              error_q;
  logic                              start;
  logic                              store_fail;
  logic                              finish_ok;
  logic                              finish_stop;
  lbg_chain_id_t                     chain_q;
  lbg_slot_id_t                      source_q;
  lbg_slot_id_t                      target_q;
  logic          [LutIndexWidth-1:0] hold_q;

  logic                              halt;

  assign start = adapt_compiler_start && !busy_q;
  assign store_fail = busy_q && store_compiler_rsp.valid && !store_compiler_rsp.ok;
  assign halt = stop_q || store_fail || (busy_q && adapt_compiler_abort);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q  <= '0;
      source_q <= '0;
      target_q <= '0;
      hold_q   <= '0;
    end else if (start) begin
      chain_q  <= adapt_compiler_chain;
      source_q <= adapt_compiler_source;
      target_q <= adapt_compiler_target;
      hold_q   <= (accum_compiler_k_max == LastEntry) ? LastEntry : accum_compiler_k_max + 1'b1;
    end
  end

  // Round sequencer: next round (entry, step) and the running round
  logic          [   EntryWidth-1:0] next_entry_q;
  logic          [    StepWidth-1:0] next_step_q;
  logic          [LutIndexWidth-1:0] round_entry_q;
  logic          [    StepWidth-1:0] round_step_q;
  logic          [     PosWidth-1:0] round_pos_q;
  logic                              round_run_q;
  logic                              round_end;
  logic                              round_start;
  logic                              round_ready;
  logic                              round_final;
  buffer_state_e                     buffer_state_q;
  word_state_e                       word_state_q;

  assign round_end = round_run_q && (round_pos_q == PosWidth'(RoundClocks - 1));
  assign round_final = next_step_q == StepWidth'(FinalStep);
  assign round_ready = busy_q && !halt && (next_entry_q != EntryEnd) &&
      (!round_final || ((buffer_state_q == BufferFull) && (word_state_q == WordFree)));
  assign round_start = round_ready && (!round_run_q || round_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_entry_q  <= '0;
      next_step_q   <= '0;
      round_entry_q <= '0;
      round_step_q  <= '0;
      round_pos_q   <= '0;
      round_run_q   <= 1'b0;
    end else if (start) begin
      next_entry_q <= '0;
      next_step_q  <= '0;
      round_pos_q  <= '0;
      round_run_q  <= 1'b0;
    end else if (round_start) begin
      round_entry_q <= next_entry_q[LutIndexWidth-1:0];
      round_step_q  <= next_step_q;
      round_pos_q   <= '0;
      round_run_q   <= 1'b1;
      if (round_final) begin
        next_step_q  <= '0;
        next_entry_q <= next_entry_q + 1'b1;
      end else begin
        next_step_q <= next_step_q + 1'b1;
      end
    end else if (halt || round_end) begin
      round_run_q <= 1'b0;
    end else if (round_run_q) begin
      round_pos_q <= round_pos_q + 1'b1;
    end
  end

  // Issue stage
  logic                     issue_valid_q;
  logic [   ChainWidth-1:0] issue_chain_q;
  logic [    StepWidth-1:0] issue_step_q;
  logic [LutIndexWidth-1:0] issue_point_q;
  logic                     issue_now;

  assign issue_now = round_run_q && (32'(round_pos_q) < Chains) && !halt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
    end else begin
      issue_valid_q <= issue_now;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_now) begin
      issue_chain_q <= round_pos_q[ChainWidth-1:0];
      issue_step_q  <= round_step_q;
      issue_point_q <= (round_entry_q > hold_q) ? hold_q : round_entry_q;
    end
  end

  // Operands of the request
  lbg_fp32_t [Chains-1:0] horner_q;
  lbg_fp32_t [Chains-1:0] old_fp_q;
  logic [$clog2(NumBranches)-1:0] issue_branch;

  logic issue_imag;
  lbg_cfp32_t coef_top;
  lbg_cfp32_t coef_step;
  lbg_fp32_t operand_a;
  lbg_fp32_t operand_b;
  lbg_fp32_t operand_c;

  assign issue_branch = issue_chain_q[ChainWidth-1:1];
  assign issue_imag   = issue_chain_q[0];
  lbg_cfp32_t [NumOrders-1:0] branch_coef;
  lbg_cfp32_t [NumOrders-2:0] term_coef;
  logic [TermWidth-1:0] issue_term;

  always_comb begin
    branch_coef = '0;
    for (int b = 0; b < NumBranches; b++) begin
      if (issue_branch == ($clog2(NumBranches))'(b)) begin
        for (int p = 0; p < NumOrders; p++) branch_coef[p] = solver_compiler_coef[NumOrders*b+p];
      end
    end
  end

  // Term c_(4-s) of step s; the final step takes no coefficient
  assign issue_term = (issue_step_q == StepWidth'(FinalStep)) ? '0 :
      TermWidth'(StepWidth'(NumOrders - 2) - issue_step_q);
  assign term_coef = branch_coef[NumOrders-2:0];
  assign coef_top = branch_coef[NumOrders-1];
  assign coef_step = term_coef[issue_term];

  always_comb begin
    operand_a = issue_imag ? coef_top.im : coef_top.re;
    operand_b = entry_ratio(issue_point_q);
    operand_c = issue_imag ? coef_step.im : coef_step.re;
    if (issue_step_q != '0) operand_a = horner_q[issue_chain_q];
    if (issue_step_q == StepWidth'(FinalStep)) begin
      operand_b = MinusScale;
      operand_c = old_fp_q[issue_chain_q];
    end
  end

  // FMA request register
  lbg_fma_req_t fma_req_q;
  logic issue_fma;

  assign issue_fma = issue_valid_q && !halt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fma_req_q <= '0;
    end else begin
      fma_req_q.valid <= issue_fma;
      if (issue_fma) begin
        fma_req_q.tag <= FmaTagWidth'({issue_step_q, issue_chain_q});
        fma_req_q.a   <= operand_a;
        fma_req_q.b   <= operand_b;
        fma_req_q.c   <= operand_c;
      end
    end
  end

  assign compiler_fma_req = fma_req_q;

  // FMA results in flight
  logic [OutstandingWidth-1:0] outstanding_q;
  logic                        result_valid;
  logic [      ChainWidth-1:0] result_chain;
  logic [       StepWidth-1:0] result_step;

  assign result_valid = busy_q && fma_compiler_rsp.valid;
  assign result_chain = fma_compiler_rsp.tag[ChainWidth-1:0];
  assign result_step  = fma_compiler_rsp.tag[ChainWidth+:StepWidth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (fma_req_q.valid && !result_valid) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (!fma_req_q.valid && result_valid) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  // Horner partial results
  always_ff @(posedge clk) begin
    if (result_valid && !stop_q && (result_step != StepWidth'(FinalStep))) begin
      horner_q[result_chain] <= fma_compiler_rsp.result;
    end
  end

  // Final results, split into integer part, half and sticky bits
  logic                   split_valid_q;
  logic [ ChainWidth-1:0] split_chain_q;
  logic                   split_sign_q;
  logic                   split_nan_q;
  logic                   split_huge_q;
  logic [SampleWidth-1:0] split_integer_q;
  logic                   split_half_q;
  logic                   split_sticky_q;
  logic [   ExpWidth-1:0] result_exp;
  logic [  MantWidth-1:0] result_mant;
  logic [2*MantWidth-1:0] result_shifted;
  logic [            4:0] result_shift;
  logic                   result_in_range;
  logic                   split_load;

  assign result_exp = fma_compiler_rsp.result[FractionWidth+:ExpWidth];
  assign result_mant = {1'b1, fma_compiler_rsp.result[FractionWidth-1:0]};
  assign result_in_range = (result_exp >= ExpHalf) && (result_exp < ExpBig);
  assign result_shift = 5'(ExpShiftBase - result_exp);
  assign result_shifted = {result_mant, {MantWidth{1'b0}}} >> result_shift;
  assign split_load = result_valid && !stop_q && (result_step == StepWidth'(FinalStep));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_valid_q <= 1'b0;
    end else begin
      split_valid_q <= split_load;
    end
  end

  always_ff @(posedge clk) begin
    if (split_load) begin
      split_chain_q   <= result_chain;
      split_sign_q    <= fma_compiler_rsp.result[Fp32Width-1];
      split_nan_q     <= (result_exp == '1) && (fma_compiler_rsp.result[FractionWidth-1:0] != '0);
      split_huge_q    <= result_exp >= ExpBig;
      split_integer_q <= result_in_range ? result_shifted[MantWidth+:SampleWidth] : '0;
      split_half_q    <= result_in_range && result_shifted[MantWidth-1];
      split_sticky_q  <= result_shifted[MantWidth-2:0] != '0;
    end
  end

  // Round to nearest even and saturate. The limits are compared on the integer part and the
  // rounding bit, and the negative value is formed as ~i + !r, so the stage has no more than
  // one carry chain.
  logic                          round_up;
  logic                          positive_over;
  logic                          negative_over;
  logic        [SampleWidth-1:0] positive_value;
  logic        [SampleWidth-1:0] negative_value;
  logic                          convert_valid_q;
  logic        [ ChainWidth-1:0] convert_chain_q;
  logic                          convert_keep_q;
  logic                          convert_count_q;
  logic signed [SampleWidth-1:0] convert_value_q;

  assign round_up = split_half_q && (split_sticky_q || split_integer_q[0]);
  assign positive_over = split_integer_q > PositiveLimit
      || (split_integer_q == PositiveLimit && round_up);
  assign negative_over = split_integer_q > NegativeLimit
      || (split_integer_q == NegativeLimit && round_up);
  assign positive_value = split_integer_q + SampleWidth'(round_up);
  assign negative_value = ~split_integer_q + SampleWidth'(!round_up);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      convert_valid_q <= 1'b0;
    end else begin
      convert_valid_q <= split_valid_q && !stop_q;
    end
  end

  always_ff @(posedge clk) begin
    if (split_valid_q) begin
      convert_chain_q <= split_chain_q;
      convert_keep_q  <= split_nan_q;
      if (split_nan_q) begin
        convert_count_q <= 1'b1;
        convert_value_q <= '0;
      end else if (split_sign_q) begin
        convert_count_q <= split_huge_q || negative_over;
        convert_value_q <= (split_huge_q || negative_over) ? SampleMin : $signed(negative_value);
      end else begin
        convert_count_q <= split_huge_q || positive_over;
        convert_value_q <= (split_huge_q || positive_over) ? SampleMax : $signed(positive_value);
      end
    end
  end

  // Read buffer: the old word and its binary32 components
  lbg_slot_word_t buffer_word_q;
  lbg_slot_word_t word_q;
  logic [$clog2(Chains):0] word_count_q;
  logic [LutIndexWidth-1:0] word_entry_q;
  logic word_counted_q;
  logic [$clog2(Chains):0] word_sat_q;
  logic [$clog2(Chains):0] write_sat_q;
  logic [SatCountWidth-1:0] sat_count_q;
  logic read_answer;
  logic write_answer;
  logic port_busy_q;
  logic port_write_q;
  logic issue_read;
  logic issue_write;
  logic [EntryWidth-1:0] read_entry_q;

  always_ff @(posedge clk) begin
    if (read_answer) begin
      buffer_word_q <= store_compiler_rsp.rdata;
    end
    if (buffer_state_q == BufferConvert) begin
      for (int b = 0; b < NumBranches; b++) begin
        old_fp_q[2*b]   <= integer_to_fp32(buffer_word_q[b].i);
        old_fp_q[2*b+1] <= integer_to_fp32(buffer_word_q[b].q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_state_q <= BufferEmpty;
    end else if (start) begin
      buffer_state_q <= BufferEmpty;
    end else begin
      unique case (buffer_state_q)
        BufferEmpty: if (issue_read) buffer_state_q <= BufferWaiting;
        BufferWaiting: if (read_answer) buffer_state_q <= BufferConvert;
        BufferConvert: buffer_state_q <= BufferFull;
        BufferFull: begin
          if (round_end && (round_step_q == StepWidth'(FinalStep))) begin
            buffer_state_q <= BufferEmpty;
          end
        end
        default: buffer_state_q <= BufferEmpty;
      endcase
    end
  end

  // Word register: the old word, overwritten component by component with the new values
  always_ff @(posedge clk) begin
    if (round_start && round_final) begin
      word_q         <= buffer_word_q;
      word_entry_q   <= next_entry_q[LutIndexWidth-1:0];
      word_counted_q <= next_entry_q <= EntryWidth'(hold_q);
    end else if (convert_valid_q && !convert_keep_q) begin
      for (int j = 0; j < Chains; j++) begin
        if (convert_chain_q == ChainWidth'(j)) begin
          if (j % 2 == 1) word_q[j/2].q <= convert_value_q;
          else word_q[j/2].i <= convert_value_q;
        end
      end
    end
  end

  // A word's saturated components count once its Write is answered ok, so after an error or an
  // abort the count covers exactly the entries the TARGET slot holds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_state_q <= WordFree;
      word_count_q <= '0;
      word_sat_q   <= '0;
      write_sat_q  <= '0;
      sat_count_q  <= '0;
    end else if (start) begin
      word_state_q <= WordFree;
      word_count_q <= '0;
      word_sat_q   <= '0;
      write_sat_q  <= '0;
      sat_count_q  <= '0;
    end else begin
      if (round_start && round_final) begin
        word_state_q <= WordFilling;
        word_count_q <= '0;
        word_sat_q   <= '0;
      end else if (issue_write) begin
        word_state_q <= WordFree;
        write_sat_q  <= word_sat_q;
      end else if (convert_valid_q) begin
        word_count_q <= word_count_q + 1'b1;
        if (word_count_q == ($clog2(Chains) + 1)'(Chains - 1)) word_state_q <= WordFull;
        if (convert_count_q && word_counted_q) word_sat_q <= word_sat_q + 1'b1;
      end
      if (write_answer) sat_count_q <= sat_count_q + SatCountWidth'(write_sat_q);
    end
  end

  // Store port, one request outstanding, the finished word first
  lbg_store_req_t store_req_q;

  assign issue_write = busy_q && !halt && !port_busy_q && (word_state_q == WordFull);
  assign issue_read = busy_q && !halt && !port_busy_q && !issue_write &&
      (buffer_state_q == BufferEmpty) && (read_entry_q != EntryEnd);
  assign read_answer = busy_q && store_compiler_rsp.valid && store_compiler_rsp.ok &&
      !port_write_q && !stop_q;
  assign write_answer = busy_q && store_compiler_rsp.valid && store_compiler_rsp.ok && port_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_req_q  <= '0;
      port_busy_q  <= 1'b0;
      port_write_q <= 1'b0;
      read_entry_q <= '0;
    end else begin
      store_req_q.valid <= issue_read || issue_write;
      if (issue_write) begin
        store_req_q.op    <= StoreOpWrite;
        store_req_q.beam  <= '0;
        store_req_q.slot  <= target_q;
        store_req_q.entry <= word_entry_q;
        store_req_q.wdata <= word_q;
      end else if (issue_read) begin
        store_req_q.op    <= StoreOpRead;
        store_req_q.beam  <= '0;
        store_req_q.slot  <= source_q;
        store_req_q.entry <= read_entry_q[LutIndexWidth-1:0];
        store_req_q.wdata <= '0;
      end
      if (start) begin
        read_entry_q <= '0;
      end else if (issue_read) begin
        read_entry_q <= read_entry_q + 1'b1;
      end
      if (issue_read || issue_write) begin
        port_busy_q  <= 1'b1;
        port_write_q <= issue_write;
      end else if (store_compiler_rsp.valid) begin
        port_busy_q <= 1'b0;
      end
    end
  end

  assign compiler_store_req = store_req_q;

  // End of the compile
  assign finish_ok = write_answer && !stop_q && (store_req_q.entry == LastEntry);
  assign finish_stop = stop_q && !port_busy_q && (outstanding_q == '0) && !fma_req_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      stop_q  <= 1'b0;
      abort_q <= 1'b0;
      done_q  <= 1'b0;
      error_q <= 1'b0;
    end else begin
      done_q  <= 1'b0;
      error_q <= 1'b0;
      if (start) begin
        busy_q  <= 1'b1;
        stop_q  <= 1'b0;
        abort_q <= 1'b0;
      end else if (busy_q) begin
        // An abort while busy suppresses the done pulse, also in the clock of the last answer
        // and after a refusal
        if (adapt_compiler_abort) begin
          abort_q <= 1'b1;
        end
        if (finish_ok) begin
          busy_q <= 1'b0;
          done_q <= !adapt_compiler_abort;
        end else if (finish_stop) begin
          busy_q  <= 1'b0;
          stop_q  <= 1'b0;
          done_q  <= !(abort_q || adapt_compiler_abort);
          error_q <= !(abort_q || adapt_compiler_abort);
        end else if (store_fail || adapt_compiler_abort) begin
          stop_q <= 1'b1;
        end
      end
    end
  end

  assign compiler_adapt_chain = chain_q;
  assign compiler_adapt_busy = busy_q;
  assign compiler_adapt_done = done_q;
  assign compiler_adapt_error = error_q;
  assign compiler_adapt_sat_count = sat_count_q;

  // Fields of the answers that the compiler does not use
  logic unused_answer;

  assign unused_answer = ^{store_compiler_rsp.slot, store_compiler_rsp.generation,
                           fma_compiler_rsp.tag[FmaTagWidth-1]};

endmodule
