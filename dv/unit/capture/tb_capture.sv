// Unit testbench of the capture engine against a clock-level model of its specification

module tb_capture;

  import lbg_pkg::*;
  import lbg_capture_pkg::lbg_capture_head_t;
  import lbg_capture_pkg::lbg_cap_rd_req_t;
  import lbg_capture_pkg::lbg_cap_rd_rsp_t;
  import lbg_capture_pkg::CapBufTx;
  import lbg_capture_pkg::CapBufObs;

  // Figures of the specification
  localparam int unsigned Window = 8192;
  localparam int unsigned WindowBeats = Window / Lanes;
  localparam int unsigned TapLag = 2;
  localparam int unsigned ObsLag = 3;
  localparam int unsigned ExecLag = 4;
  localparam int unsigned TapFromInput = 37;
  localparam int unsigned AllocLag = 3;
  localparam int unsigned ArmLag = 2;
  localparam int unsigned CompleteLag = 2;
  localparam int unsigned ReadLatency = 3;
  localparam int unsigned Slots = 2;
  localparam int unsigned TxWords = Window / 4;
  localparam int unsigned ObsWords = Window / 8;
  localparam logic [19:0] RegBase = 20'h00400;
  localparam logic [19:0] BufBase = 20'h80000;
  localparam logic [19:0] RegWatchdog = RegBase + 20'h000;
  localparam logic [19:0] RegRelease = RegBase + 20'h004;
  localparam logic [19:0] RegClear = RegBase + 20'h008;
  localparam logic [19:0] RegQueue = RegBase + 20'h00C;
  localparam logic [19:0] RegSlot = RegBase + 20'h010;
  localparam logic [19:0] RegCounters = RegBase + 20'h040;
  localparam int unsigned NumCounters = 9;
  localparam longint Never = 64'h7FFF_FFFF_FFFF_FFFF;

  // The chain model: its output FIFO hands a beat to the DAC this many clocks after the tap at
  // the earliest, and the DAC takes a beat on every clock it is not stalled
  localparam int unsigned DacAfterTap = 4;
  localparam int unsigned DacStallClocks = 3;
  localparam int unsigned EarlyStallClocks = 40;

  // Reject reasons and their priority
  localparam int ReasonNext = 1;
  localparam int ReasonRef = 2;
  localparam int ReasonObs = 3;
  localparam int ReasonPort = 4;
  localparam int ReasonSat = 5;
  localparam int ReasonWatchdog = 6;
  localparam int ReasonDac = 7;
  localparam int OutcomeComplete = 8;

  // Faults the stimulus can place into a window
  typedef enum int {
    FaultNone,
    FaultRefBubble,
    FaultObsInvalid,
    FaultObsOther,
    FaultObsPort,
    FaultObsOver,
    FaultFullPos,
    FaultFullNeg,
    FaultDisable,
    FaultDacStall,
    FaultDacEarly
  } fault_e;

  typedef struct {
    longint start;
    bit     capture;
    int     beam;
    int     slot;
    int     generation;
    int     port;
    fault_e fault;
    int     fault_at;
    bit     input_seen;
  } command_t;

  typedef struct {
    longint clock;
    int     chain;
    longint start;
    bit     capture;
    int     beam;
    int     slot;
    int     generation;
  } exec_t;

  typedef struct {
    longint first;
    longint last;
    int     chain;
    int     port;
    fault_e fault;
    longint fault_clock;
  } plan_t;

  typedef struct {
    bit          valid;
    int          chain;
    int          port;
    bit          over;
    logic [31:0] lanes[Lanes];
  } obs_t;

  typedef struct {
    longint clock;
    longint number;
    logic [31:0] x[Lanes];
    logic [31:0] u[Lanes];
  } beat_t;

  typedef struct {
    longint number;
    longint ready;
  } fifo_entry_t;

  typedef struct {
    int     chain;
    int     slot;
    longint trigger;
    longint trigger_clock;
    longint dac_clock;
    int     delay;
    int     beam;
    int     beam_slot;
    int     generation;
    int     port;
    longint done;
    int     outcome;
  } capture_t;

  typedef struct {
    longint clock;
    int     slot;
    int     chain;
    int     beam;
    int     beam_slot;
    int     generation;
    int     port;
  } pop_t;

  typedef struct {
    int          pop;
    int          buffer;
    int          index;
    logic [31:0] value;
  } read_t;

  typedef struct {
    int           pop;
    bit           obs;
    int           word;
    longint       taken;
    logic [255:0] data;
  } engine_read_t;

  typedef struct {
    longint       clock;
    logic [255:0] data;
  } response_t;

  // Design ports
  logic clk;
  logic rst_n;
  lbg_tap_t [NumChains-1:0] tap;
  lbg_dac_tap_t [NumChains-1:0] dac;
  lbg_cmd_exec_t [NumChains-1:0] exec;
  logic [NumChains-1:0] chain_enable;
  logic [NumChains-1:0][15:0] settle;
  logic [NumChains-1:0][15:0] delay;
  logic obs_valid;
  logic [32*Lanes-1:0] obs_data;
  logic [ChainIdWidth-1:0] obs_tid;
  lbg_obs_user_t obs_user;
  lbg_win_req_t win_req;
  lbg_win_rsp_t win_rsp;
  lbg_capture_event_t cap_event;
  lbg_capture_head_t head;
  logic head_ready;
  logic [Slots-1:0] engine_release;
  logic [Slots-1:0] engine_busy;
  logic [NumChains-1:0][NumBeams-1:0] engine_decline;
  lbg_cap_rd_req_t rd_req;
  logic rd_ready;
  lbg_cap_rd_rsp_t rd_rsp;

  lbg_capture u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .chain_capture_tap        (tap),
      .chain_capture_dac        (dac),
      .chain_capture_exec       (exec),
      .regs_capture_chain_enable(chain_enable),
      .regs_capture_settle      (settle),
      .regs_capture_delay       (delay),
      .s_axis_obs_tvalid        (obs_valid),
      .s_axis_obs_tdata         (obs_data),
      .s_axis_obs_tid           (obs_tid),
      .s_axis_obs_tuser         (obs_user),
      .regs_capture_win_req     (win_req),
      .capture_regs_win_rsp     (win_rsp),
      .capture_regs_event       (cap_event),
      .capture_adapt_head       (head),
      .adapt_capture_head_ready (head_ready),
      .adapt_capture_release    (engine_release),
      .adapt_capture_busy       (engine_busy),
      .adapt_capture_decline    (engine_decline),
      .adapt_capture_rd_req     (rd_req),
      .capture_adapt_rd_ready   (rd_ready),
      .capture_adapt_rd_rsp     (rd_rsp)
  );

  // Clock and test state
  longint cycle;
  int errors;
  int checks;
  bit running;
  bit engine_mode;
  longint watchdog_from[$];
  longint watchdog_value[$];
  string test_name;

  // Stimulus
  longint next_number[NumChains];
  command_t commands[NumChains][$];
  command_t armed[NumChains][$];
  exec_t exec_pending[NumChains][longint];
  bit bubble_at[NumChains][longint];
  bit disable_at[NumChains][longint];
  bit dac_stall_at[NumChains][longint];
  beat_t tap_sched[NumChains][longint];
  fifo_entry_t fifo[NumChains][$];
  lbg_dac_tap_t dac_next[NumChains];
  plan_t plans[$];

  // Logs
  longint input_log[NumChains][longint];
  beat_t tap_log[NumChains][longint];
  bit tap_valid_log[NumChains][longint];
  bit dac_log[NumChains][longint];
  longint dac_clock_of[NumChains][longint];
  bit enable_low_log[NumChains][longint];
  obs_t obs_log[longint];
  exec_t exec_log[$];
  longint release_log[Slots][$];
  pop_t pops[$];
  int pops_served;
  bit head_seen_q;
  logic head_seen_slot_q;
  read_t reads[$];
  engine_read_t engine_reads[$];
  response_t responses[$];
  longint reject_events[$];
  longint complete_events[$];
  longint decline_events[$];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic logic [15:0] clean_word();
    logic [15:0] value;
    value = 16'($urandom);
    if (value == 16'h7FFF || value == 16'h8000) value = 16'h1234;
    return value;
  endfunction

  function automatic longint round_up(longint value);
    return ((value + Lanes - 1) / Lanes) * Lanes;
  endfunction

  function automatic longint wrap48(longint value);
    return value & 64'h0000_FFFF_FFFF_FFFF;
  endfunction

  // Signed 48-bit difference a - b
  function automatic longint diff48(longint a, longint b);
    longint d;
    d = wrap48(a - b);
    if (d[47]) d = d - 64'h0001_0000_0000_0000;
    return d;
  endfunction

  task automatic fail(string what);
    errors++;
    $display("ERROR: [%s] %s", test_name, what);
  endtask

  task automatic expect_eq(longint seen, longint expected, string what);
    checks++;
    if (seen != expected) begin
      fail($sformatf(
           "%s: expected %0d (0x%0h), seen %0d (0x%0h)", what, expected, expected, seen, seen));
    end
  endtask

  // Chain model and streams, one clock per negative edge. A beat enters the actuator, reaches
  // the tap TapFromInput clocks later, waits in the output FIFO and leaves on a DAC handshake.
  always @(negedge clk) begin
    longint n;
    n = cycle + 1;
    head_ready <= 1'b0;
    if (!running) begin
      tap <= '0;
      dac <= '0;
      exec <= '0;
      obs_valid <= 1'b0;
      obs_data <= '0;
      obs_tid <= '0;
      obs_user <= '0;
      for (int c = 0; c < NumChains; c++) dac_next[c] = '0;
    end else begin
      for (int c = 0; c < NumChains; c++) begin
        lbg_tap_t beat;
        if (disable_at[c].exists(n)) begin
          chain_enable[c] <= 1'b0;
          enable_low_log[c][n] = 1'b1;
        end else begin
          chain_enable[c] <= 1'b1;
        end

        // Actuator input
        if (!bubble_at[c].exists(n) && !disable_at[c].exists(n)) begin
          beat_t entry;
          entry.clock  = n + TapFromInput;
          entry.number = next_number[c];
          for (int l = 0; l < Lanes; l++) begin
            entry.x[l] = {16'($urandom), 16'($urandom)};
            entry.u[l] = {16'($urandom), 16'($urandom)};
          end
          tap_sched[c][n+TapFromInput] = entry;
          input_log[c][next_number[c]/Lanes] = n;

          // Commands switch on the beat holding their start and reach the engine 4 clocks later
          while (commands[c].size() > 0 && commands[c][0].start < next_number[c] + Lanes) begin
            command_t cmd;
            exec_t record;
            cmd = commands[c].pop_front();
            record = '{n + ExecLag, c, cmd.start, cmd.capture, cmd.beam, cmd.slot, cmd.generation};
            exec_pending[c][n+ExecLag] = record;
            if (cmd.capture && cmd.beam != 31) begin
              cmd.start = round_up(cmd.start + longint'(settle[c]));
              cmd.input_seen = 1'b0;
              armed[c].push_back(cmd);
            end
          end

          // Faults placed from the trigger beat at the actuator input
          for (int k = 0; k < armed[c].size(); k++) begin
            if (!armed[c][k].input_seen && armed[c][k].start == next_number[c]) begin
              longint at_tap;
              armed[c][k].input_seen = 1'b1;
              at_tap = n + TapFromInput;
              case (armed[c][k].fault)
                FaultRefBubble: bubble_at[c][n+armed[c][k].fault_at] = 1'b1;
                FaultDisable: begin
                  for (int j = 0; j < 20; j++) disable_at[c][at_tap+armed[c][k].fault_at+j] = 1'b1;
                end
                FaultDacEarly: begin
                  for (int j = 0; j < EarlyStallClocks; j++) dac_stall_at[c][at_tap-20+j] = 1'b1;
                end
                default: ;
              endcase
            end
          end
          next_number[c] += Lanes;
        end

        // Tap
        beat = '0;
        if (tap_sched[c].exists(n)) begin
          beat_t entry;
          entry = tap_sched[c][n];
          tap_sched[c].delete(n);
          beat.valid  = 1'b1;
          beat.number = SampleNumWidth'(entry.number);
          for (int l = 0; l < Lanes; l++) begin
            beat.x[l] = entry.x[l];
            beat.u[l] = entry.u[l];
          end
          tap_log[c][entry.number/Lanes] = entry;
          tap_valid_log[c][n] = 1'b1;
          fifo[c].push_back('{entry.number, n + DacAfterTap});
        end
        tap[c] <= beat;

        // DAC record of the last clock's handshake, then this clock's handshake
        dac[c] <= dac_next[c];
        dac_next[c] = '0;
        if (!dac_stall_at[c].exists(n) && fifo[c].size() > 0 && fifo[c][0].ready <= n) begin
          fifo_entry_t entry;
          entry = fifo[c].pop_front();
          dac_next[c] = '{valid: 1'b1, number: SampleNumWidth'(entry.number)};
          dac_log[c][n] = 1'b1;
          dac_clock_of[c][entry.number] = n;

          // Observation plan from the handshake of the trigger beat, as the plant returns it
          for (int k = 0; k < armed[c].size(); k++) begin
            if (armed[c][k].start == entry.number) begin
              plan_t plan;
              plan.first = n + longint'(delay[c]);
              plan.last = plan.first + WindowBeats - 1;
              plan.chain = c;
              plan.port = armed[c][k].port;
              plan.fault = armed[c][k].fault;
              plan.fault_clock = plan.first + armed[c][k].fault_at;
              if (plan.fault == FaultDacStall) begin
                for (int j = 0; j < DacStallClocks; j++) begin
                  dac_stall_at[c][n+armed[c][k].fault_at+j] = 1'b1;
                end
              end
              plans.push_back(plan);
              armed[c].delete(k);
              break;
            end
          end
        end

        if (exec_pending[c].exists(n)) begin
          exec_t record;
          record = exec_pending[c][n];
          exec[c].valid <= 1'b1;
          exec[c].capture <= record.capture;
          exec[c].beam <= BeamIdWidth'(record.beam);
          exec[c].slot <= SlotIdWidth'(record.slot);
          exec[c].generation <= GenWidth'(record.generation);
          exec[c].start <= SampleNumWidth'(record.start);
          exec_log.push_back(record);
          exec_pending[c].delete(n);
        end else begin
          exec[c] <= '0;
        end
      end

      // Observation beat
      begin
        obs_t o;
        bit   planned;
        planned = 1'b0;
        o.valid = ($urandom % 8) != 0;
        o.chain = $urandom % 4;
        o.port  = $urandom % 4;
        o.over  = ($urandom % 64) == 0;
        for (int l = 0; l < Lanes; l++) o.lanes[l] = {16'($urandom), 16'($urandom)};
        for (int p = plans.size() - 1; p >= 0; p--) begin
          if (!planned && n >= plans[p].first && n <= plans[p].last) begin
            planned = 1'b1;
            o.valid = 1'b1;
            o.chain = plans[p].chain;
            o.port  = plans[p].port;
            o.over  = 1'b0;
            for (int l = 0; l < Lanes; l++) o.lanes[l] = {clean_word(), clean_word()};
            if (n == plans[p].fault_clock) begin
              case (plans[p].fault)
                FaultObsInvalid: o.valid = 1'b0;
                FaultObsOther: o.chain = (plans[p].chain + 1) % 4;
                FaultObsPort: o.port = (plans[p].port + 1) % 4;
                FaultObsOver: o.over = 1'b1;
                FaultFullPos: o.lanes[0][15:0] = 16'h7FFF;
                FaultFullNeg: o.lanes[Lanes-1][31:16] = 16'h8000;
                default: ;
              endcase
            end
          end
        end
        obs_log[n] = o;
        obs_valid <= o.valid;
        obs_tid   <= ChainIdWidth'(o.chain);
        obs_user  <= '{over_range: o.over, port: PortWidth'(o.port)};
        for (int l = 0; l < Lanes; l++) obs_data[32*l+:32] <= o.lanes[l];
      end

      // Engine side: take every head at once
      if (engine_mode && head.valid) begin
        pops.push_back('{n, int'(head.slot), int'(head.rec.chain), int'(head.rec.beam),
                       int'(head.rec.beam_slot), int'(head.rec.generation), int'(head.rec.port)});
        head_ready <= 1'b1;
      end
      if (!engine_mode && head.valid && (!head_seen_q || head.slot != head_seen_slot_q)) begin
        pops.push_back('{n, int'(head.slot), int'(head.rec.chain), int'(head.rec.beam),
                       int'(head.rec.beam_slot), int'(head.rec.generation), int'(head.rec.port)});
      end
      head_seen_q = head.valid;
      head_seen_slot_q = head.slot;
    end

    // Event strobes
    if (running && cap_event.rejected) reject_events.push_back(n);
    if (running && cap_event.complete) complete_events.push_back(n);
    if (running && cap_event.declined) decline_events.push_back(n);
  end

  // Read-port answers, sampled as the clock ends
  always @(posedge clk) begin
    if (running && rd_rsp.valid) responses.push_back('{cycle + 1, rd_rsp.data});
  end

  // Window access
  task automatic win_access(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err, output longint clock);
    @(negedge clk);
    clock = cycle + 1;
    win_req <= '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    @(negedge clk);
    win_req <= '0;
    while (!win_rsp.valid) @(negedge clk);
    rdata = win_rsp.rdata;
    err   = win_rsp.err;
  endtask

  task automatic reg_read(input logic [19:0] addr, output logic [31:0] rdata);
    bit err;
    longint clock;
    win_access(1'b0, addr, '0, rdata, err, clock);
    checks++;
    if (err) fail($sformatf("read of 0x%05h answered an error", addr));
  endtask

  task automatic reg_write(input logic [19:0] addr, input logic [31:0] wdata, output longint clock);
    bit err;
    logic [31:0] rdata;
    win_access(1'b1, addr, wdata, rdata, err, clock);
    checks++;
    if (err) fail($sformatf("write of 0x%05h answered an error", addr));
  endtask

  task automatic expect_error(input bit write, input logic [19:0] addr, string what);
    bit err;
    logic [31:0] rdata;
    longint clock;
    win_access(write, addr, 32'h1, rdata, err, clock);
    checks++;
    if (!err) fail($sformatf("%s (0x%05h) was not refused", what, addr));
  endtask

  // Buffer b is 0 x, 1 u, 2 observation
  function automatic logic [19:0] buf_addr(int slot, int buffer, int index);
    return BufBase + 20'(slot * 32'h20000) + 20'(buffer * 32'h8000) + 20'(4 * index);
  endfunction

  // Engine reads of one slot and buffer, one request a clock while ready allows, tagged with
  // the completion index of the capture they should return (-1 for zero data)
  task automatic engine_read(int slot, bit obs, int words[$], int pop, output longint taken[$]);
    taken.delete();
    foreach (words[k]) begin
      @(negedge clk);
      rd_req <= '{
          valid: 1'b1,
          slot: 1'(slot),
          buffer: obs ? CapBufObs : CapBufTx,
          addr: 11'(words[k])
      };
      do @(posedge clk); while (!rd_ready);
      taken.push_back(cycle + 1);
      engine_reads.push_back('{pop, obs, words[k], cycle + 1, '0});
    end
    @(negedge clk);
    rd_req <= '0;
  endtask

  // Read a set of samples of the capture in a slot, tagged with its completion index
  task automatic read_samples(int slot, int pop, bit full);
    int indices[$];
    if (full) begin
      for (int i = 0; i < Window; i++) indices.push_back(i);
    end else begin
      for (int i = 0; i < 24; i++) indices.push_back(i);
      for (int i = 0; i < 24; i++) indices.push_back(Window - 24 + i);
      for (int i = 0; i < 48; i++) indices.push_back($urandom % Window);
    end
    foreach (indices[k]) begin
      for (int b = 0; b < 3; b++) begin
        logic [31:0] value;
        reg_read(buf_addr(slot, b, indices[k]), value);
        reads.push_back('{pop, b, indices[k], value});
      end
    end
  endtask

  // Read a popped capture and release its slot
  task automatic serve_pop(int pop, bit full, bit release_by_register);
    int slot;
    slot = pops[pop].slot;
    read_samples(slot, pop, full);
    if (release_by_register) begin
      longint clock;
      reg_write(RegRelease, 32'(1 << slot), clock);
      release_log[slot].push_back(clock + 1);
    end else begin
      @(negedge clk);
      engine_release <= Slots'(1 << slot);
      release_log[slot].push_back(cycle + 1);
      @(negedge clk);
      engine_release <= '0;
    end
  endtask

  // Run the streams for a number of clocks, serving every popped capture
  task automatic run_for(longint clocks, bit full_first);
    longint stop;
    stop = cycle + clocks;
    while (cycle < stop) begin
      if (engine_mode && pops_served < pops.size()) begin
        serve_pop(pops_served, full_first && pops_served == 0, 1'b0);
        pops_served++;
      end else begin
        @(negedge clk);
      end
    end
  endtask

  // Model: outcome of one capture from the logs
  function automatic void model_outcome(ref capture_t cap, input longint alloc_clock,
                                        input longint exec_clock);
    longint best;
    int reason;
    longint trigger_port;
    longint dac_port;
    bit triggered;
    int port0;

    best   = Never;
    reason = 0;

    // Watchdog value in force in the clock after the allocation, which loads the slot
    begin
      longint dog;
      dog = 0;
      foreach (watchdog_from[k]) if (watchdog_from[k] <= alloc_clock + 1) dog = watchdog_value[k];
      if (dog != 0) begin
        best   = alloc_clock + 1 + dog;
        reason = ReasonWatchdog;
      end
    end

    // Chain disabled after the allocation clock, which checks the enable itself
    foreach (enable_low_log[cap.chain][p]) begin
      if (p > alloc_clock) begin
        if (p + 1 < best || (p + 1 == best && ReasonRef < reason)) begin
          best   = p + 1;
          reason = ReasonRef;
        end
        break;
      end
    end

    // Next command of the chain starting before the end of the reference window
    foreach (exec_log[e]) begin
      if (exec_log[e].chain == cap.chain && exec_log[e].clock > exec_clock && diff48(
              exec_log[e].start, cap.trigger
          ) < longint'(Window)) begin
        longint d;
        d = exec_log[e].clock + AllocLag;
        if (d < best || (d == best && ReasonNext < reason)) begin
          best   = d;
          reason = ReasonNext;
        end
        break;
      end
    end

    // Reference window from the tap of the trigger beat
    triggered = 1'b0;
    if (tap_log[cap.chain].exists(cap.trigger / Lanes)) begin
      trigger_port = tap_log[cap.chain][cap.trigger/Lanes].clock;
      triggered = trigger_port + TapLag >= alloc_clock + ArmLag;
    end
    if (triggered && trigger_port + TapLag < best) begin
      cap.trigger_clock = trigger_port;
      for (int j = 1; j < WindowBeats; j++) begin
        longint p;
        p = trigger_port + j;
        if (!tap_valid_log[cap.chain].exists(p)) begin
          if (p + TapLag < best || (p + TapLag == best && ReasonRef < reason)) begin
            best   = p + TapLag;
            reason = ReasonRef;
          end
          break;
        end
      end
    end

    // DAC and observation windows from the handshake of the trigger beat
    if (triggered && dac_clock_of[cap.chain].exists(cap.trigger) &&
        dac_clock_of[cap.chain][cap.trigger] + ObsLag < best) begin
      dac_port = dac_clock_of[cap.chain][cap.trigger];
      cap.dac_clock = dac_port;
      for (int j = 1; j < WindowBeats; j++) begin
        longint p;
        p = dac_port + j;
        if (!dac_log[cap.chain].exists(p)) begin
          if (p + ObsLag < best || (p + ObsLag == best && ReasonDac < reason)) begin
            best   = p + ObsLag;
            reason = ReasonDac;
          end
          break;
        end
      end
      port0 = obs_log[dac_port+cap.delay].port;
      cap.port = port0;
      for (int j = 0; j < WindowBeats; j++) begin
        longint p;
        int r;
        obs_t o;
        p = dac_port + cap.delay + j;
        o = obs_log[p];
        r = 0;
        if (!o.valid || o.chain != cap.chain) r = ReasonObs;
        else if (j > 0 && o.port != port0) r = ReasonPort;
        else begin
          bit sat;
          sat = o.over;
          for (int l = 0; l < Lanes; l++) begin
            if (o.lanes[l][15:0] == 16'h7FFF || o.lanes[l][15:0] == 16'h8000 ||
                o.lanes[l][31:16] == 16'h7FFF || o.lanes[l][31:16] == 16'h8000)
              sat = 1'b1;
          end
          if (sat) r = ReasonSat;
        end
        if (r != 0) begin
          if (p + ObsLag < best || (p + ObsLag == best && r < reason)) begin
            best   = p + ObsLag;
            reason = r;
          end
          break;
        end
      end
      begin
        longint d;
        d = dac_port + cap.delay + WindowBeats - 1 + ObsLag + CompleteLag;
        if (d < best) begin
          best   = d;
          reason = OutcomeComplete;
        end
      end
    end
    cap.done = best;
    cap.outcome = reason;
  endfunction

  // Expected word of an engine read from the capture it should return
  function automatic logic [255:0] engine_word(capture_t cap, bit obs, int word);
    logic [255:0] value;
    value = '0;
    if (obs) begin
      for (int j = 0; j < 8; j++) begin
        int i;
        i = 8 * (word % int'(ObsWords)) + j;
        value[32*j+:32] = obs_log[cap.dac_clock+cap.delay+i/Lanes].lanes[i%Lanes];
      end
    end else begin
      for (int j = 0; j < 4; j++) begin
        int i;
        beat_t entry;
        i = 4 * word + j;
        entry = tap_log[cap.chain][cap.trigger/Lanes+i/Lanes];
        value[64*j+:64] = {entry.u[i%Lanes], entry.x[i%Lanes]};
      end
    end
    return value;
  endfunction

  // Model over the whole test, then compare
  task automatic check_test(bit expect_quiet);
    longint free_from[Slots];
    int last_reason[Slots];
    int release_index[Slots];
    capture_t captures[$];
    capture_t done_list[$];
    longint expect_reject[$];
    longint expect_complete[$];
    longint expect_decline[$];
    longint counters[NumCounters];
    longint last_trigger[Slots];
    int state_end[Slots];
    capture_t slot_last[Slots];

    for (int s = 0; s < Slots; s++) begin
      free_from[s] = 0;
      last_reason[s] = 0;
      release_index[s] = 0;
      state_end[s] = 0;
      last_trigger[s] = -1;
    end
    foreach (counters[k]) counters[k] = 0;

    foreach (exec_log[e]) begin
      exec_t x;
      longint alloc_clock;
      int got;
      x = exec_log[e];
      if (!x.capture) continue;
      alloc_clock = x.clock + AllocLag;
      got = -1;
      if (x.beam != 31 && !engine_decline[x.chain][x.beam % NumBeams] &&
          !enable_low_log[x.chain].exists(
              alloc_clock
          )) begin
        for (int s = 0; s < Slots; s++) begin
          if (got < 0 && free_from[s] <= alloc_clock) got = s;
        end
      end
      if (got < 0) begin
        counters[1]++;
        expect_decline.push_back(alloc_clock + 1);
        continue;
      end
      begin
        capture_t cap;
        cap.chain = x.chain;
        cap.slot = got;
        cap.trigger = wrap48(round_up(x.start + longint'(settle[x.chain])));
        cap.delay = int'(delay[x.chain]);
        cap.beam = x.beam;
        cap.beam_slot = x.slot;
        cap.generation = x.generation;
        cap.port = 0;
        cap.trigger_clock = -1;
        cap.dac_clock = -1;
        model_outcome(cap, alloc_clock, x.clock);
        last_trigger[got] = cap.trigger;
        slot_last[got] = cap;
        if (cap.done == Never) begin
          free_from[got] = Never;
          state_end[got] = (cap.trigger_clock >= 0) ? 2 : 1;
        end else if (cap.outcome == OutcomeComplete) begin
          counters[0]++;
          expect_complete.push_back(cap.done + 1);
          done_list.push_back(cap);
          free_from[got] = Never;
          state_end[got] = 3;
          while (release_index[got] < release_log[got].size()) begin
            longint r;
            r = release_log[got][release_index[got]];
            release_index[got]++;
            if (r >= cap.done + 1) begin
              free_from[got] = r;
              state_end[got] = 0;
              break;
            end
          end
        end else begin
          counters[1+cap.outcome]++;
          expect_reject.push_back(cap.done + 1);
          last_reason[got] = cap.outcome;
          free_from[got]   = (cap.outcome == ReasonNext) ? cap.done : cap.done + 1;
          state_end[got]   = 0;
        end
        captures.push_back(cap);
      end
    end

    // Completions in order, with their records and buffers
    for (int i = 1; i < done_list.size(); i++) begin
      for (int j = i; j > 0; j--) begin
        if (done_list[j].done * 4 + done_list[j].slot <
            done_list[j-1].done * 4 + done_list[j-1].slot) begin
          capture_t swap;
          swap = done_list[j];
          done_list[j] = done_list[j-1];
          done_list[j-1] = swap;
        end
      end
    end
    expect_eq(pops.size(), done_list.size(), "completed captures seen at the queue head");
    foreach (pops[k]) begin
      if (k >= done_list.size()) break;
      expect_eq(pops[k].slot, done_list[k].slot, $sformatf("capture %0d slot", k));
      expect_eq(pops[k].chain, done_list[k].chain, $sformatf("capture %0d chain", k));
      expect_eq(pops[k].beam, done_list[k].beam, $sformatf("capture %0d beam", k));
      expect_eq(pops[k].beam_slot, done_list[k].beam_slot, $sformatf("capture %0d beam slot", k));
      expect_eq(pops[k].generation, done_list[k].generation, $sformatf("capture %0d generation", k
                ));
      expect_eq(pops[k].port, done_list[k].port, $sformatf("capture %0d port", k));
      if (engine_mode) begin
        longint first;
        first = done_list[k].done + 1;
        if (k > 0 && pops[k-1].clock + 1 > first) first = pops[k-1].clock + 1;
        expect_eq(pops[k].clock, first, $sformatf("capture %0d head clock", k));
      end
    end
    foreach (reads[k]) begin
      capture_t cap;
      logic [31:0] expected;
      int i;
      beat_t entry;
      if (reads[k].pop >= done_list.size()) continue;
      cap = done_list[reads[k].pop];
      i   = reads[k].index;
      entry = tap_log[cap.chain][cap.trigger/Lanes+i/Lanes];
      case (reads[k].buffer)
        0: expected = entry.x[i%Lanes];
        1: expected = entry.u[i%Lanes];
        default: expected = obs_log[cap.dac_clock+cap.delay+i/Lanes].lanes[i%Lanes];
      endcase
      expect_eq(reads[k].value, expected, $sformatf(
                "capture %0d buffer %0d sample %0d", reads[k].pop, reads[k].buffer, i));
    end

    // Engine reads, answered ReadLatency clocks after they were taken and in order
    expect_eq(responses.size(), engine_reads.size(), "read-port answers");
    foreach (engine_reads[k]) begin
      logic [255:0] expected;
      if (k >= responses.size()) break;
      expect_eq(responses[k].clock, engine_reads[k].taken + ReadLatency, $sformatf(
                "read-port answer %0d clock", k));
      expected = '0;
      if (engine_reads[k].pop >= 0 && engine_reads[k].pop < done_list.size()) begin
        expected = engine_word(done_list[engine_reads[k].pop], engine_reads[k].obs,
                               engine_reads[k].word);
      end
      checks++;
      if (responses[k].data !== expected) begin
        fail($sformatf("read-port answer %0d (capture %0d, %s word %0d): %h against %h", k,
                       engine_reads[k].pop, engine_reads[k].obs ? "observation" : "transmit",
                       engine_reads[k].word, responses[k].data, expected));
      end
    end

    // Event strobes, one a clock however many events that clock decides
    expect_reject   = expect_reject.unique();
    expect_complete = expect_complete.unique();
    expect_reject.sort();
    expect_complete.sort();
    expect_eq(reject_events.size(), expect_reject.size(), "rejected strobes");
    expect_eq(decline_events.size(), expect_decline.size(), "declined strobes");
    expect_eq(complete_events.size(), expect_complete.size(), "complete strobes");
    foreach (reject_events[k]) begin
      if (k < expect_reject.size()) expect_eq(reject_events[k], expect_reject[k], "reject clock");
    end
    foreach (decline_events[k]) begin
      if (k < expect_decline.size()) begin
        expect_eq(decline_events[k], expect_decline[k], "decline clock");
      end
    end
    foreach (complete_events[k]) begin
      if (k < expect_complete.size()) begin
        expect_eq(complete_events[k], expect_complete[k], "complete clock");
      end
    end

    // Registers
    for (int n = 0; n < NumCounters; n++) begin
      logic [31:0] value;
      reg_read(RegCounters + 20'(4 * n), value);
      expect_eq(value, counters[n], $sformatf("counter at 0x%03h", 12'h040 + 4 * n));
    end
    for (int s = 0; s < Slots; s++) begin
      logic [31:0] value;
      reg_read(RegSlot + 20'(16 * s), value);
      expect_eq(value[1:0], state_end[s], $sformatf("slot %0d state", s));
      expect_eq(value[6:4], last_reason[s], $sformatf("slot %0d last reason", s));
      expect_eq(value[9], engine_busy[s], $sformatf("slot %0d busy bit", s));
      if (last_trigger[s] >= 0) begin
        logic [31:0] low;
        logic [31:0] high;
        reg_read(RegSlot + 20'(16 * s + 8), low);
        reg_read(RegSlot + 20'(16 * s + 12), high);
        expect_eq({high[15:0], low}, last_trigger[s], $sformatf("slot %0d trigger", s));
        reg_read(RegSlot + 20'(16 * s + 4), value);
        expect_eq(value[1:0], slot_last[s].chain, $sformatf("slot %0d record chain", s));
        expect_eq(value[8:4], slot_last[s].beam, $sformatf("slot %0d record beam", s));
        expect_eq(value[16:12], slot_last[s].beam_slot, $sformatf("slot %0d record slot", s));
        expect_eq(value[31:24], slot_last[s].generation, $sformatf("slot %0d record gen", s));
      end
    end
    if (expect_quiet) begin
      logic [31:0] value;
      reg_read(RegQueue, value);
      expect_eq(value[4], 0, "queue empty at the end");
    end
    $display(
        "[%s] %0d requests, %0d completed, %0d declined, rejects %0d/%0d/%0d/%0d/%0d/%0d/%0d",
        test_name, captures.size() + counters[1], counters[0], counters[1], counters[2],
        counters[3], counters[4], counters[5], counters[6], counters[7], counters[8]);
  endtask

  // A watchdog write is used by allocations from the clock after its request
  task automatic set_watchdog(longint dog);
    longint clock;
    reg_write(RegWatchdog, 32'(dog), clock);
    watchdog_from.push_back(clock + 1);
    watchdog_value.push_back(dog);
  endtask

  // Test setup
  task automatic start_test(string name, int settle_base, int delay_base, longint dog);
    test_name = name;
    running = 1'b0;
    rst_n = 1'b0;
    win_req = '0;
    rd_req = '0;
    engine_release = '0;
    engine_busy = '0;
    engine_decline = '0;
    engine_mode = 1'b1;
    chain_enable = '1;
    for (int c = 0; c < NumChains; c++) begin
      settle[c] = 16'(settle_base * (c + 1) + c);
      delay[c] = 16'(delay_base * (c + 1) + c);
      next_number[c] = 100 * c;
      commands[c].delete();
      armed[c].delete();
      exec_pending[c].delete();
      bubble_at[c].delete();
      disable_at[c].delete();
      dac_stall_at[c].delete();
      tap_sched[c].delete();
      fifo[c].delete();
      input_log[c].delete();
      tap_log[c].delete();
      tap_valid_log[c].delete();
      dac_log[c].delete();
      dac_clock_of[c].delete();
      enable_low_log[c].delete();
    end
    plans.delete();
    watchdog_from.delete();
    watchdog_value.delete();
    obs_log.delete();
    exec_log.delete();
    for (int s = 0; s < Slots; s++) release_log[s].delete();
    pops.delete();
    pops_served = 0;
    reads.delete();
    engine_reads.delete();
    responses.delete();
    reject_events.delete();
    complete_events.delete();
    decline_events.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    set_watchdog(dog);
    running = 1'b1;
  endtask

  function automatic command_t cmd(longint start, bit capture, int beam, int port = 0,
                                   fault_e fault = FaultNone, int fault_at = 0);
    command_t c;
    c.start = start;
    c.capture = capture;
    c.beam = beam;
    c.slot = (beam * 3 + 1) % 18;
    c.generation = (beam * 7 + int'(start % 200)) % 256;
    c.port = port;
    c.fault = fault;
    c.fault_at = fault_at;
    c.input_seen = 1'b0;
    return c;
  endfunction

  // Commands are kept in start order, as the switcher executes them
  task automatic push_cmd(int c, command_t command);
    int at;
    at = commands[c].size();
    for (int k = 0; k < commands[c].size(); k++) begin
      if (commands[c][k].start > command.start) begin
        at = k;
        break;
      end
    end
    commands[c].insert(at, command);
  endtask

  // Beat number of chain c some clocks from now at the actuator input, at full rate
  function automatic longint ahead(int c, int clocks);
    return next_number[c] + longint'(clocks) * Lanes;
  endfunction

  // Lane-0 number that a full-rate chain puts into the actuator in a clock, from a beat already
  // presented
  function automatic longint number_at(int c, longint clock);
    longint beat;
    beat = next_number[c] / Lanes - 1;
    return (beat + clock - input_log[c][beat]) * Lanes;
  endfunction

  // Clean captures at several settling offsets and delays
  task automatic test_clean(int settle_base, int delay_base);
    start_test($sformatf("clean_s%0d_d%0d", settle_base, delay_base), settle_base, delay_base, 0);
    for (int k = 0; k < 6; k++) begin
      int c;
      longint start;
      c = k % NumChains;
      start = ahead(c, 40) + (k % 2);
      push_cmd(c, cmd(start, 1'b1, k % NumBeams, k % 4));
      push_cmd(
          c, cmd(
          round_up(start + longint'(settle[c])) + Window + 2 * (k % 3), 1'b0, (k + 1) % NumBeams));
      run_for(WindowBeats + 1600 + int'(delay[c]) + int'(settle[c]) / Lanes, k == 0);
    end
    run_for(3000, 1'b0);
    check_test(1'b1);
  endtask

  // Each reject reason alone, each followed by a clean capture
  task automatic test_rejects();
    fault_e faults[$];
    int offsets[$];
    start_test("rejects", 20, 3, 0);
    faults = '{
        FaultRefBubble,
        FaultObsInvalid,
        FaultObsOther,
        FaultObsPort,
        FaultObsOver,
        FaultFullPos,
        FaultFullNeg,
        FaultDisable,
        FaultDacStall,
        FaultNone
    };
    offsets = '{1000, 50, 2000, 3000, 10, 4000, WindowBeats - 1, 700, 1500, 0};
    foreach (faults[k]) begin
      int c;
      longint start;
      c = k % NumChains;
      start = ahead(c, 30);
      push_cmd(c, cmd(start, 1'b1, 2, 1, faults[k], offsets[k]));
      push_cmd(c, cmd(round_up(start + longint'(settle[c])) + Window + 4, 1'b0, 3));
      run_for(WindowBeats + 300, 1'b0);
    end

    // Next command inside the window, then one on the first sample after it
    push_cmd(0, cmd(ahead(0, 30), 1'b1, 4, 2));
    push_cmd(0, cmd(ahead(0, 30) + 20 + 5000, 1'b0, 5));
    run_for(WindowBeats + 300, 1'b0);
    push_cmd(0, cmd(ahead(0, 30), 1'b1, 6, 2));
    push_cmd(0, cmd(round_up(ahead(0, 30) + 20) + Window, 1'b1, 7, 3));
    run_for(2 * WindowBeats + 600, 1'b0);
    push_cmd(0, cmd(ahead(0, 30), 1'b1, 4, 2));
    push_cmd(0, cmd(round_up(ahead(0, 30) + 20) + Window - 1, 1'b0, 31));
    run_for(WindowBeats + 300, 1'b0);
    run_for(2000, 1'b0);
    check_test(1'b1);

    // Watchdog
    start_test("watchdog", 20, 3, 2000);
    push_cmd(0, cmd(ahead(0, 30), 1'b1, 1, 0));
    run_for(WindowBeats + 300, 1'b0);
    set_watchdog(0);
    push_cmd(0, cmd(ahead(0, 30), 1'b1, 2, 0));
    run_for(WindowBeats + 1000, 1'b0);
    check_test(1'b1);
  endtask

  // DAC stalls. A stall before the trigger beat leaves beats in the FIFO, so the handshake of
  // the trigger comes later than the tap would suggest and the observation window follows it.
  // A stall inside the DAC window rejects the capture with code 7, up to its last clock.
  task automatic test_dac_stall();
    int cases[$];
    start_test("dac_stall", 20, 7, 0);
    for (int k = 0; k < 2; k++) begin
      longint start;
      start = ahead(0, 30);
      push_cmd(0, cmd(start, 1'b1, 1 + k, 1, FaultDacEarly, 0));
      push_cmd(0, cmd(round_up(start + longint'(settle[0])) + Window, 1'b0, 3));
      run_for(WindowBeats + 600, 1'b1);
    end
    begin
      capture_t cap;
      longint trigger;
      trigger = round_up(exec_log[0].start + longint'(settle[0]));
      expect_eq(dac_clock_of[0].exists(trigger), 1, "trigger beat taken by the DAC");
      checks++;
      if (dac_clock_of[0][trigger] - tap_log[0][trigger/Lanes].clock <= longint'(DacAfterTap + 20))
      begin
        fail("the early stall did not move the handshake of the trigger beat");
      end
    end

    // Inside the window: at 1000 clocks, on its last clock, and just after it
    cases = '{1000, WindowBeats - 1, WindowBeats};
    foreach (cases[k]) begin
      longint start;
      start = ahead(0, 30);
      push_cmd(0, cmd(start, 1'b1, 4 + k, 2, FaultDacStall, cases[k]));
      push_cmd(0, cmd(round_up(start + longint'(settle[0])) + Window + 8, 1'b0, 3));
      run_for(WindowBeats + 600, 1'b0);
    end
    run_for(1000, 1'b0);
    check_test(1'b1);
  endtask

  // Both slots busy, firmware release, same-clock reuse and readout rules
  task automatic test_busy();
    logic [31:0] value;
    longint clock;
    start_test("busy", 10, 2, 0);
    engine_mode = 1'b0;

    // Two completed captures hold both slots
    push_cmd(0, cmd(ahead(0, 30), 1'b1, 1, 1));
    push_cmd(0, cmd(ahead(0, 30) + 8300, 1'b1, 2, 2));
    run_for(WindowBeats / 2, 1'b0);
    expect_error(1'b0, buf_addr(0, 0, 5), "read of a filling slot");
    expect_error(1'b0, buf_addr(0, 2, 5), "read of a filling observation buffer");
    run_for(WindowBeats * 2 + 500, 1'b0);

    // Third request declined, TX off with the flag declined, engine decline
    push_cmd(0, cmd(ahead(0, 30), 1'b1, 3, 0));
    push_cmd(0, cmd(ahead(0, 30) + 100, 1'b1, 31, 0));
    run_for(400, 1'b0);

    // Firmware reads and releases slot 0, which fills again while slot 1 is read. The second
    // request starts inside the first one's window, so it takes the slot back on the same clock.
    reg_read(RegSlot, value);
    expect_eq(value[1:0], 3, "slot 0 complete before release");
    read_samples(0, 0, 1'b0);
    reg_write(RegRelease, 32'h1, clock);
    release_log[0].push_back(clock + 1);
    push_cmd(0, cmd(ahead(0, 30), 1'b1, 4, 3));
    push_cmd(0, cmd(ahead(0, 30) + 5000, 1'b1, 5, 1));
    run_for(200, 1'b0);
    read_samples(1, 1, 1'b0);
    run_for(WindowBeats * 2 + 600, 1'b0);

    // Window errors
    expect_error(1'b1, buf_addr(1, 0, 0), "write to a buffer");
    expect_error(1'b0, buf_addr(1, 3, 0), "read of the hole after the observation buffer");
    expect_error(1'b1, RegQueue, "write to a read-only register");
    expect_error(1'b0, RegBase + 20'h3F0, "read of an unmapped offset");
    expect_error(1'b0, RegBase + 20'h001, "unaligned read");

    // Release in queue order, so every capture is seen at the head once
    reg_write(RegRelease, 32'h2, clock);
    release_log[1].push_back(clock + 1);
    run_for(20, 1'b0);
    reg_write(RegRelease, 32'h1, clock);
    release_log[0].push_back(clock + 1);
    run_for(20, 1'b0);
    check_test(1'b1);

    // Engine decline input
    start_test("engine_decline", 10, 2, 0);
    engine_decline[0][6] = 1'b1;
    push_cmd(0, cmd(ahead(0, 30), 1'b1, 6, 0));
    push_cmd(0, cmd(ahead(0, 30) + 200, 1'b1, 7, 0));
    run_for(WindowBeats + 600, 1'b0);
    check_test(1'b1);
  endtask

  // Read port of the adaptation engine on both buffers of both slots, a window read on the
  // request's clock, a read of an IDLE slot, and a firmware release of a busy slot
  task automatic test_read_port();
    logic [31:0] value;
    longint clock;
    longint taken[$];
    int words[$];
    start_test("read_port", 10, 5, 0);
    engine_mode = 1'b0;

    // An IDLE slot answers zero
    words = '{0, 5, 2047};
    engine_read(1, 1'b0, words, -1, taken);
    words = '{3};
    engine_read(0, 1'b1, words, -1, taken);

    push_cmd(0, cmd(ahead(0, 30), 1'b1, 1, 1));
    push_cmd(0, cmd(ahead(0, 30) + 8300, 1'b1, 2, 2));
    run_for(WindowBeats * 2 + 1400, 1'b0);
    for (int s = 0; s < 2; s++) begin
      reg_read(RegSlot + 20'(16 * s), value);
      expect_eq(value[1:0], 3, $sformatf("slot %0d holds capture %0d", s, s));
    end

    // Streams of words from both buffers of both slots
    for (int s = 0; s < 2; s++) begin
      words.delete();
      for (int w = 0; w < 6; w++) words.push_back(w);
      for (int w = 0; w < 6; w++) words.push_back(int'(TxWords) - 6 + w);
      for (int w = 0; w < 8; w++) words.push_back($urandom % TxWords);
      engine_read(s, 1'b0, words, s, taken);
      for (int k = 1; k < taken.size(); k++) begin
        expect_eq(taken[k], taken[k-1] + 1, "back-to-back read-port requests");
      end
      words.delete();
      for (int w = 0; w < 4; w++) words.push_back(w);
      for (int w = 0; w < 4; w++) words.push_back(int'(ObsWords) - 4 + w);
      for (int w = 0; w < 8; w++) words.push_back($urandom % ObsWords);
      engine_read(s, 1'b1, words, s, taken);
    end

    // A window read of either slot on the clock of an engine request wins it
    for (int k = 0; k < 4; k++) begin
      longint window_clock;
      bit err;
      int slot;
      slot = k % 2;
      words = '{k + 1};
      fork
        win_access(1'b0, buf_addr(slot, k / 2 + 1, 40 + k), '0, value, err, window_clock);
        engine_read(1 - slot, k[1], words, 1 - slot, taken);
      join
      reads.push_back('{slot, k / 2 + 1, 40 + k, value});
      expect_eq(err, 0, "window read beside an engine request");
      expect_eq(taken[0], window_clock + 1, "engine request taken after the window read");
    end

    // Firmware release of a busy slot is ignored, the engine's own release is not
    engine_busy = 2'b01;
    reg_write(RegRelease, 32'h1, clock);
    run_for(10, 1'b0);
    reg_read(RegSlot, value);
    expect_eq(value[1:0], 3, "busy slot still complete after a firmware release");
    expect_eq(value[9], 1, "busy bit of slot 0");
    expect_eq(value[8], 1, "busy slot keeps its place in the queue");
    @(negedge clk);
    engine_release <= 2'b01;
    release_log[0].push_back(cycle + 1);
    @(negedge clk);
    engine_release <= '0;
    engine_busy = '0;
    run_for(10, 1'b0);
    words = '{7};
    engine_read(0, 1'b0, words, -1, taken);
    reg_write(RegRelease, 32'h2, clock);
    release_log[1].push_back(clock + 1);
    run_for(20, 1'b0);
    check_test(1'b1);
  endtask

  // A slot is loaded one clock after its allocation is decided. A buffer read of the decision
  // clock is served and one of the loading clock is refused.
  task automatic test_load_read();
    start_test("load_read", 10, 2, 0);
    for (int k = 0; k < 2; k++) begin
      int seen;
      longint target;
      longint clock;
      logic [31:0] rdata;
      bit err;
      seen = exec_log.size();
      push_cmd(0, cmd(ahead(0, 30), 1'b1, 1 + k, 0));
      while (exec_log.size() == seen) @(negedge clk);
      target = exec_log[seen].clock + AllocLag + k;
      while (cycle + 2 < target) @(negedge clk);
      win_access(1'b0, buf_addr(0, 0, 3), '0, rdata, err, clock);
      expect_eq(clock, target, "read request clock");
      expect_eq(err, k,
                k == 0 ? "error of a read in the allocation clock" :
                "error of a read in the loading clock");
      run_for(WindowBeats + 600, 1'b0);
    end
    check_test(1'b1);
  endtask

  // A slot rejected for a missing observation beat is free one clock after the rejection, so a
  // request decided on the rejecting clock is declined and one a clock later takes the slot.
  // Chain 2 holds the other slot ARMED all along with its long settling time.
  task automatic test_reject_reuse();
    longint decide;
    int seen;
    start_test("reject_reuse", 4, 2, 0);
    settle[2] = 16'd40000;
    push_cmd(2, cmd(ahead(2, 20), 1'b1, 3, 1));
    run_for(10, 1'b0);
    push_cmd(0, cmd(ahead(0, 30), 1'b1, 1, 2, FaultObsInvalid, 400));
    while (plans.size() < 1) @(negedge clk);
    decide = plans[0].fault_clock + ObsLag;

    // Starts at the actuator input AllocLag + ExecLag clocks before the decision
    while (cycle + 1 < decide - AllocLag - ExecLag - 30) @(negedge clk);
    seen = exec_log.size();
    push_cmd(1, cmd(number_at(1, decide - AllocLag - ExecLag), 1'b1, 4, 0));
    push_cmd(3, cmd(number_at(3, decide + 1 - AllocLag - ExecLag), 1'b1, 5, 0));
    run_for(40, 1'b0);
    expect_eq(exec_log.size(), seen + 2, "records of the two requests");
    foreach (exec_log[e]) begin
      if (e >= seen) begin
        expect_eq(exec_log[e].clock + AllocLag, decide + (exec_log[e].chain == 3), $sformatf(
                  "decision clock of the chain %0d request", exec_log[e].chain));
      end
    end
    run_for(WindowBeats + 1000, 1'b0);
    check_test(1'b1);
  endtask

  // Two chains with overlapping reference windows and consecutive observation windows
  task automatic test_overlap();
    start_test("overlap", 0, 0, 0);
    delay[0]  = 16'd0;
    delay[1]  = 16'(WindowBeats + 700);
    settle[0] = 16'd0;
    settle[1] = 16'd0;
    push_cmd(0, cmd(ahead(0, 30), 1'b1, 1, 1));
    push_cmd(1, cmd(ahead(1, 530), 1'b1, 2, 3));
    run_for(2 * WindowBeats + 2000, 1'b1);
    check_test(1'b1);
  endtask

  // Two captures of one chain filling at once, both rejected on one clock by a chain disable
  task automatic test_double_reject();
    longint start;
    start_test("double_reject", 10, 2000, 0);
    start = ahead(0, 30);
    push_cmd(0, cmd(start, 1'b1, 1, 1));
    push_cmd(0, cmd(start + 8300, 1'b1, 2, 2, FaultDisable, 100));
    run_for(2 * WindowBeats + 6000, 1'b0);
    check_test(1'b1);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    running = 1'b0;
    cycle = 0;
    rst_n = 1'b0;
    win_req = '0;
    rd_req = '0;
    engine_release = '0;
    engine_busy = '0;
    engine_decline = '0;
    chain_enable = '0;
    settle = '0;
    delay = '0;

    if ($test$plusargs("double_reject")) begin
      test_double_reject();
      $display("%0d checks, %0d errors", checks, errors);
      if (errors != 0) $fatal(1, "tb_capture failed with %0d errors", errors);
      $finish;
    end
    test_clean(0, 0);
    test_clean(1, 1);
    test_clean(37, 300);
    test_clean(1000, 7);
    test_rejects();
    test_dac_stall();
    test_busy();
    test_read_port();
    test_load_read();
    if (NumChains > 1) test_overlap();
    if (NumChains > 3) test_reject_reuse();

    $display("%0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_capture failed with %0d errors", errors);
    $display("PASS tb_capture");
    $finish;
  end

  initial begin
    #40_000_000;
    $fatal(1, "tb_capture timed out");
  end

endmodule
