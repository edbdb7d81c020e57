// Normal-equation accumulator. Each sample's 40 basis values and its error are loaded into a
// ring of 41 operand registers that rotates through a 27-clock frame, and 32 MACs on fixed ring
// taps add the 860 products of the upper triangle and the cross-correlation vector into their
// own banks. Beats are taken at most once per frame. A clear sweeps zero through every bank, and
// the solver reads the banks through a decoded, registered read port while the unit is idle.
module lbg_neq_accum
  import lbg_pkg::*;
  import lbg_adapt_pkg::*;
  import lbg_neq_pkg::*;
(
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        adapt_accum_clear,
    input  lbg_xe_beat_t                                                adapt_accum_xe,
    output logic                                                        accum_adapt_xe_ready,
    input  logic              [  NumBranches-1:0][BranchDelayWidth-1:0] adapt_accum_x_delay,
    input  logic              [  NumBranches-1:0][BranchDelayWidth-1:0] adapt_accum_mag_delay,
    input  lbg_solve_cfg_t                                              adapt_accum_cfg,
    input  lbg_accum_rd_req_t                                           solver_accum_rd,
    output lbg_accum_rd_rsp_t                                           accum_solver_rd,
    output logic              [     NumBasis-1:0][      ShiftWidth-1:0] accum_solver_shift,
    output logic                                                        accum_solver_saturated,
    output logic              [LutIndexWidth-1:0]                       accum_compiler_k_max,
    output logic                                                        accum_adapt_clipped,
    output logic                                                        accum_adapt_overflow,
    output logic                                                        accum_adapt_idle,
    output logic                                                        accum_adapt_done
);

  localparam int unsigned GapClocks = AccumClocksPerSample - 1;
  localparam int unsigned GapWidth = $clog2(AccumClocksPerSample);
  localparam int unsigned LastSlot = NeqSlots - 1;
  // Clocks from the lead of slot 26 to the done pulse, and from a take to idle
  localparam int unsigned DoneDelay = 6;
  localparam int unsigned IdleAge = 69;
  localparam int unsigned AgeWidth = 7;
  localparam logic [AgeWidth-1:0] AgeMax = '1;

  // Clear sweep, also run after reset
  logic                    sweep_valid_q;
  logic [NeqSlotWidth-1:0] sweep_slot_q;
  logic                    sweep_last;

  assign sweep_last = sweep_valid_q && (sweep_slot_q == NeqSlotWidth'(LastSlot));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_valid_q <= 1'b1;
      sweep_slot_q  <= '0;
    end else if (adapt_accum_clear) begin
      sweep_valid_q <= 1'b1;
      sweep_slot_q  <= '0;
    end else if (sweep_valid_q) begin
      sweep_valid_q <= !sweep_last;
      sweep_slot_q  <= sweep_slot_q + 1'b1;
    end
  end

  // Input handshake, one beat per frame
  logic                take;
  logic [GapWidth-1:0] gap_q;
  logic                ready_q;
  logic                sweep_ends;

  assign take = adapt_accum_xe.valid && ready_q;
  assign sweep_ends = !sweep_valid_q || sweep_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q   <= '0;
      ready_q <= 1'b0;
    end else begin
      if (take) begin
        gap_q <= GapWidth'(GapClocks - 1);
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
      ready_q <= !adapt_accum_clear && sweep_ends && !take && (gap_q == '0);
    end
  end

  assign accum_adapt_xe_ready = ready_q;

  // Delays and shifts, sampled with the first beat of an iteration
  logic                                         first_q;
  logic [NumBranches-1:0][BranchDelayWidth-1:0] x_delay_q;
  logic [NumBranches-1:0][BranchDelayWidth-1:0] mag_delay_q;
  logic [  NumOrders-1:0][      ShiftWidth-1:0] order_shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q       <= 1'b1;
      x_delay_q     <= '0;
      mag_delay_q   <= '0;
      order_shift_q <= '0;
    end else if (adapt_accum_clear) begin
      first_q <= 1'b1;
    end else if (take && first_q) begin
      first_q       <= 1'b0;
      x_delay_q     <= adapt_accum_x_delay;
      mag_delay_q   <= adapt_accum_mag_delay;
      order_shift_q <= adapt_accum_cfg.order_shift;
    end
  end

  for (genvar c = 0; c < NumBasis; c++) begin : g_shift
    assign accum_solver_shift[c] = order_shift_q[c%NumOrders];
  end

  // Basis values
  logic                        basis_pre;
  logic                        basis_load;
  logic                        basis_last;
  lbg_iq_t [  NeqOperands-1:0] basis_operand;
  logic                        basis_clipped;
  logic                        basis_index_valid;
  logic    [LutIndexWidth-1:0] basis_index;

  lbg_neq_basis #(
      .Branches(NumBranches)
  ) u_basis (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .flush                  (sweep_valid_q),
      .take                   (take),
      .beat_hist              (adapt_accum_xe.hist),
      .beat_last              (adapt_accum_xe.last),
      .beat_x                 (adapt_accum_xe.x),
      .beat_e                 (adapt_accum_xe.e),
      .x_delay                (x_delay_q),
      .mag_delay              (mag_delay_q),
      .order_shift            (order_shift_q),
      .basis_accum_pre        (basis_pre),
      .basis_accum_load       (basis_load),
      .basis_accum_last       (basis_last),
      .basis_accum_index_valid(basis_index_valid),
      .basis_accum_index      (basis_index),
      .basis_accum_operand    (basis_operand),
      .basis_accum_clipped    (basis_clipped)
  );

  // Frame control: lead shows the slot that the ring shows in the next clock
  logic                    lead_valid_q;
  logic [NeqSlotWidth-1:0] lead_slot_q;
  logic                    lead_last_q;
  logic                    frame_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_valid_q  <= 1'b0;
      lead_slot_q   <= '0;
      lead_last_q   <= 1'b0;
      frame_valid_q <= 1'b0;
    end else if (sweep_valid_q) begin
      lead_valid_q  <= 1'b0;
      lead_slot_q   <= '0;
      lead_last_q   <= 1'b0;
      frame_valid_q <= 1'b0;
    end else begin
      frame_valid_q <= lead_valid_q;
      if (basis_pre) begin
        lead_valid_q <= 1'b1;
        lead_slot_q  <= '0;
      end else if (lead_valid_q) begin
        lead_valid_q <= lead_slot_q != NeqSlotWidth'(LastSlot);
        lead_slot_q  <= lead_slot_q + 1'b1;
      end
      if (basis_load) begin
        lead_last_q <= basis_last;
      end
    end
  end

  // Operand ring, register q holds v((q + t) mod 41) in slot t
  lbg_iq_t [NeqOperands-1:0] ring_q;

  always_ff @(posedge clk) begin
    if (basis_load) begin
      ring_q <= basis_operand;
    end else if (frame_valid_q) begin
      for (int q = 0; q < NeqOperands; q++) begin
        ring_q[q] <= ring_q[(q+1)%NeqOperands];
      end
    end
  end

  // Read request decode. The table is split into two ROMs by the top index bit, because one
  // ROM of all 1024 words is larger than the flow accepts as an inferred memory.
  localparam int unsigned DecodeHalf = NeqIndexSpan / 2;
  localparam neq_decode_t DecodeTable = neq_decode_table();
  localparam logic [DecodeHalf-1:0][NeqDecodeWidth-1:0] DecodeLow = DecodeTable[DecodeHalf-1:0];
  localparam logic [DecodeHalf-1:0][NeqDecodeWidth-1:0] DecodeHigh =
      DecodeTable[NeqIndexSpan-1:DecodeHalf];

  logic                      read_valid_q;
  logic                      read_hit_q;
  logic [   NeqMacWidth-1:0] read_mac_q;
  logic [  NeqSlotWidth-1:0] read_slot_q;
  logic [NeqDecodeWidth-1:0] read_decode;

  assign read_decode = solver_accum_rd.index[AccumIndexWidth-1] ?
      DecodeHigh[solver_accum_rd.index[AccumIndexWidth-2:0]] :
      DecodeLow[solver_accum_rd.index[AccumIndexWidth-2:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= solver_accum_rd.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (solver_accum_rd.valid) begin
      read_hit_q  <= read_decode[NeqDecodeWidth-1];
      read_mac_q  <= read_decode[NeqSlotWidth+:NeqMacWidth];
      read_slot_q <= read_decode[NeqSlotWidth-1:0];
    end
  end

  // MACs
  logic [AccumMacs-1:0][2*AccumWidth-1:0] mac_read_data;
  logic [AccumMacs-1:0]                   mac_overflow;

  for (genvar m = 0; m < AccumMacs; m++) begin : g_mac
    lbg_neq_mac #(
        .Mac(m)
    ) u_mac (
        .clk                (clk),
        .rst_n              (rst_n),
        .flush              (sweep_valid_q),
        .lead_valid         (lead_valid_q),
        .lead_slot          (lead_slot_q),
        .ring_first         (ring_q[neq_first_tap(m)]),
        .ring_second        (ring_q[neq_second_tap(m)]),
        .ring_third         (ring_q[neq_third_tap(m)]),
        .sweep_valid        (sweep_valid_q),
        .sweep_slot         (sweep_slot_q),
        .read_valid         (read_valid_q && read_hit_q && (read_mac_q == NeqMacWidth'(m))),
        .read_slot          (read_slot_q),
        .mac_accum_read_data(mac_read_data[m]),
        .mac_accum_overflow (mac_overflow[m])
    );
  end

  // Read answer, registered after the bank select
  logic                                answer_valid_q;
  logic                                answer_hit_q;
  logic              [NeqMacWidth-1:0] answer_mac_q;
  lbg_accum_rd_rsp_t                   rsp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid_q <= 1'b0;
      rsp_q          <= '0;
    end else begin
      answer_valid_q <= read_valid_q;
      rsp_q.valid    <= answer_valid_q;
      if (answer_valid_q) begin
        {rsp_q.im, rsp_q.re} <= answer_hit_q ? mac_read_data[answer_mac_q] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      answer_hit_q <= read_hit_q;
      answer_mac_q <= read_mac_q;
    end
  end

  assign accum_solver_rd = rsp_q;

  // Flags, cleared by a clear and set by the events of the samples after it
  logic clipped_q;
  logic overflow_q;
  logic saturated_q;
  logic clipped_next;
  logic overflow_next;

  assign clipped_next  = !adapt_accum_clear && (clipped_q || (basis_clipped && !sweep_valid_q));
  assign overflow_next = !adapt_accum_clear && (overflow_q || ((|mac_overflow) && !sweep_valid_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clipped_q   <= 1'b0;
      overflow_q  <= 1'b0;
      saturated_q <= 1'b0;
    end else begin
      clipped_q   <= clipped_next;
      overflow_q  <= overflow_next;
      saturated_q <= clipped_next || overflow_next;
    end
  end

  assign accum_adapt_clipped = clipped_q;
  assign accum_adapt_overflow = overflow_q;
  assign accum_solver_saturated = saturated_q;

  // Highest LUT index of the samples since the last clear. A sample that a clear drops may
  // still show its index while the sweep flushes the pipeline, so the sweep masks it.
  logic [LutIndexWidth-1:0] k_max_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k_max_q <= '0;
    end else if (adapt_accum_clear) begin
      k_max_q <= '0;
    end else if (basis_index_valid && !sweep_valid_q && (basis_index > k_max_q)) begin
      k_max_q <= basis_index;
    end
  end

  assign accum_compiler_k_max = k_max_q;

  // Done, six clocks after the lead of the last slot of a last sample
  logic [DoneDelay-1:0] done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else if (sweep_valid_q || adapt_accum_clear) begin
      done_q <= '0;
    end else begin
      done_q <= {
        done_q[DoneDelay-2:0],
        lead_valid_q && lead_last_q && (lead_slot_q == NeqSlotWidth'(LastSlot))
      };
    end
  end

  assign accum_adapt_done = done_q[DoneDelay-1];

  // Idle once the last beat taken has had all its products written
  logic [AgeWidth-1:0] age_q;
  logic                idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q  <= AgeMax;
      idle_q <= 1'b0;
    end else begin
      if (adapt_accum_clear) begin
        age_q <= AgeMax;
      end else if (take) begin
        age_q <= '0;
      end else if (age_q != AgeMax) begin
        age_q <= age_q + 1'b1;
      end
      idle_q <= !adapt_accum_clear && sweep_ends && !take && (age_q >= AgeWidth'(IdleAge));
    end
  end

  assign accum_adapt_idle = idle_q;

  // Fields of the configuration that the accumulator does not use
  logic unused_cfg;

  assign unused_cfg = ^{adapt_accum_cfg.regularization, adapt_accum_cfg.step_size,
                        adapt_accum_cfg.pivot_threshold, adapt_accum_cfg.refine_steps,
                        adapt_accum_cfg.auto_shift, adapt_accum_cfg.proc_samples};

endmodule
