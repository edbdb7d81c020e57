// Beam command queue, ping-pong control and preload engine of one chain
//
// Commands run in order through one pending register. A beam command preloads its slot into the
// idle half of the working LUTs, forming the halved slopes on the way, and a TX-off command only
// waits for its sample. Every beat at the actuator input is compared against the pending start
// per lane over a short pipeline, and the lane selects reach the actuator SwitchLead clocks after
// the beat.
module lbg_beam_switcher
  import lbg_pkg::*;
#(
    parameter int unsigned BeamCount = NumBeams,
    parameter int unsigned EntryCount = LutEntries,
    parameter int unsigned QueueDepth = CmdQueueDepth,
    parameter int unsigned SampleCountWidth = SampleNumWidth
) (
    input logic clk,
    input logic rst_n,
    input logic regs_chain_enable,

    // Beam commands
    input  logic                             s_axis_beam_tvalid,
    output logic                             s_axis_beam_tready,
    input  logic [$bits(lbg_beam_cmd_t)-1:0] s_axis_beam_tdata,

    // Actuator
    input  logic           cfr_act_valid,
    output lbg_beat_sel_t  switcher_act_sel,
    output lbg_lut_write_t switcher_act_lut_write,

    // Store preload
    output logic           switcher_store_preload_start,
    output lbg_beam_id_t   switcher_store_preload_beam,
    output logic           switcher_store_preload_abort,
    input  logic           store_switcher_preload_valid,
    input  lbg_slot_word_t store_switcher_preload_word,
    input  lbg_slot_id_t   store_switcher_preload_slot,
    input  lbg_gen_t       store_switcher_preload_generation,

    // Capture engine and register bank
    output lbg_cmd_exec_t     switcher_capture_exec,
    output lbg_chain_status_t switcher_chain_status,
    output logic              switcher_chain_switched,
    output logic              switcher_chain_late,
    output logic              switcher_chain_invalid_beam
);

  localparam int unsigned QueuePtrWidth = $clog2(QueueDepth);
  localparam int unsigned QueueLevelWidth = $clog2(QueueDepth + 1);
  localparam logic [QueueLevelWidth-1:0] QueueFull = QueueLevelWidth'(QueueDepth);
  localparam logic [QueueLevelWidth-1:0] QueueOne = QueueLevelWidth'(1);
  localparam lbg_beam_id_t BeamLimit = BeamIdWidth'(BeamCount);

  // Sample number halves for the split add and compare
  localparam int unsigned SampleLowWidth = SampleCountWidth / 2;
  localparam int unsigned SampleHighWidth = SampleCountWidth - SampleLowWidth;
  localparam int unsigned LaneBits = (Lanes > 1) ? $clog2(Lanes) : 0;
  localparam logic [SampleLowWidth-1:0] LaneStep = SampleLowWidth'(Lanes);

  localparam int unsigned EntryWidth = $clog2(EntryCount);
  localparam logic [EntryWidth-1:0] LastEntry = EntryWidth'(EntryCount - 1);
  localparam logic [EntryWidth-1:0] TailSource = EntryWidth'(EntryCount - 2);

  // Preload busy from the clock after the take through the write of the last entry, 70 clocks
  // for 64 entries
  localparam int unsigned PreloadClockCount = EntryCount + 6;
  localparam int unsigned PreloadCountWidth = $clog2(PreloadClockCount + 1);
  localparam logic [PreloadCountWidth-1:0] PreloadClocks = PreloadCountWidth'(PreloadClockCount);

  // A beam command is armed 49 clocks after its take (64 entries), so the first beat that may
  // switch reads the working LUT after the last entry, presented at take + 70, is in the RAM. A
  // TX-off command waits for its start to be in the compare pipeline, and so does a beam command
  // whose preload is short enough.
  localparam int unsigned ArmTxOffCount = 2;
  localparam int unsigned ArmAfterWrite = PreloadClockCount + 3;
  localparam int unsigned ArmBeamCount = (ArmAfterWrite > ActLutReadDelay + ArmTxOffCount) ?
      ArmAfterWrite - ActLutReadDelay : ArmTxOffCount;
  localparam int unsigned ArmWidth = $clog2(ArmBeamCount + 1);
  localparam logic [ArmWidth-1:0] ArmBeam = ArmWidth'(ArmBeamCount);
  localparam logic [ArmWidth-1:0] ArmTxOff = ArmWidth'(ArmTxOffCount);

  // The old half is last read by the switch beat, 24 clocks after its valid, and the next
  // preload's first write comes 7 clocks after its take. Taking no earlier than 17 clocks after
  // the switch decision leaves a clock of margin and keeps the reads of two preloads apart.
  localparam int unsigned DrainWidth = 5;
  localparam logic [DrainWidth-1:0] DrainClocks = 5'd16;

  typedef logic [SampleCountWidth-1:0] sample_count_t;

  typedef struct packed {
    logic          capture;
    lbg_beam_id_t  beam;
    sample_count_t start;
  } queue_entry_t;

  typedef logic signed [SampleWidth+1:0] slope_sum_t;

  logic disabled;

  // Queue
  queue_entry_t queue_q[QueueDepth];
  logic [QueuePtrWidth-1:0] queue_write_ptr_q;
  logic [QueuePtrWidth-1:0] queue_read_ptr_q;
  logic [QueueLevelWidth-1:0] queue_level_q;
  logic [QueueLevelWidth-1:0] queue_level_d;
  lbg_beam_cmd_t beam_cmd;
  logic unused_cmd_reserved;
  logic queue_push;
  logic queue_pop;
  queue_entry_t head;

  // Head decode for the next clock
  logic [QueuePtrWidth-1:0] queue_next_ptr;
  logic head_bypass;
  lbg_beam_id_t head_next_beam;
  logic head_valid_q;
  logic head_tx_off_q;
  logic head_beam_q;

  // Take
  logic take_beam;
  logic take_tx_off;
  logic drop_invalid;

  // Pending command
  logic pending_valid_q;
  logic pending_tx_off_q;
  logic pending_capture_q;
  lbg_beam_id_t pending_beam_q;
  sample_count_t pending_start_q;
  logic pending_half_q;
  logic [ArmWidth-1:0] arm_count_q;
  logic pending_armed_q;

  // Ping-pong state
  logic active_valid_q;
  logic active_half_q;
  logic tx_off_q;
  lbg_beam_id_t active_beam_q;
  lbg_slot_id_t active_slot_q;
  logic [DrainWidth-1:0] drain_count_q;
  logic drain_idle_q;
  logic blank_now;

  // Sample counter
  logic [SampleLowWidth-1:0] sample_low_q;
  logic [SampleHighWidth-1:0] sample_high_q;
  logic sample_low_wrap;

  // Compare pipeline
  logic beat_valid_s1_q;
  sample_count_t beat_number_s1_q;
  logic [Lanes-1:0] beat_borrow_s1_q;
  logic beat_low_equal_s1_q;
  logic beat_valid_s2_q;
  sample_count_t beat_number_s2_q;
  logic [Lanes-1:0] beat_reached_s2_q;
  logic beat_late_s2_q;
  logic switch_beat;
  lbg_beat_sel_t beat_sel;
  lbg_beat_sel_t beat_sel_s3_q;
  lbg_beat_sel_t beat_sel_s4_q;

  // Preload engine
  logic preload_start_q;
  lbg_beam_id_t preload_beam_q;
  logic preload_half_q;
  logic [PreloadCountWidth-1:0] preload_count_q;
  logic [EntryWidth-1:0] preload_entry_q;
  logic write_half_q;
  lbg_slot_word_t preload_prev_q;
  logic slope_valid_q;
  logic [EntryWidth-1:0] slope_entry_q;
  lbg_slot_word_t slope_base_q;
  slope_sum_t [NumBranches-1:0][1:0] slope_sum_q;
  logic tail_q;
  lbg_lut_write_t lut_write_q;

  // Events and execution record
  logic switched_q;
  logic late_q;
  logic invalid_q;
  lbg_cmd_exec_t exec_q;

  assign disabled = !regs_chain_enable;

  // Queue
  assign beam_cmd = lbg_beam_cmd_t'(s_axis_beam_tdata);
  assign unused_cmd_reserved = ^beam_cmd.reserved;
  assign s_axis_beam_tready = !disabled && (queue_level_q != QueueFull);
  assign queue_push = s_axis_beam_tvalid && s_axis_beam_tready;
  assign queue_pop = take_beam || take_tx_off || drop_invalid;
  assign head = queue_q[queue_read_ptr_q];

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_q[queue_write_ptr_q] <= '{
          capture: beam_cmd.capture,
          beam: beam_cmd.beam,
          start: beam_cmd.start[SampleCountWidth-1:0]
      };
    end
  end

  always_comb begin
    queue_level_d = queue_level_q;
    if (queue_push && !queue_pop) begin
      queue_level_d = queue_level_q + 1'b1;
    end else if (!queue_push && queue_pop) begin
      queue_level_d = queue_level_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_ptr_q <= '0;
      queue_read_ptr_q <= '0;
      queue_level_q <= '0;
    end else if (disabled) begin
      queue_write_ptr_q <= '0;
      queue_read_ptr_q <= '0;
      queue_level_q <= '0;
    end else begin
      if (queue_push) begin
        queue_write_ptr_q <= queue_write_ptr_q + 1'b1;
      end
      if (queue_pop) begin
        queue_read_ptr_q <= queue_read_ptr_q + 1'b1;
      end
      queue_level_q <= queue_level_d;
    end
  end

  // Head decode, one clock ahead. The take, drop and pop enables reach about 65 flops, so we
  // decode the head that the next clock will see and keep the result in flops. A push becomes
  // that head when it lands in an empty queue or behind a last entry being popped.
  assign queue_next_ptr = queue_read_ptr_q + 1'b1;
  assign head_bypass = queue_push &&
      ((queue_level_q == '0) || ((queue_level_q == QueueOne) && queue_pop));

  always_comb begin
    if (head_bypass) begin
      head_next_beam = beam_cmd.beam;
    end else if (queue_pop) begin
      head_next_beam = queue_q[queue_next_ptr].beam;
    end else begin
      head_next_beam = head.beam;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q  <= 1'b0;
      head_tx_off_q <= 1'b0;
      head_beam_q   <= 1'b0;
    end else if (disabled) begin
      head_valid_q <= 1'b0;
    end else begin
      head_valid_q  <= (queue_level_d != '0);
      head_tx_off_q <= (head_next_beam == BeamTxOff);
      head_beam_q   <= (head_next_beam < BeamLimit);
    end
  end

  // Take the head into the pending register
  assign drop_invalid = !disabled && head_valid_q && !head_beam_q && !head_tx_off_q;
  assign take_tx_off = !disabled && head_valid_q && head_tx_off_q && !pending_valid_q;
  assign take_beam = !disabled && head_valid_q && head_beam_q && !pending_valid_q && drain_idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
      pending_tx_off_q <= 1'b0;
      pending_capture_q <= 1'b0;
      pending_beam_q <= '0;
      pending_start_q <= '0;
      pending_half_q <= 1'b0;
      arm_count_q <= '0;
      pending_armed_q <= 1'b0;
    end else if (disabled) begin
      pending_valid_q <= 1'b0;
      arm_count_q <= '0;
      pending_armed_q <= 1'b0;
    end else if (take_beam || take_tx_off) begin
      pending_valid_q <= 1'b1;
      pending_tx_off_q <= take_tx_off;
      pending_capture_q <= head.capture;
      pending_beam_q <= head.beam;
      pending_start_q <= head.start;
      pending_half_q <= !active_half_q;
      arm_count_q <= take_tx_off ? ArmTxOff : ArmBeam;
      pending_armed_q <= 1'b0;
    end else begin
      // Armed once the count is down, kept in a flop because it enables the switch
      pending_armed_q <= pending_valid_q && !switch_beat && (arm_count_q[ArmWidth-1:1] == '0);
      if (switch_beat) begin
        pending_valid_q <= 1'b0;
      end
      if (arm_count_q != '0) begin
        arm_count_q <= arm_count_q - 1'b1;
      end
    end
  end

  // Sample counter, split with a precomputed carry
  assign sample_low_wrap = &sample_low_q[SampleLowWidth-1:LaneBits];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_low_q  <= '0;
      sample_high_q <= '0;
    end else if (disabled) begin
      sample_low_q  <= '0;
      sample_high_q <= '0;
    end else if (cfr_act_valid) begin
      sample_low_q <= sample_low_q + LaneStep;
      if (sample_low_wrap) begin
        sample_high_q <= sample_high_q + 1'b1;
      end
    end
  end

  // Compare stage 1, low halves of every lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1_q <= 1'b0;
    end else begin
      beat_valid_s1_q <= cfr_act_valid && !disabled;
    end
  end

  always_ff @(posedge clk) begin
    if (cfr_act_valid) begin
      beat_number_s1_q <= {sample_high_q, sample_low_q};
      beat_low_equal_s1_q <= (sample_low_q == pending_start_q[SampleLowWidth-1:0]);
      for (int l = 0; l < Lanes; l++) begin
        logic [SampleLowWidth:0] low_diff;
        low_diff = {1'b0, sample_low_q | SampleLowWidth'(l)} -
            {1'b0, pending_start_q[SampleLowWidth-1:0]};
        beat_borrow_s1_q[l] <= low_diff[SampleLowWidth];
      end
    end
  end

  // Compare stage 2, high halves and the sign of the 48-bit difference
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s2_q <= 1'b0;
    end else begin
      beat_valid_s2_q <= beat_valid_s1_q && !disabled;
    end
  end

  // Lane 0 reached past the start means the command is late and switches at lane 0 of this
  // beat. The late bit selects the 48-bit start of the execution record, so it is a flop too.
  always_ff @(posedge clk) begin
    if (beat_valid_s1_q) begin
      logic beat_exact;
      logic [Lanes-1:0] beat_reached;
      beat_exact = beat_low_equal_s1_q &&
          (beat_number_s1_q[SampleCountWidth-1:SampleLowWidth] ==
           pending_start_q[SampleCountWidth-1:SampleLowWidth]);
      for (int l = 0; l < Lanes; l++) begin
        logic [SampleHighWidth-1:0] high_diff;
        high_diff = beat_number_s1_q[SampleCountWidth-1:SampleLowWidth] -
            pending_start_q[SampleCountWidth-1:SampleLowWidth] -
            SampleHighWidth'(beat_borrow_s1_q[l]);
        beat_reached[l] = !high_diff[SampleHighWidth-1];
      end
      beat_number_s2_q  <= beat_number_s1_q;
      beat_reached_s2_q <= beat_reached;
      beat_late_s2_q    <= beat_reached[0] && !beat_exact;
    end
  end

  // Switch decision. A beat switches when its last lane has reached the start, and every lane
  // that has reached it takes the new set.
  assign switch_beat = beat_valid_s2_q && pending_armed_q && beat_reached_s2_q[Lanes-1];
  assign blank_now   = !active_valid_q || tx_off_q;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      if (switch_beat && beat_reached_s2_q[l]) begin
        beat_sel[l].half  = pending_tx_off_q ? active_half_q : pending_half_q;
        beat_sel[l].blank = pending_tx_off_q;
      end else begin
        beat_sel[l].half  = active_half_q;
        beat_sel[l].blank = blank_now;
      end
    end
  end

  // Lane selects, SwitchLead clocks after the beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_sel_s3_q <= '0;
      beat_sel_s4_q <= '0;
    end else begin
      beat_sel_s3_q <= beat_sel;
      beat_sel_s4_q <= beat_sel_s3_q;
    end
  end

  assign switcher_act_sel = beat_sel_s4_q;

  // Ping-pong state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_valid_q <= 1'b0;
      active_half_q <= 1'b0;
      tx_off_q <= 1'b0;
      active_beam_q <= BeamTxOff;
      active_slot_q <= '0;
      drain_count_q <= '0;
      drain_idle_q <= 1'b1;
    end else if (disabled) begin
      // Beats decided before the disable are still read for a while, so the first take after
      // it waits as it would after a switch.
      active_valid_q <= 1'b0;
      active_half_q <= 1'b0;
      tx_off_q <= 1'b0;
      active_beam_q <= BeamTxOff;
      active_slot_q <= '0;
      drain_count_q <= DrainClocks;
      drain_idle_q <= 1'b0;
    end else if (switch_beat && !pending_tx_off_q) begin
      active_valid_q <= 1'b1;
      active_half_q <= pending_half_q;
      tx_off_q <= 1'b0;
      active_beam_q <= pending_beam_q;
      active_slot_q <= store_switcher_preload_slot;
      drain_count_q <= DrainClocks;
      drain_idle_q <= 1'b0;
    end else begin
      if (switch_beat) begin
        tx_off_q <= 1'b1;
      end
      drain_idle_q <= (drain_count_q[DrainWidth-1:1] == '0);
      if (drain_count_q != '0) begin
        drain_count_q <= drain_count_q - 1'b1;
      end
    end
  end

  // Events and execution record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switched_q <= 1'b0;
      late_q <= 1'b0;
      invalid_q <= 1'b0;
      exec_q <= '0;
    end else begin
      switched_q <= switch_beat && !disabled;
      late_q <= switch_beat && beat_late_s2_q && !disabled;
      invalid_q <= drop_invalid;
      exec_q.valid <= switch_beat && !disabled;
      if (switch_beat) begin
        exec_q.capture <= pending_capture_q;
        exec_q.beam <= pending_beam_q;
        exec_q.slot <= pending_tx_off_q ? '0 : store_switcher_preload_slot;
        exec_q.generation <= pending_tx_off_q ? '0 : store_switcher_preload_generation;
        exec_q.start <= SampleNumWidth'(beat_late_s2_q ? beat_number_s2_q : pending_start_q);
      end
    end
  end

  assign switcher_chain_switched = switched_q;
  assign switcher_chain_late = late_q;
  assign switcher_chain_invalid_beam = invalid_q;
  assign switcher_capture_exec = exec_q;

  // Preload start towards the store
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preload_start_q <= 1'b0;
      preload_beam_q  <= '0;
      preload_half_q  <= 1'b0;
      preload_count_q <= '0;
    end else if (disabled) begin
      preload_start_q <= 1'b0;
      preload_count_q <= '0;
    end else begin
      preload_start_q <= take_beam;
      if (take_beam) begin
        preload_beam_q  <= head.beam;
        preload_half_q  <= !active_half_q;
        preload_count_q <= PreloadClocks;
      end else if (preload_count_q != '0) begin
        preload_count_q <= preload_count_q - 1'b1;
      end
    end
  end

  assign switcher_store_preload_start = preload_start_q;
  assign switcher_store_preload_beam  = preload_beam_q;
  assign switcher_store_preload_abort = disabled;

  // Slope of entry k from words k and k+1, each component halved with rounding. The entry
  // count wraps after word 63, and the half is taken at word 0, because the next take can come
  // while the last entries of this preload are still in the pipeline.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preload_entry_q <= '0;
      slope_valid_q <= 1'b0;
      slope_entry_q <= '0;
      write_half_q <= 1'b0;
    end else if (disabled) begin
      preload_entry_q <= '0;
      slope_valid_q   <= 1'b0;
    end else begin
      slope_valid_q <= store_switcher_preload_valid && (preload_entry_q != '0);
      if (store_switcher_preload_valid && (preload_entry_q == '0)) begin
        write_half_q <= preload_half_q;
      end
      if (store_switcher_preload_valid) begin
        preload_entry_q <= preload_entry_q + 1'b1;
        slope_entry_q   <= preload_entry_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store_switcher_preload_valid) begin
      preload_prev_q <= store_switcher_preload_word;
      slope_base_q   <= preload_prev_q;
      for (int b = 0; b < NumBranches; b++) begin
        slope_sum_q[b][0] <= slope_sum_t'(store_switcher_preload_word[b].i) -
            slope_sum_t'(preload_prev_q[b].i) + slope_sum_t'(1);
        slope_sum_q[b][1] <= slope_sum_t'(store_switcher_preload_word[b].q) -
            slope_sum_t'(preload_prev_q[b].q) + slope_sum_t'(1);
      end
    end
  end

  // Working-LUT write, entry 63 repeats the slope of entry 62
  function automatic logic signed [SampleWidth-1:0] halve(input slope_sum_t sum);
    slope_sum_t half;
    half = sum >>> 1;
    if (half > slope_sum_t'(16'sh7fff)) begin
      halve = 16'sh7fff;
    end else begin
      halve = half[SampleWidth-1:0];
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lut_write_q <= '0;
      tail_q <= 1'b0;
    end else if (disabled) begin
      lut_write_q.valid <= 1'b0;
      tail_q <= 1'b0;
    end else if (slope_valid_q) begin
      lut_write_q.valid <= 1'b1;
      lut_write_q.half  <= write_half_q;
      lut_write_q.entry <= LutIndexWidth'(slope_entry_q);
      for (int b = 0; b < NumBranches; b++) begin
        lut_write_q.data[b].base <= slope_base_q[b];
        lut_write_q.data[b].slope.i <= halve(slope_sum_q[b][0]);
        lut_write_q.data[b].slope.q <= halve(slope_sum_q[b][1]);
      end
      tail_q <= (slope_entry_q == TailSource);
    end else if (tail_q) begin
      lut_write_q.entry <= LutIndexWidth'(LastEntry);
      for (int b = 0; b < NumBranches; b++) begin
        lut_write_q.data[b].base <= preload_prev_q[b];
      end
      tail_q <= 1'b0;
    end else begin
      lut_write_q.valid <= 1'b0;
    end
  end

  assign switcher_act_lut_write = lut_write_q;

  // Status
  always_comb begin
    switcher_chain_status.sample_num   = SampleNumWidth'({sample_high_q, sample_low_q});
    switcher_chain_status.active_beam  = blank_now ? BeamTxOff : active_beam_q;
    switcher_chain_status.active_slot  = active_slot_q;
    switcher_chain_status.active_valid = active_valid_q;
    switcher_chain_status.active_half  = active_half_q;
    switcher_chain_status.queue_level  = 4'(queue_level_q);
    switcher_chain_status.preload_busy = (preload_count_q != '0);
  end

endmodule
