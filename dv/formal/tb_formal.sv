// Random drive of the formal harnesses, so their concurrent forms run in Verilator
module tb_formal;

  localparam int unsigned Width = 4;
  localparam int unsigned Cycles = 200000;
  localparam int unsigned PhaseCycles = 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear;
  logic push;
  logic [Width-1:0] push_data;
  logic pop;
  logic in_valid;
  logic [Width-1:0] in_data;
  logic out_ready;
  logic track;
  int unsigned push_percent;
  int unsigned pop_percent;

  lbg_fifo_formal #(
      .Depth(4),
      .Width(Width)
  ) u_fifo_depth4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .track    (track)
  );

  lbg_fifo_formal #(
      .Depth(3),
      .Width(Width)
  ) u_fifo_depth3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .track    (track)
  );

  lbg_skid_formal #(
      .Width(Width)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (in_valid),
      .in_data  (in_data),
      .out_ready(out_ready),
      .track    (track)
  );

  // Chain credit gate and output queue at both beat counts
  logic chain_enable;
  logic chain_tx_valid;
  logic chain_push;
  logic [Width-1:0] chain_push_data;
  logic chain_dac_ready;
  int unsigned chain_percent;
  int unsigned chain_beats[2];

  lbg_chain_stream_formal #(
      .Depth        (4),
      .Width        (Width),
      .BeatsPerInput(1)
  ) u_chain_large (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_chain_enable(chain_enable),
      .s_axis_tx_tvalid (chain_tx_valid),
      .datapath_push    (chain_push),
      .datapath_data    (chain_push_data),
      .m_axis_dac_tready(chain_dac_ready),
      .track            (track)
  );

  lbg_chain_stream_formal #(
      .Depth        (4),
      .Width        (Width),
      .BeatsPerInput(2)
  ) u_chain_small (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_chain_enable(chain_enable),
      .s_axis_tx_tvalid (chain_tx_valid),
      .datapath_push    (chain_push),
      .datapath_data    (chain_push_data),
      .m_axis_dac_tready(chain_dac_ready),
      .track            (track)
  );

  // Beam switcher and store at the proof sizes
  logic beam_enable;
  logic beam_cmd_valid;
  lbg_pkg::lbg_beam_cmd_t beam_cmd;
  logic beat_valid;
  lbg_pkg::lbg_slot_id_t store_slot;
  lbg_pkg::lbg_gen_t store_generation;
  logic beam_cmd_ready;
  lbg_pkg::lbg_chain_status_t beam_status;
  lbg_pkg::lbg_win_req_t win_req;
  lbg_pkg::lbg_store_req_t adapt_req;
  lbg_pkg::lbg_win_rsp_t win_rsp;
  lbg_pkg::lbg_store_rsp_t adapt_rsp;
  logic [1:0] beam_busy;
  logic job_idle;
  logic preload_start;
  lbg_pkg::lbg_beam_id_t preload_beam;
  logic preload_word_valid;
  logic win_waiting;
  logic adapt_waiting;
  int unsigned since_preload;
  int unsigned beam_percent;
  int unsigned beat_percent;
  int unsigned beam_switches;
  int unsigned late_switches;
  int unsigned preload_words;

  lbg_beam_switch_formal u_switch (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_chain_enable    (beam_enable),
      .s_axis_beam_tvalid   (beam_cmd_valid),
      .s_axis_beam_tdata    (beam_cmd),
      .cfr_act_valid        (beat_valid),
      .store_slot_free      (store_slot),
      .store_generation_free(store_generation),
      .s_axis_beam_tready   (beam_cmd_ready),
      .switcher_chain_status(beam_status)
  );

  lbg_beam_store_formal u_store (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_chain_enable           (beam_enable),
      .chain_store_win_req         (win_req),
      .adapt_store_req             (adapt_req),
      .adapt_store_beam_busy       (beam_busy),
      .adapt_store_job_idle        (job_idle),
      .switcher_store_preload_start(preload_start),
      .switcher_store_preload_beam (preload_beam),
      .store_chain_win_rsp         (win_rsp),
      .store_adapt_rsp             (adapt_rsp),
      .store_switcher_preload_valid(preload_word_valid)
  );

  always #1 clk = !clk;

  // Activity of the chain and beam harnesses, so a quiet run cannot pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_beats[0] <= 0;
      chain_beats[1] <= 0;
      beam_switches  <= 0;
      late_switches  <= 0;
      preload_words  <= 0;
    end else begin
      if (u_chain_large.m_axis_dac_tvalid && chain_dac_ready) chain_beats[0] <= chain_beats[0] + 1;
      if (u_chain_small.m_axis_dac_tvalid && chain_dac_ready) chain_beats[1] <= chain_beats[1] + 1;
      if (u_switch.switcher_chain_switched) beam_switches <= beam_switches + 1;
      if (u_switch.switcher_chain_late) late_switches <= late_switches + 1;
      if (preload_word_valid) preload_words <= preload_words + 1;
    end
  end

  // Commands start within a few dozen samples of the counter, some of them already passed, and
  // about one in eight carries an id that is neither a beam nor TX off
  function automatic lbg_pkg::lbg_beam_cmd_t random_command(input lbg_pkg::lbg_sample_num_t now);
    lbg_pkg::lbg_beam_cmd_t command;
    command = lbg_pkg::lbg_beam_cmd_t'({$urandom, $urandom});
    case ($urandom_range(
        7
    ))
      0: command.beam = 5'd31;
      1: command.beam = 5'($urandom_range(2, 30));
      default: command.beam = 5'($urandom_range(1));
    endcase
    command.start = 48'(now + 48'($urandom_range(80)) - 48'd8);
    return command;
  endfunction

  // Window accesses to the beam registers and the slot window, adaptation ops on slots 0 to 5
  function automatic lbg_pkg::lbg_win_req_t random_window();
    lbg_pkg::lbg_win_req_t request;
    request = '0;
    request.valid = 1'b1;
    request.write = $urandom_range(1);
    request.wdata = $urandom;
    request.wdata[4:0] = 5'($urandom_range(2));
    request.wdata[12:8] = 5'($urandom_range(5));
    if ($urandom_range(1) == 1) begin
      request.addr = 20'h40000 | (20'($urandom_range(5)) << 11) | (20'($urandom_range(7)) << 5) |
          (20'($urandom_range(7)) << 2);
    end else begin
      case ($urandom_range(
          4
      ))
        0: request.addr = 20'h000 | (20'($urandom_range(3)) << 2);
        1: request.addr = 20'h080 | (20'($urandom_range(5)) << 2);
        2: request.addr = 20'h100;
        3: request.addr = 20'h104;
        default: request.addr = 20'h180 | (20'($urandom_range(3)) << 2);
      endcase
    end
    return request;
  endfunction

  function automatic lbg_pkg::lbg_store_req_t random_adapt();
    lbg_pkg::lbg_store_req_t request;
    request.valid = 1'b1;
    request.op = lbg_pkg::lbg_store_op_e'($urandom_range(7));
    request.beam = 5'($urandom_range(2));
    request.slot = 5'($urandom_range(5));
    request.entry = 6'($urandom_range(7));
    for (int b = 0; b < lbg_pkg::NumBranches; b++) request.wdata[b] = $urandom;
    return request;
  endfunction

  // Rates change every phase so the buffers run full, empty and in between
  initial begin
    clear = 1'b0;
    push = 1'b0;
    push_data = '0;
    pop = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    track = 1'b0;
    chain_enable = 1'b0;
    chain_tx_valid = 1'b0;
    chain_push = 1'b0;
    chain_push_data = '0;
    chain_dac_ready = 1'b0;
    chain_percent = 50;
    push_percent = 50;
    pop_percent = 50;
    beam_enable = 1'b0;
    beam_cmd_valid = 1'b0;
    beam_cmd = '0;
    beat_valid = 1'b0;
    store_slot = '0;
    store_generation = '0;
    win_req = '0;
    adapt_req = '0;
    beam_busy = '0;
    job_idle = 1'b1;
    preload_start = 1'b0;
    preload_beam = '0;
    win_waiting = 1'b0;
    adapt_waiting = 1'b0;
    since_preload = 100;
    beam_percent = 20;
    beat_percent = 90;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (cycle % PhaseCycles == 0) begin
        push_percent = $urandom_range(100);
        pop_percent  = $urandom_range(100);
      end
      clear = ($urandom_range(999) == 0);
      push = ($urandom_range(99) < push_percent);
      push_data = Width'($urandom);
      pop = ($urandom_range(99) < pop_percent);
      in_valid = ($urandom_range(99) < push_percent);
      in_data = Width'($urandom);
      out_ready = ($urandom_range(99) < pop_percent);
      track = ($urandom_range(3) == 0);

      // Chain harnesses: a disable now and then, input, datapath and DAC at the phase's rates
      if (cycle % PhaseCycles == 0) begin
        chain_percent = $urandom_range(100);
      end
      if (chain_enable) begin
        chain_enable = ($urandom_range(1999) != 0);
      end else begin
        chain_enable = ($urandom_range(19) == 0);
      end
      chain_tx_valid = ($urandom_range(99) < push_percent);
      chain_push = ($urandom_range(99) < chain_percent);
      chain_push_data = Width'($urandom);
      chain_dac_ready = ($urandom_range(99) < pop_percent);

      // Beam harnesses: a chain disable now and then, commands and beats at the phase's rates
      if (cycle % PhaseCycles == 0) begin
        beam_percent = $urandom_range(40);
        beat_percent = $urandom_range(60, 100);
      end
      if (beam_enable) begin
        beam_enable = ($urandom_range(1999) != 0);
      end else begin
        beam_enable = ($urandom_range(19) == 0);
      end
      if (!beam_cmd_valid || beam_cmd_ready) begin
        beam_cmd_valid = ($urandom_range(99) < beam_percent);
        beam_cmd = random_command(beam_status.sample_num);
      end
      beat_valid = ($urandom_range(99) < beat_percent);
      store_slot = 5'($urandom_range(3));
      store_generation = 8'($urandom);

      // Store harness: one request outstanding per port, preloads spaced as the switcher does
      if (win_waiting && win_rsp.valid) win_waiting = 1'b0;
      if (adapt_waiting && adapt_rsp.valid) adapt_waiting = 1'b0;
      win_req   = '0;
      adapt_req = '0;
      if (!win_waiting && ($urandom_range(3) == 0)) begin
        win_req = random_window();
        win_waiting = 1'b1;
      end
      if (!adapt_waiting && ($urandom_range(3) == 0)) begin
        adapt_req = random_adapt();
        adapt_waiting = 1'b1;
      end
      beam_busy = 2'($urandom_range(3)) & {2{$urandom_range(3) == 0}};
      job_idle  = ($urandom_range(3) != 0);
      since_preload++;
      preload_start = beam_enable && (since_preload >= 7) && ($urandom_range(15) == 0);
      preload_beam  = 5'($urandom_range(2));
      if (preload_start) since_preload = 0;
    end
    $display("tb_formal: %0d cycles, %0d beam harness switches (%0d late), %0d store preload words",
             Cycles, beam_switches, late_switches, preload_words);
    $display("tb_formal: %0d and %0d DAC beats from the chain harnesses at one and two beats",
             chain_beats[0], chain_beats[1]);
    if ((beam_switches == 0) || (late_switches == 0) || (preload_words == 0)) begin
      $error("tb_formal: the beam harnesses saw no switch, no late switch or no preload");
    end
    if ((chain_beats[0] == 0) || (chain_beats[1] == 0)) begin
      $error("tb_formal: a chain harness passed no beat to its DAC");
    end
    $finish;
  end

endmodule
