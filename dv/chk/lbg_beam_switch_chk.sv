// Switcher schedule against its own model of the beam section: order, take, switch and preload
//
// We keep every command from its acceptance until it executes or is dropped, take it on the
// clock the take rules allow, and switch it on the first eligible beat that reaches its start.
// Each working-LUT half records which preload wrote each of its entries, and every sample that is
// not blanked must read a half whose every entry came from its own beam's preload.
module lbg_beam_switch_chk
  import lbg_pkg::*;
#(
    parameter int unsigned BeamCount = NumBeams,
    parameter int unsigned EntryCount = LutEntries,
    parameter int unsigned QueueDepth = CmdQueueDepth,
    parameter int unsigned SampleCountWidth = SampleNumWidth
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          regs_chain_enable,
    input logic                                          s_axis_beam_tvalid,
    input logic                                          s_axis_beam_tready,
    input logic              [$bits(lbg_beam_cmd_t)-1:0] s_axis_beam_tdata,
    input logic                                          cfr_act_valid,
    input lbg_beat_sel_t                                 switcher_act_sel,
    input lbg_lut_write_t                                switcher_act_lut_write,
    input logic                                          switcher_store_preload_start,
    input lbg_beam_id_t                                  switcher_store_preload_beam,
    input lbg_slot_id_t                                  store_switcher_preload_slot,
    input lbg_gen_t                                      store_switcher_preload_generation,
    input lbg_cmd_exec_t                                 switcher_capture_exec,
    input lbg_chain_status_t                             switcher_chain_status,
    input logic                                          switcher_chain_switched,
    input logic                                          switcher_chain_late,
    input logic                                          switcher_chain_invalid_beam,
    input logic                                          pending_valid,
    input logic                                          pending_tx_off,
    input lbg_beam_id_t                                  pending_beam,
    input logic              [     SampleCountWidth-1:0] pending_start,
    input logic                                          take_beam,
    input logic                                          take_tx_off,
    input logic                                          drop_invalid
);

  // Take rules and timing of the beam section
  localparam int unsigned RetakeClocks = 17;
  localparam int unsigned FirstWriteClocks = 7;
  localparam int unsigned PreloadClocks = EntryCount + 6;
  localparam int unsigned EligibleBeamCount = (PreloadClocks + 2 > ActLutReadDelay + 1) ?
      PreloadClocks + 2 - ActLutReadDelay : 1;
  localparam int unsigned EligibleTxOffCount = 1;
  localparam int unsigned ReadCheckStages = ActLutReadDelay - SwitchLead - 1;

  localparam int unsigned ModelDepth = QueueDepth + 1;
  localparam int unsigned ModelCountWidth = $clog2(ModelDepth + 1);
  localparam int unsigned AgeWidth = 7;
  localparam int unsigned QuietWidth = 5;
  localparam int unsigned SeqWidth = 4;
  localparam logic [AgeWidth-1:0] AgeLimit = '1;
  localparam logic [QuietWidth-1:0] QuietLimit = '1;
  localparam lbg_beam_id_t BeamLimit = BeamIdWidth'(BeamCount);

  typedef logic [SampleCountWidth-1:0] sample_count_t;

  typedef struct packed {
    logic          capture;
    lbg_beam_id_t  beam;
    sample_count_t start;
  } model_cmd_t;

  typedef struct packed {
    logic                half;
    logic                blank;
    logic [SeqWidth-1:0] seq;
  } lane_expect_t;

  typedef lane_expect_t [Lanes-1:0] beat_expect_t;

  logic enabled;
  lbg_beam_cmd_t accepted_cmd;

  // Model queue, entry 0 oldest and taken while pending
  model_cmd_t model_q[ModelDepth];
  logic [ModelCountWidth-1:0] model_count_q;
  logic pending_q;
  logic [AgeWidth-1:0] pending_age_q;
  logic [SeqWidth-1:0] pending_seq_q;
  logic [QuietWidth-1:0] quiet_q;
  logic [SeqWidth-1:0] next_seq_q;

  // Head of the switcher's own queue this clock
  logic head_index;
  logic head_exists;
  model_cmd_t head;
  logic head_is_beam;
  logic head_is_tx_off;
  logic pending_beam_cmd;
  logic pending_now;
  logic finish_now;
  logic due_drop;
  logic due_tx_off;
  logic due_beam;
  logic due_drop_q;
  logic due_beam_q;
  lbg_beam_id_t head_beam_q;

  // Active setting
  logic active_valid_q;
  logic active_half_q;
  logic tx_off_q;
  lbg_beam_id_t active_beam_q;
  logic [SeqWidth-1:0] active_seq_q;
  lbg_slot_id_t latched_slot_q;
  lbg_gen_t latched_gen_q;
  logic latch_wait_q;

  // Beats and their compare against entry 0
  sample_count_t sample_q;
  logic [2:0] beat_alive_q;
  sample_count_t beat_number_q[3];
  logic [2:0] beat_due_q;
  logic [Lanes-1:0] beat_reached_q[3];
  logic [2:0] beat_late_q;
  sample_count_t beat_number;
  logic beat_due_now;
  logic [Lanes-1:0] beat_reached_now;
  logic beat_late_now;
  beat_expect_t expect_q;
  logic expect_valid_q;
  beat_expect_t expect_now;

  // Working-LUT halves
  logic [AgeWidth-1:0] half_age_q[2];
  logic [SeqWidth-1:0] half_seq_q[2];
  logic [EntryCount-1:0] entry_written_q[2];
  logic [SeqWidth-1:0] entry_seq_q[2][EntryCount];
  logic write_expected;
  logic write_half;
  logic [LutIndexWidth-1:0] write_entry;

  // Sample reads, ActLutReadDelay clocks after the beat. A read sees the writes of two clocks
  // before it and later ones not, so we check it a clock early against our half records.
  logic [ReadCheckStages-1:0] read_alive_q;
  beat_expect_t read_expect_q[ReadCheckStages];

  // Findings, one flag per property
  logic bad_take;
  logic bad_preload_request;
  logic bad_invalid_flag;
  logic bad_exec;
  logic bad_switch_time;
  logic bad_sel;
  logic bad_write;
  logic bad_read;
  logic bad_status;
  logic bad_ready;
  logic bad_pending;

  assign enabled = regs_chain_enable;
  assign accepted_cmd = lbg_beam_cmd_t'(s_axis_beam_tdata);
  assign beat_number = switcher_chain_status.sample_num[SampleCountWidth-1:0];

  function automatic logic reached(input sample_count_t number, input sample_count_t start);
    sample_count_t difference;
    difference = number - start;
    reached = !difference[SampleCountWidth-1];
  endfunction

  // Head and take rules
  assign head_index = pending_q;
  assign head_exists = model_count_q > ModelCountWidth'(head_index);
  assign head = head_index ? model_q[1] : model_q[0];
  assign head_is_beam = head.beam < BeamLimit;
  assign head_is_tx_off = head.beam == BeamTxOff;
  assign pending_beam_cmd = model_q[0].beam != BeamTxOff;
  assign finish_now = pending_q && switcher_capture_exec.valid;
  assign pending_now = pending_q && !finish_now;
  assign due_drop = enabled && head_exists && !head_is_beam && !head_is_tx_off;
  assign due_tx_off = enabled && head_exists && head_is_tx_off && !pending_now;
  assign due_beam = enabled && head_exists && head_is_beam && !pending_now &&
      !(finish_now && pending_beam_cmd) && (quiet_q >= QuietWidth'(RetakeClocks));

  // Model queue, pending entry and spacing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q <= '0;
      pending_q <= 1'b0;
      pending_age_q <= '0;
      pending_seq_q <= '0;
      quiet_q <= QuietLimit;
      next_seq_q <= '0;
      due_drop_q <= 1'b0;
      due_beam_q <= 1'b0;
      head_beam_q <= '0;
    end else if (!enabled) begin
      model_count_q <= '0;
      pending_q <= 1'b0;
      pending_age_q <= '0;
      quiet_q <= QuietWidth'(1);
      due_drop_q <= 1'b0;
      due_beam_q <= 1'b0;
    end else begin
      model_cmd_t next_q[ModelDepth];
      logic [ModelCountWidth-1:0] next_count;
      logic remove;
      int unsigned remove_index;
      for (int i = 0; i < ModelDepth; i++) next_q[i] = model_q[i];
      next_count = model_count_q;
      remove = finish_now || due_drop;
      remove_index = finish_now ? 0 : int'(head_index);
      if (finish_now && due_drop) begin
        // Entry 1 is dropped while entry 0 finishes, so both leave
        for (int i = 0; i < ModelDepth; i++) begin
          next_q[i] = (i + 2 < ModelDepth) ? model_q[i+2] : model_q[i];
        end
        next_count = next_count - ModelCountWidth'(2);
      end else if (remove) begin
        for (int i = 0; i < ModelDepth; i++) begin
          if ((i >= remove_index) && (i + 1 < ModelDepth)) next_q[i] = model_q[i+1];
        end
        next_count = next_count - ModelCountWidth'(1);
      end
      if (s_axis_beam_tvalid && s_axis_beam_tready) begin
        for (int i = 0; i < ModelDepth; i++) begin
          if (ModelCountWidth'(i) == next_count) begin
            next_q[i] = '{
                capture: accepted_cmd.capture,
                beam: accepted_cmd.beam,
                start: accepted_cmd.start[SampleCountWidth-1:0]
            };
          end
        end
        next_count = next_count + ModelCountWidth'(1);
      end
      for (int i = 0; i < ModelDepth; i++) model_q[i] <= next_q[i];
      model_count_q <= next_count;

      if (due_beam || due_tx_off) begin
        pending_q <= 1'b1;
        pending_age_q <= AgeWidth'(1);
      end else begin
        if (finish_now) pending_q <= 1'b0;
        if (pending_age_q != AgeLimit) pending_age_q <= pending_age_q + 1'b1;
      end
      if (due_beam) begin
        pending_seq_q <= next_seq_q;
        next_seq_q <= next_seq_q + 1'b1;
      end

      if (finish_now && pending_beam_cmd) begin
        quiet_q <= QuietWidth'(2);
      end else if (quiet_q != QuietLimit) begin
        quiet_q <= quiet_q + 1'b1;
      end

      due_drop_q  <= due_drop;
      due_beam_q  <= due_beam;
      head_beam_q <= head.beam;
    end
  end

  // Active setting, changed by each executed command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_valid_q <= 1'b0;
      active_half_q <= 1'b0;
      tx_off_q <= 1'b0;
      active_beam_q <= BeamTxOff;
      active_seq_q <= '0;
      latched_slot_q <= '0;
      latched_gen_q <= '0;
      latch_wait_q <= 1'b0;
    end else if (!enabled) begin
      active_valid_q <= 1'b0;
      active_half_q <= 1'b0;
      tx_off_q <= 1'b0;
      active_beam_q <= BeamTxOff;
      latch_wait_q <= 1'b0;
    end else begin
      if (finish_now && pending_beam_cmd) begin
        active_valid_q <= 1'b1;
        active_half_q <= !active_half_q;
        tx_off_q <= 1'b0;
        active_beam_q <= model_q[0].beam;
        active_seq_q <= pending_seq_q;
      end else if (finish_now) begin
        tx_off_q <= 1'b1;
      end
      if (switcher_store_preload_start) begin
        latch_wait_q <= 1'b1;
      end else if (latch_wait_q) begin
        latch_wait_q   <= 1'b0;
        latched_slot_q <= store_switcher_preload_slot;
        latched_gen_q  <= store_switcher_preload_generation;
      end
    end
  end

  // Beats, compared with entry 0 as the switcher would. They are numbered by the status count,
  // which f_status holds to our own count, because a second unrolled counter slows the
  // bounded proof a great deal.
  always_comb begin
    sample_count_t number;
    logic [AgeWidth-1:0] eligible_age;
    eligible_age = AgeWidth'(pending_beam_cmd ? EligibleBeamCount : EligibleTxOffCount);
    for (int l = 0; l < Lanes; l++) begin
      number = beat_number + SampleCountWidth'(l);
      beat_reached_now[l] = reached(number, model_q[0].start);
    end
    beat_late_now = beat_reached_now[0] && (beat_number != model_q[0].start);
    beat_due_now = cfr_act_valid && enabled && pending_now && (pending_age_q >= eligible_age) &&
        beat_reached_now[Lanes-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q <= '0;
      beat_alive_q <= '0;
      beat_due_q <= '0;
    end else begin
      if (!enabled) begin
        sample_q <= '0;
      end else if (cfr_act_valid) begin
        sample_q <= sample_q + SampleCountWidth'(Lanes);
      end
      // A beat leaves the compare when the chain is disabled in any of its three clocks
      beat_alive_q[0] <= cfr_act_valid && enabled;
      beat_alive_q[1] <= beat_alive_q[0] && enabled;
      beat_alive_q[2] <= beat_alive_q[1] && enabled;
      beat_due_q[0]   <= beat_due_now;
      // The first due beat ends the pending command, so the two beats behind it cannot switch
      beat_due_q[1]   <= beat_due_q[0] && enabled && !finish_now;
      beat_due_q[2]   <= beat_due_q[1] && enabled && !finish_now;
    end
  end

  always_ff @(posedge clk) begin
    beat_number_q[0]  <= beat_number;
    beat_reached_q[0] <= beat_reached_now;
    beat_late_q[0]    <= beat_late_now;
    for (int s = 1; s < 3; s++) begin
      beat_number_q[s]  <= beat_number_q[s-1];
      beat_reached_q[s] <= beat_reached_q[s-1];
      beat_late_q[s]    <= beat_late_q[s-1];
    end
  end

  // Lane selects expected one clock after the execution record of their beat
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      if (finish_now && (beat_reached_q[2][l] || beat_late_q[2])) begin
        expect_now[l].half  = pending_beam_cmd ? !active_half_q : active_half_q;
        expect_now[l].blank = !pending_beam_cmd;
        expect_now[l].seq   = pending_beam_cmd ? pending_seq_q : active_seq_q;
      end else begin
        expect_now[l].half  = active_half_q;
        expect_now[l].blank = !active_valid_q || tx_off_q;
        expect_now[l].seq   = active_seq_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_q <= 1'b0;
      expect_q <= '0;
    end else begin
      expect_valid_q <= beat_alive_q[2] && enabled;
      expect_q <= expect_now;
    end
  end

  // Working-LUT halves: the preload that last targeted each half, and for every entry the
  // preload that wrote it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < 2; h++) begin
        half_age_q[h] <= '0;
        half_seq_q[h] <= '0;
        entry_written_q[h] <= '0;
      end
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (!enabled) begin
          half_age_q[h] <= '0;
        end else if (due_beam && (h == int'(!active_half_q))) begin
          half_age_q[h] <= AgeWidth'(1);
          half_seq_q[h] <= next_seq_q;
        end else if (half_age_q[h] != '0) begin
          half_age_q[h] <= (half_age_q[h] == AgeWidth'(PreloadClocks)) ? '0 : half_age_q[h] + 1'b1;
        end
        if (switcher_act_lut_write.valid && (switcher_act_lut_write.half == h[0])) begin
          for (int k = 0; k < EntryCount; k++) begin
            if (switcher_act_lut_write.entry == LutIndexWidth'(k)) begin
              entry_written_q[h][k] <= 1'b1;
              entry_seq_q[h][k] <= half_seq_q[h];
            end
          end
        end
      end
    end
  end

  // Entry k of a preload is written in clock take + 7 + k
  always_comb begin
    write_expected = 1'b0;
    write_half = 1'b0;
    write_entry = '0;
    for (int h = 0; h < 2; h++) begin
      if ((half_age_q[h] >= AgeWidth'(FirstWriteClocks)) &&
          (half_age_q[h] < AgeWidth'(FirstWriteClocks + EntryCount))) begin
        write_expected = 1'b1;
        write_half = h[0];
        write_entry = LutIndexWidth'(half_age_q[h] - AgeWidth'(FirstWriteClocks));
      end
    end
  end

  // Sample reads of the working LUTs; a disable drops the beats still in the actuator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_alive_q <= '0;
    end else if (!enabled) begin
      read_alive_q <= '0;
    end else begin
      read_alive_q <= {read_alive_q[ReadCheckStages-2:0], expect_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    read_expect_q[0] <= expect_q;
    for (int s = 1; s < ReadCheckStages; s++) read_expect_q[s] <= read_expect_q[s-1];
  end

  // Findings
  always_comb begin
    bad_take = (take_beam != due_beam) || (take_tx_off != due_tx_off) || (drop_invalid != due_drop);
    bad_preload_request = (switcher_store_preload_start != due_beam_q) ||
        (due_beam_q && (switcher_store_preload_beam != head_beam_q));
    bad_invalid_flag = switcher_chain_invalid_beam != due_drop_q;

    bad_exec = (switcher_chain_switched != switcher_capture_exec.valid) ||
        (switcher_capture_exec.valid && !pending_q) ||
        (switcher_chain_late != (switcher_capture_exec.valid && beat_late_q[2]));
    if (finish_now) begin
      if ((switcher_capture_exec.beam != model_q[0].beam) ||
          (switcher_capture_exec.capture != model_q[0].capture) ||
          (switcher_capture_exec.start !=
           SampleNumWidth'(beat_late_q[2] ? beat_number_q[2] : model_q[0].start))) begin
        bad_exec = 1'b1;
      end
      if (pending_beam_cmd && ((switcher_capture_exec.slot != latched_slot_q) ||
                               (switcher_capture_exec.generation != latched_gen_q))) begin
        bad_exec = 1'b1;
      end
      if (!pending_beam_cmd && ((switcher_capture_exec.slot != '0) ||
                                (switcher_capture_exec.generation != '0))) begin
        bad_exec = 1'b1;
      end
    end

    // The switch comes on exactly the first eligible beat that reaches the start
    bad_switch_time = switcher_capture_exec.valid != (beat_due_q[2] && beat_alive_q[2]);

    bad_sel = 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      if (expect_valid_q && ((switcher_act_sel[l].half != expect_q[l].half) ||
                             (switcher_act_sel[l].blank != expect_q[l].blank))) begin
        bad_sel = 1'b1;
      end
    end

    bad_write = (switcher_act_lut_write.valid != write_expected) ||
        (write_expected && ((switcher_act_lut_write.half != write_half) ||
                            (switcher_act_lut_write.entry != write_entry)));

    bad_read = 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      lane_expect_t read;
      read = read_expect_q[ReadCheckStages-1][l];
      if (read_alive_q[ReadCheckStages-1] && !read.blank) begin
        for (int k = 0; k < EntryCount; k++) begin
          if (!entry_written_q[read.half][k] || (entry_seq_q[read.half][k] != read.seq)) begin
            bad_read = 1'b1;
          end
        end
      end
    end

    // Status shows the switch from the clock of its execution record
    begin
      logic status_valid;
      logic status_half;
      logic status_blank;
      lbg_beam_id_t status_beam;
      status_valid = active_valid_q;
      status_half  = active_half_q;
      status_blank = !active_valid_q || tx_off_q;
      status_beam  = active_beam_q;
      if (finish_now && pending_beam_cmd) begin
        status_valid = 1'b1;
        status_half  = !active_half_q;
        status_blank = 1'b0;
        status_beam  = model_q[0].beam;
      end else if (finish_now) begin
        status_blank = 1'b1;
      end
      bad_status = (switcher_chain_status.sample_num != SampleNumWidth'(sample_q)) ||
          (switcher_chain_status.active_valid != status_valid) ||
          (switcher_chain_status.active_half != status_half) ||
          (switcher_chain_status.active_beam != (status_blank ? BeamTxOff : status_beam)) ||
          (switcher_chain_status.queue_level != 4'(model_count_q - ModelCountWidth'(pending_q)));
    end
    // The pending register holds entry 0 from its take until its switch
    bad_pending = (pending_valid != pending_now) ||
        (pending_now && ((pending_beam != model_q[0].beam) ||
                         (pending_start != model_q[0].start) ||
                         (pending_tx_off != !pending_beam_cmd)));
    bad_ready = s_axis_beam_tready != (enabled &&
        ((model_count_q - ModelCountWidth'(pending_q)) < ModelCountWidth'(QueueDepth)));
  end

`ifdef FORMAL

  f_take_when_due :
  assert property (@(posedge clk) !rst_n || !bad_take);
  f_preload_request :
  assert property (@(posedge clk) !rst_n || !bad_preload_request);
  f_invalid_flag :
  assert property (@(posedge clk) !rst_n || !bad_invalid_flag);
  f_exec_in_order :
  assert property (@(posedge clk) !rst_n || !bad_exec);
  f_switch_on_due_beat :
  assert property (@(posedge clk) !rst_n || !bad_switch_time);
  f_lane_select :
  assert property (@(posedge clk) !rst_n || !bad_sel);
  f_preload_write_schedule :
  assert property (@(posedge clk) !rst_n || !bad_write);
  f_read_one_beam :
  assert property (@(posedge clk) !rst_n || !bad_read);
  f_status :
  assert property (@(posedge clk) !rst_n || !bad_status);
  f_ready :
  assert property (@(posedge clk) !rst_n || !bad_ready);
  f_pending_is_oldest :
  assert property (@(posedge clk) !rst_n || !bad_pending);

`else

  take_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      (take_beam == due_beam) && (take_tx_off == due_tx_off) && (drop_invalid == due_drop))
  else
    $error(
        "lbg_beam_switcher: take %0d%0d drop %0d against due %0d%0d %0d",
        take_beam,
        take_tx_off,
        drop_invalid,
        due_beam,
        due_tx_off,
        due_drop
    );

  preload_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      due_beam |=> switcher_store_preload_start && (switcher_store_preload_beam == $past(
      head.beam
  )))
  else $error("lbg_beam_switcher: no preload request for beam %0d", $past(head.beam));

  preload_request_only_due :
  assert property (@(posedge clk) disable iff (!rst_n) switcher_store_preload_start |-> $past(
      due_beam
  ))
  else $error("lbg_beam_switcher: preload request without a beam take");

  invalid_flag :
  assert property (@(posedge clk) disable iff (!rst_n) switcher_chain_invalid_beam == $past(
      due_drop
  ))
  else $error("lbg_beam_switcher: invalid_beam does not follow the drop of an invalid head");

  exec_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_exec)
  else
    $error(
        "lbg_beam_switcher: executed beam %0d start %0h, expected beam %0d start %0h late %0d",
        switcher_capture_exec.beam,
        switcher_capture_exec.start,
        model_q[0].beam,
        model_q[0].start,
        beat_late_q[2]
    );

  switch_on_due_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      switcher_capture_exec.valid == (beat_due_q[2] && beat_alive_q[2]))
  else
    $error(
        "lbg_beam_switcher: switch %0d against due %0d for the beat of sample %0h",
        switcher_capture_exec.valid,
        beat_due_q[2],
        beat_number_q[2]
    );

  lane_select :
  assert property (@(posedge clk) disable iff (!rst_n) expect_valid_q |-> !bad_sel)
  else $error("lbg_beam_switcher: lane selects %b against %b", switcher_act_sel, expect_q);

  preload_write_schedule :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_write)
  else
    $error(
        "lbg_beam_switcher: working-LUT write %0d half %0d entry %0d, expected %0d %0d %0d",
        switcher_act_lut_write.valid,
        switcher_act_lut_write.half,
        switcher_act_lut_write.entry,
        write_expected,
        write_half,
        write_entry
    );

  read_one_beam :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_alive_q[ReadCheckStages-1] |-> !bad_read)
  else $error("lbg_beam_switcher: a sample reads a half that its beam's preload has not filled");

  status :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_status)
  else
    $error(
        "lbg_beam_switcher: status sample %0h half %0d level %0d against %0h %0d %0d",
        switcher_chain_status.sample_num,
        switcher_chain_status.active_half,
        switcher_chain_status.queue_level,
        sample_q,
        active_half_q,
        model_count_q - pending_q
    );

  pending_is_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_pending)
  else
    $error(
        "lbg_beam_switcher: pending %0d beam %0d start %0h, oldest command beam %0d start %0h",
        pending_valid,
        pending_beam,
        pending_start,
        model_q[0].beam,
        model_q[0].start
    );

  ready :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_ready)
  else $error("lbg_beam_switcher: s_axis_beam_tready %0d disagrees", s_axis_beam_tready);

`endif

endmodule
