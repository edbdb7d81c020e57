// Top-level testbench classes: stream drivers, DAC scoreboard and the case script player
// The package holds every class, so its file is named after the package
/* verilator lint_off DECLFILENAME */
package lbg_tb_pkg;
  import lbg_pkg::*;

  localparam int unsigned DacWidth = IqWidth * Lanes;
  localparam int unsigned ItemWidth = 64;
  localparam int unsigned MaxReports = 8;
  localparam int unsigned EndSettleClocks = 200;
  localparam int unsigned PollInterval = 16;

  // Clocks from an accepted input beat to its first beat at the actuator input
  localparam int unsigned ActuatorInputLatency = 89;

  // 491.52 MHz clock in picoseconds
  localparam int unsigned ClockHalfPeriod = 1017;
  localparam int unsigned ClockQuarter = 508;

  // Every driver changes its pins on the falling edge and samples the
  // handshake one picosecond later, so the decision is settled well before
  // the rising edge that completes a transfer.
  localparam int unsigned SettleDelay = 1;

  // The adaptation engine's window and CHAIN_ENABLE, where a timed write checks its landing
  localparam logic [19:0] AdaptRangeFirst = 20'h08000;
  localparam logic [19:0] AdaptRangeLast = 20'h0BFFF;
  localparam logic [19:0] ChainEnableAddr = 20'h00010;
  // Registers ignore the byte address bits
  localparam int unsigned ByteAddrWidth = $clog2(ApbDataWidth / 8);

  typedef virtual lbg_tb_if tb_vif_t;
  typedef logic [ItemWidth-1:0] item_t;
  typedef logic [DacWidth-1:0] dac_beat_t;

  typedef struct packed {
    logic                    valid;
    logic [ChainIdWidth-1:0] tid;
    lbg_obs_user_t           user;
    logic [DacWidth-1:0]     data;
  } obs_beat_t;

  typedef struct packed {
    logic [63:0] clock;
    obs_beat_t   beat;
  } obs_timed_t;

  typedef enum int unsigned {
    FaultMissing,
    FaultOtherTid,
    FaultPortChange,
    FaultOverRange,
    FaultFullScale,
    FaultStall,
    FaultResume
  } obs_fault_e;

  // Test status shared by every class
  class lbg_tb_log;
    static int unsigned errors = 0;
    static string first_error = "";
    static bit finished = 1'b0;
    static bit verbose = 1'b0;

    static function void error(string message);
      if (errors == 0) first_error = message;
      errors++;
      $display("[%0t] ERROR %s", $time, message);
    endfunction

    static function void info(string message);
      $display("[%0t] %s", $time, message);
    endfunction

    // A failing run ends through $fatal, so the exit code is nonzero too
    static function void finish(string reason);
      if (finished) return;
      finished = 1'b1;
      if (reason == "" && errors == 0) begin
        $display("PASS");
        $finish;
      end else begin
        if (reason == "") reason = first_error;
        $display("FAIL %s", reason);
        $fatal(1, "test failed");
      end
    endfunction
  endclass

  // Hex files, one item per line
  function automatic bit read_items(string file_name, ref item_t items[$]);
    int fd;
    string line;
    item_t value;
    items.delete();
    fd = $fopen(file_name, "r");
    if (fd == 0) begin
      lbg_tb_log::error($sformatf("cannot open %s", file_name));
      return 1'b0;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "%h", value) == 1) items.push_back(value);
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  function automatic bit read_obs(string file_name, ref obs_beat_t beats[$]);
    int fd;
    string line;
    logic [ItemWidth-1:0] valid;
    logic [ItemWidth-1:0] tid;
    logic [ItemWidth-1:0] user;
    logic [ItemWidth-1:0] data;
    obs_beat_t beat;
    localparam int unsigned UserLimit = 1 << $bits(lbg_obs_user_t);
    localparam logic [ItemWidth-1:0] DataMask = ItemWidth'({DacWidth{1'b1}});
    beats.delete();
    fd = $fopen(file_name, "r");
    if (fd == 0) begin
      lbg_tb_log::error($sformatf("cannot open %s", file_name));
      return 1'b0;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "%h %h %h %h", valid, tid, user, data) == 4) begin
        beat.valid = valid != 0;
        beat.tid   = ChainIdWidth'(tid);
        beat.user  = $bits(lbg_obs_user_t)'(user);
        beat.data  = DacWidth'(data);
        if (valid > 1 || tid >= ItemWidth'(NumChains) || user >= ItemWidth'(UserLimit)
            || (data & ~DataMask) != 0)
          lbg_tb_log::error($sformatf("%s: bad line %s", file_name, line));
        beats.push_back(beat);
      end
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // Played observation data, one tap beat a line; a line starting with '-'
  // sends no beat for its tap beat
  function automatic bit read_play(string file_name, ref item_t data[$], ref bit present[$]);
    int fd;
    string line;
    item_t value;
    data.delete();
    present.delete();
    fd = $fopen(file_name, "r");
    if (fd == 0) begin
      lbg_tb_log::error($sformatf("cannot open %s", file_name));
      return 1'b0;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() > 0 && line[0] == "-") begin
        data.push_back('0);
        present.push_back(1'b0);
      end else if ($sscanf(line, "%h", value) == 1) begin
        data.push_back(value);
        present.push_back(1'b1);
      end
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // Percent draw for gaps and backpressure
  function automatic bit chance(int unsigned percent);
    if (percent == 0) return 1'b0;
    return $urandom_range(99) < percent;
  endfunction

  // APB4 master
  class lbg_apb_master;
    tb_vif_t vif;
    int unsigned timeout;
    semaphore lock;

    function new(tb_vif_t vif_handle, int unsigned op_timeout);
      vif = vif_handle;
      timeout = op_timeout;
      lock = new(1);
    endfunction

    function void idle();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    // Setup and access phase of a transfer, left open for clocks more clocks
    // of the access phase, so that a reset can land inside it
    task start(input bit write, input logic [ApbAddrWidth-1:0] addr,
               input logic [ApbDataWidth-1:0] wdata, input int unsigned clocks);
      @(negedge vif.clk);
      vif.paddr = addr;
      vif.pwrite = write;
      vif.pwdata = write ? wdata : '0;
      vif.pstrb = write ? 4'hF : '0;
      vif.pprot = '0;
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      @(negedge vif.clk);
      vif.penable = 1'b1;
      repeat (clocks) @(negedge vif.clk);
    endtask

    // One transfer with an idle clock after it; stuck is set when pready
    // never came within the operation limit
    task transfer(input bit write, input logic [ApbAddrWidth-1:0] addr,
                  input logic [ApbDataWidth-1:0] wdata, input logic [3:0] strb,
                  output logic [ApbDataWidth-1:0] rdata, output logic err, output bit stuck);
      int unsigned waited;

      // Firmware threads share the port, one transfer at a time
      lock.get(1);

      // Setup phase
      @(negedge vif.clk);
      vif.paddr = addr;
      vif.pwrite = write;
      vif.pwdata = write ? wdata : '0;
      vif.pstrb = write ? strb : '0;
      vif.pprot = '0;
      vif.psel = 1'b1;
      vif.penable = 1'b0;

      // Access phase until pready
      @(negedge vif.clk);
      vif.penable = 1'b1;
      waited = 0;
      stuck = 1'b0;
      forever begin
        #(SettleDelay);
        if (vif.pready === 1'b1) break;
        waited++;
        if (waited > timeout) begin
          stuck = 1'b1;
          break;
        end
        @(negedge vif.clk);
      end
      rdata = vif.prdata;
      err   = vif.pslverr;
      if (lbg_tb_log::verbose)
        lbg_tb_log::info($sformatf(
                         "APB %s %h data %h strobe %h pslverr %b",
                         write ? "write" : "read",
                         addr,
                         write ? wdata : rdata,
                         strb,
                         err
                         ));

      @(negedge vif.clk);
      idle();
      lock.put(1);
    endtask
  endclass

  // Holds a stream for a number of clocks at given beats, each counted from the stream's last
  // mark: the source offers the beat that late, the sink refuses it for that long
  class lbg_beat_hold;
    longint unsigned beat_q[$];
    int unsigned clocks_q[$];

    function void add(longint unsigned beat, int unsigned clocks);
      beat_q.push_back(beat);
      clocks_q.push_back(clocks);
    endfunction

    // Counts one held clock when beat COUNT is due for a hold
    function bit due(longint unsigned count);
      foreach (beat_q[k]) begin
        if (beat_q[k] == count && clocks_q[k] > 0) begin
          clocks_q[k]--;
          if (clocks_q[k] == 0) begin
            beat_q.delete(k);
            clocks_q.delete(k);
          end
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void clear();
      beat_q.delete();
      clocks_q.delete();
    endfunction
  endclass

  // Stream source for s_axis_tx (32-bit items, random gaps) or s_axis_beam
  class lbg_axis_source;
    tb_vif_t vif;
    int unsigned chain;
    bit is_beam;
    int unsigned gap_percent;
    item_t items[$];
    item_t current;
    bit holding;
    bit fired;
    longint unsigned sent;
    longint unsigned sent_base;
    lbg_beat_hold gaps = new();

    function new(tb_vif_t vif_handle, int unsigned chain_index, bit beam_stream);
      vif = vif_handle;
      chain = chain_index;
      is_beam = beam_stream;
      gap_percent = 0;
      holding = 1'b0;
      fired = 1'b0;
      sent = 0;
      sent_base = 0;
      current = '0;
    endfunction

    function void drive();
      if (is_beam) begin
        vif.s_axis_beam_tvalid[chain] = holding;
        vif.s_axis_beam_tdata[chain]  = current[$bits(lbg_beam_cmd_t)-1:0];
      end else begin
        vif.s_axis_tx_tvalid[chain] = holding;
        vif.s_axis_tx_tdata[chain]  = current[IqWidth-1:0];
      end
    endfunction

    function bit ready();
      return is_beam ? vif.s_axis_beam_tready[chain] : vif.s_axis_tx_tready[chain];
    endfunction

    function void load(ref item_t more[$]);
      foreach (more[i]) items.push_back(more[i]);
    endfunction

    function void mark();
      sent_base = sent;
    endfunction

    function longint unsigned accepted();
      return sent - sent_base;
    endfunction

    function void push(item_t item);
      items.push_back(item);
    endfunction

    // Offers beat BEAT (counted from the last mark) CLOCKS clocks later than it would
    function void add_gap(longint unsigned beat, int unsigned clocks);
      gaps.add(beat, clocks);
    endfunction

    function void flush();
      items.delete();
      gaps.clear();
      holding = 1'b0;
      fired   = 1'b0;
      current = '0;
      drive();
    endfunction

    function bit idle();
      return items.size() == 0 && !holding;
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        if (holding && fired) begin
          holding = 1'b0;
          sent++;
          if (lbg_tb_log::verbose && is_beam)
            lbg_tb_log::info($sformatf("chain %0d beam command %h accepted", chain, current));
        end

        // A gap is only taken between beats, never under a held beat
        if (!holding && items.size() > 0 && vif.rst_n === 1'b1 && !gaps.due(accepted())) begin
          if (is_beam || !chance(gap_percent)) begin
            current = items.pop_front();
            holding = 1'b1;
          end
        end
        drive();

        #(SettleDelay);
        fired = holding && ready() === 1'b1;
      end
    endtask
  endclass

  // Fault applied to one observation beat
  function automatic obs_beat_t faulted(obs_fault_e kind, int unsigned chain,
                                        logic [PortWidth-1:0] port, obs_beat_t beat);
    case (kind)
      FaultMissing: beat.valid = 1'b0;
      FaultOtherTid: beat.tid = ChainIdWidth'(chain ^ 1);
      FaultPortChange: beat.user.port = port ^ PortWidth'(1);
      FaultOverRange: beat.user.over_range = 1'b1;
      FaultFullScale: beat.data[DacWidth-1-:SampleWidth] = {1'b1, {(SampleWidth - 1) {1'b0}}};
      default: ;
    endcase
    return beat;
  endfunction

  // Observation beats of one chain played against that chain's DAC handshakes
  class lbg_obs_play;
    int unsigned chain;
    int unsigned delay;
    logic [PortWidth-1:0] port;
    item_t data[$];
    bit present[$];
    longint unsigned beat_index;
    obs_fault_e fault_kind[$];
    longint unsigned fault_beat[$];

    function new(int unsigned chain_index);
      chain = chain_index;
      delay = 0;
      port = '0;
      beat_index = 0;
    endfunction

    function bit active();
      return data.size() != 0;
    endfunction

    function void start(int unsigned play_delay, logic [PortWidth-1:0] play_port,
                        ref item_t lines[$], ref bit lines_present[$]);
      if (active())
        lbg_tb_log::error(
            $sformatf("obsplay %0d: %0d beats of the previous play still due", chain, data.size()));
      if (play_delay == 0)
        lbg_tb_log::error($sformatf("obsplay %0d: DELAY must be at least one clock", chain));
      delay = play_delay;
      port = play_port;
      data = lines;
      present = lines_present;
      beat_index = 0;
      fault_kind.delete();
      fault_beat.delete();
    endfunction

    function void stop();
      data.delete();
      present.delete();
      fault_kind.delete();
      fault_beat.delete();
    endfunction

    function void add_fault(obs_fault_e kind, longint unsigned beat);
      fault_kind.push_back(kind);
      fault_beat.push_back(beat);
    endfunction

    // The next DAC beat's observation, with the faults that name it
    function obs_beat_t next_beat();
      obs_beat_t beat;
      bit line_present;
      line_present = present.pop_front();
      beat.valid = line_present;
      beat.tid = ChainIdWidth'(chain);
      beat.user.over_range = 1'b0;
      beat.user.port = port;
      beat.data = data.pop_front() [DacWidth-1:0];
      foreach (fault_kind[k]) begin
        if (fault_kind[k] == FaultStall && beat_index >= fault_beat[k]) beat.valid = 1'b0;
        if (fault_kind[k] == FaultResume && beat_index >= fault_beat[k]) beat.valid = line_present;
        if (beat_index == fault_beat[k]) beat = faulted(fault_kind[k], chain, port, beat);
      end
      beat_index++;
      return beat;
    endfunction
  endclass

  // Observation stream: file beats one per clock, played beats of every chain
  // at their DAC clocks, and filler beats in clocks that carry neither. It also
  // keeps the clock of every input beat and DAC beat of each chain, counted from
  // the last tx and expect of the chain, for input-timed faults and the
  // measured chain latency.
  class lbg_obs_source;
    tb_vif_t vif;
    obs_beat_t beats[$];
    longint unsigned cycle;
    obs_timed_t scheduled[$];
    lbg_obs_play plays[NumChains];
    logic [ChainIdWidth-1:0] fill_tid;
    int unsigned fill_percent;
    longint unsigned accept_clock[NumChains][$];
    longint unsigned dac_beats[NumChains];
    longint latency[NumChains];
    bit latency_known[NumChains];
    int unsigned input_fault_chain[$];
    obs_fault_e input_fault_kind[$];
    longint unsigned input_fault_beat[$];
    int unsigned input_fault_offset[$];
    int unsigned clock_fault_chain[$];
    obs_fault_e clock_fault_kind[$];
    longint unsigned clock_fault_clock[$];
    lbg_tb_plant_pkg::lbg_plant plants[NumChains];
    int unsigned plant_delay[NumChains];
    int adc_chain;

    function new(tb_vif_t vif_handle);
      vif = vif_handle;
      cycle = 0;
      fill_tid = 0;
      fill_percent = 0;
      adc_chain = -1;
      for (int c = 0; c < NumChains; c++) begin
        plays[c] = new(c);
        dac_beats[c] = 0;
        latency[c] = 0;
        latency_known[c] = 1'b0;
        plants[c] = null;
        plant_delay[c] = 0;
      end
    endfunction

    // The plant takes every DAC beat of its chain, and while the ADC is on that chain its
    // beat goes out DELAY clocks after the handshake
    function void plant_attach(int unsigned chain, lbg_tb_plant_pkg::lbg_plant plant,
                               int unsigned delay);
      if (delay == 0)
        lbg_tb_log::error($sformatf("plant %0d: DELAY must be at least one clock", chain));
      if (plants[chain] != null) begin
        plants[chain].record_close();
        plants[chain].probe_close();
      end
      plants[chain] = plant;
      plant_delay[chain] = delay;
    endfunction

    function void adc_select(int chain);
      if (chain >= 0 && (chain >= NumChains || plants[chain] == null)) begin
        lbg_tb_log::error($sformatf("adc %0d: no plant on that chain", chain));
        return;
      end
      adc_chain = chain;
    endfunction

    static function void plant_errors();
      while (lbg_tb_plant_pkg::lbg_plant_log::errors.size() > 0) begin
        lbg_tb_log::error(lbg_tb_plant_pkg::lbg_plant_log::errors.pop_front());
      end
    endfunction

    function void plant_beat(int unsigned chain);
      obs_timed_t timed;
      logic [DacWidth-1:0] data;
      bit over_range;
      plants[chain].transmit(vif.m_axis_dac_tdata[chain]);
      if (adc_chain != int'(chain)) return;
      plants[chain].receive(data, over_range);
      timed.clock = cycle + 64'(plant_delay[chain]);
      timed.beat.valid = 1'b1;
      timed.beat.tid = ChainIdWidth'(chain);
      timed.beat.user.port = PortWidth'(plants[chain].selected());
      timed.beat.user.over_range = over_range;
      timed.beat.data = data;
      clock_faults(chain, timed);
      if (timed.beat.valid) schedule(timed);
    endfunction

    function void mark_tx(int unsigned chain);
      accept_clock[chain].delete();
    endfunction

    function void mark_dac(int unsigned chain);
      dac_beats[chain] = 0;
    endfunction

    // Fault on the played beat of the chain sent OFFSET clocks after the clock
    // in which input beat BEAT is accepted
    function void add_input_fault(int unsigned chain, obs_fault_e kind, longint unsigned beat,
                                  int unsigned offset);
      input_fault_chain.push_back(chain);
      input_fault_kind.push_back(kind);
      input_fault_beat.push_back(beat);
      input_fault_offset.push_back(offset);
    endfunction

    function void add_clock_fault(int unsigned chain, obs_fault_e kind, longint unsigned clock);
      bit applied;
      applied = 1'b0;
      foreach (scheduled[k]) begin
        if (scheduled[k].clock == 64'(clock) && scheduled[k].beat.tid == ChainIdWidth'(chain)) begin
          scheduled[k].beat = faulted(kind, chain, plays[chain].port, scheduled[k].beat);
          applied = 1'b1;
        end
      end
      if (!applied) begin
        clock_fault_chain.push_back(chain);
        clock_fault_kind.push_back(kind);
        clock_fault_clock.push_back(clock);
      end
    endfunction

    // Faults due on a beat that is being scheduled
    function void clock_faults(int unsigned chain, inout obs_timed_t timed);
      for (int k = clock_fault_clock.size() - 1; k >= 0; k--) begin
        if (clock_fault_chain[k] == chain && 64'(clock_fault_clock[k]) == timed.clock) begin
          timed.beat = faulted(clock_fault_kind[k], chain, plays[chain].port, timed.beat);
          clock_fault_chain.delete(k);
          clock_fault_kind.delete(k);
          clock_fault_clock.delete(k);
        end
      end
    endfunction

    // Actuator input of DAC beat j per the chain timing: the input beat that
    // produced it, accepted in clock a, reaches the actuator in a+89, and the
    // small build's second beat one clock later
    function void dac_handshake(int unsigned chain);
      longint unsigned input_beat;
      longint unsigned actuator_clock;
      input_beat = dac_beats[chain] / OutBeatsPerInput;
      if (input_beat < longint'(accept_clock[chain].size())) begin
        actuator_clock = accept_clock[chain][input_beat] + longint'(ActuatorInputLatency)
            + dac_beats[chain] % OutBeatsPerInput;
        latency[chain] = longint'(cycle) - longint'(actuator_clock);
        latency_known[chain] = 1'b1;
      end
      dac_beats[chain]++;
    endfunction

    function void input_accepted(int unsigned chain);
      for (int k = input_fault_beat.size() - 1; k >= 0; k--) begin
        if (input_fault_chain[k] == chain
            && input_fault_beat[k] == longint'(accept_clock[chain].size())) begin
          add_clock_fault(chain, input_fault_kind[k], cycle + input_fault_offset[k]);
          input_fault_chain.delete(k);
          input_fault_kind.delete(k);
          input_fault_beat.delete(k);
          input_fault_offset.delete(k);
        end
      end
      accept_clock[chain].push_back(cycle);
    endfunction

    function void drive(obs_beat_t beat);
      vif.s_axis_obs_tvalid = beat.valid;
      vif.s_axis_obs_tid = beat.tid;
      vif.s_axis_obs_tuser = beat.user;
      vif.s_axis_obs_tdata = beat.data;
    endfunction

    function void flush();
      beats.delete();
      scheduled.delete();
      foreach (plays[c]) plays[c].stop();
      fill_percent = 0;
      input_fault_chain.delete();
      input_fault_kind.delete();
      input_fault_beat.delete();
      input_fault_offset.delete();
      clock_fault_chain.delete();
      clock_fault_kind.delete();
      clock_fault_clock.delete();
      for (int c = 0; c < NumChains; c++) begin
        accept_clock[c].delete();
        dac_beats[c] = 0;
        latency_known[c] = 1'b0;
      end
      drive('0);
    endfunction

    function bit idle();
      return beats.size() == 0 && scheduled.size() == 0 && input_fault_beat.size() == 0
          && clock_fault_clock.size() == 0;
    endfunction

    function obs_beat_t filler();
      obs_beat_t beat;
      beat.valid = 1'b1;
      beat.tid   = fill_tid;
      beat.user  = $bits(lbg_obs_user_t)'($urandom());
      beat.data  = DacWidth'({$urandom(), $urandom()});
      return beat;
    endfunction

    // Plays of two chains may interleave, so beats are kept in clock order;
    // two beats for one clock are a case error
    function void schedule(obs_timed_t timed);
      int position;
      position = scheduled.size();
      while (position > 0 && scheduled[position-1].clock > timed.clock) position--;
      if (position > 0 && scheduled[position-1].clock == timed.clock)
        lbg_tb_log::error($sformatf("two observation beats for clock %0d", timed.clock));
      scheduled.insert(position, timed);
    endfunction

    task run();
      obs_timed_t timed;
      lbg_beam_cmd_t command;
      forever begin
        @(negedge vif.clk);
        cycle++;
        while (scheduled.size() > 0 && scheduled[0].clock < 64'(cycle)) begin
          lbg_tb_log::error($sformatf("observation beat for clock %0d missed", scheduled[0].clock));
          void'(scheduled.pop_front());
        end
        for (int k = clock_fault_clock.size() - 1; k >= 0; k--) begin
          if (clock_fault_clock[k] < cycle) begin
            lbg_tb_log::error($sformatf(
                              "obsfault: no played beat of chain %0d in clock %0d",
                              clock_fault_chain[k],
                              clock_fault_clock[k]
                              ));
            clock_fault_chain.delete(k);
            clock_fault_kind.delete(k);
            clock_fault_clock.delete(k);
          end
        end
        if (vif.rst_n !== 1'b1) drive('0);
        else if (scheduled.size() > 0 && scheduled[0].clock == 64'(cycle))
          drive(scheduled.pop_front().beat);
        else if (beats.size() > 0) drive(beats.pop_front());
        else if (chance(fill_percent)) drive(filler());
        else drive('0);

        // A DAC beat taken in this clock has its observation sent DELAY clocks
        // later. The sink sets tready one settle step after the edge, so we look
        // one step after it.
        #(2 * SettleDelay);
        for (int c = 0; c < NumChains; c++) begin
          if (vif.rst_n === 1'b1 && vif.s_axis_tx_tvalid[c] === 1'b1
              && vif.s_axis_tx_tready[c] === 1'b1)
            input_accepted(c);
          if (vif.rst_n === 1'b1 && plants[c] != null && vif.s_axis_beam_tvalid[c] === 1'b1
              && vif.s_axis_beam_tready[c] === 1'b1) begin
            command = vif.s_axis_beam_tdata[c];
            plants[c].command(64'(command.start), int'(command.beam));
          end
          if (vif.rst_n === 1'b1 && vif.m_axis_dac_tvalid[c] === 1'b1
              && vif.m_axis_dac_tready[c] === 1'b1) begin
            dac_handshake(c);
            if (plants[c] != null) plant_beat(c);
            if (plays[c].active()) begin
              timed.clock = cycle + 64'(plays[c].delay);
              timed.beat  = plays[c].next_beat();
              clock_faults(c, timed);
              if (timed.beat.valid) schedule(timed);
            end
          end
        end
        plant_errors();
      end
    endtask
  endclass

  // DAC sink with random backpressure and an in-order scoreboard
  class lbg_dac_sink;
    tb_vif_t vif;
    int unsigned chain;
    int unsigned bp_percent;
    item_t expected[$];
    item_t expected_after[$];
    bit expecting;
    bit switching;
    longint switch_low;
    longint switch_high;
    int unsigned index;
    int unsigned reports;
    int dump_fd;
    longint unsigned received;
    longint unsigned received_base;
    lbg_beat_hold stalls = new();
    bit free_running;

    function new(tb_vif_t vif_handle, int unsigned chain_index);
      vif = vif_handle;
      chain = chain_index;
      free_running = 1'b0;
      bp_percent = 0;
      expecting = 1'b0;
      switching = 1'b0;
      index = 0;
      reports = 0;
      dump_fd = 0;
      received = 0;
      received_base = 0;
    endfunction

    function longint unsigned taken();
      return received - received_base;
    endfunction

    // Beats without an expectation are taken silently
    function void free_run(bit on);
      free_running = on;
    endfunction

    // Holds tready low for CLOCKS clocks from the clock in which beat BEAT
    // (counted from the last expect) would be taken
    function void add_stall(longint unsigned beat, int unsigned clocks);
      stalls.add(beat, clocks);
    endfunction

    function void report(string message);
      if (reports < MaxReports) lbg_tb_log::error(message);
      else lbg_tb_log::errors++;
      reports++;
    endfunction

    function int unsigned outstanding();
      return expecting ? expected.size() - index : 0;
    endfunction

    function void expect_file(ref item_t beats[$]);
      if (outstanding() != 0)
        report($sformatf("chain %0d: new expectation with %0d beats still due", chain, outstanding()
               ));
      expected = beats;
      expected_after.delete();
      received_base = received;
      expecting = 1'b1;
      switching = 1'b0;
      index = 0;
    endfunction

    function void expect_switch(ref item_t first_beats[$], ref item_t second_beats[$],
                                input longint low, input longint high);
      expect_file(first_beats);
      expected_after = second_beats;
      switching = 1'b1;
      switch_low = low;
      switch_high = high;
      if (second_beats.size() != first_beats.size())
        report($sformatf(
               "chain %0d: switch files differ in length (%0d, %0d)",
               chain,
               first_beats.size(),
               second_beats.size()
               ));
    endfunction

    function void discard();
      stalls.clear();
      expected.delete();
      expected_after.delete();
      expecting = 1'b0;
      switching = 1'b0;
      index = 0;
    endfunction

    function void dump_open(string file_name);
      if (dump_fd != 0) $fclose(dump_fd);
      dump_fd = $fopen(file_name, "w");
      if (dump_fd == 0) lbg_tb_log::error($sformatf("cannot write %s", file_name));
    endfunction

    function void dump_close();
      if (dump_fd != 0) $fclose(dump_fd);
      dump_fd = 0;
    endfunction

    // The switch sample s is narrowed beat by beat: a lane that differs
    // from the first file forces s at or below its sample, and a lane that
    // differs from the second forces s above it.
    function void check_switch(dac_beat_t beat);
      dac_beat_t old_beat;
      dac_beat_t new_beat;
      longint sample;
      old_beat = expected[index][DacWidth-1:0];
      new_beat = expected_after[index][DacWidth-1:0];
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        sample = longint'(index) * Lanes + longint'(lane);
        if (beat[lane*IqWidth+:IqWidth] != old_beat[lane*IqWidth+:IqWidth] && sample < switch_high)
          switch_high = sample;
        if (beat[lane*IqWidth+:IqWidth] != new_beat[lane*IqWidth+:IqWidth] && sample + 1 > switch_low)
          switch_low = sample + 1;
      end
      if (switch_low > switch_high)
        report($sformatf(
               "chain %0d beat %0d: %h fits no switch sample (before %h, after %h, range %0d..%0d)",
               chain,
               index,
               beat,
               old_beat,
               new_beat,
               switch_low,
               switch_high
               ));
    endfunction

    function void take(dac_beat_t beat);
      received++;
      if (dump_fd != 0) $fdisplay(dump_fd, "%h", beat);
      if (!expecting) begin
        if (dump_fd == 0 && !free_running)
          report($sformatf("chain %0d: unexpected DAC beat %h (beat %0d)", chain, beat, received - 1
                 ));
      end else if (index >= expected.size()) begin
        report($sformatf(
               "chain %0d: DAC beat %h beyond the %0d expected", chain, beat, expected.size()));
      end else if (switching) begin
        check_switch(beat);
        index++;
      end else begin
        if (beat != expected[index][DacWidth-1:0])
          report($sformatf(
                 "chain %0d beat %0d: expected %h, seen %h",
                 chain,
                 index,
                 expected[index][DacWidth-1:0],
                 beat
                 ));
        index++;
      end
    endfunction

    task run();
      bit ready;
      forever begin
        @(negedge vif.clk);
        ready = !chance(bp_percent);
        if (vif.rst_n === 1'b1 && stalls.due(taken())) ready = 1'b0;
        vif.m_axis_dac_tready[chain] = ready;
        #(SettleDelay);
        if (vif.rst_n === 1'b1 && ready && vif.m_axis_dac_tvalid[chain] === 1'b1)
          take(vif.m_axis_dac_tdata[chain]);
      end
    endtask
  endclass

  `include "lbg_tb_fw.svh"

  // Case script player
  class lbg_case_player;
    tb_vif_t vif;
    lbg_apb_master apb;
    lbg_axis_source tx[NumChains];
    lbg_axis_source beam[NumChains];
    lbg_dac_sink dac[NumChains];
    lbg_obs_source obs;
    string case_dir;
    string out_dir;
    string script_name;
    int unsigned op_timeout;
    string lines[$];
    int unsigned line_numbers[$];
    bit build_match;
    lbg_tb_firmware firmware;

    function new(tb_vif_t vif_handle, string case_path, string out_path, int unsigned op_limit);
      vif = vif_handle;
      op_timeout = op_limit;
      apb = new(vif, op_limit);
      obs = new(vif);
      for (int c = 0; c < NumChains; c++) begin
        tx[c]   = new(vif, c, 1'b0);
        beam[c] = new(vif, c, 1'b1);
        dac[c]  = new(vif, c);
      end
      if (case_path.len() > 4 && case_path.substr(
              case_path.len() - 4, case_path.len() - 1
          ) == ".txt") begin
        script_name = case_path;
        case_dir = dirname(case_path);
      end else begin
        script_name = {case_path, "/script.txt"};
        case_dir = case_path;
      end
      out_dir = out_path == "" ? case_dir : out_path;
      build_match = 1'b1;
      firmware = new(apb, tx, beam, dac, obs, case_dir, out_dir);
    endfunction

    static function string dirname(string path);
      for (int i = path.len() - 1; i >= 0; i--) begin
        if (path[i] == "/") return i == 0 ? "/" : path.substr(0, i - 1);
      end
      return ".";
    endfunction

    function void start_drivers();
      apb.idle();
      obs.flush();
      for (int c = 0; c < NumChains; c++) begin
        tx[c].flush();
        beam[c].flush();
        vif.m_axis_dac_tready[c] = 1'b0;
      end
      fork
        obs.run();
      join_none
      for (int c = 0; c < NumChains; c++) start_chain(tx[c], beam[c], dac[c]);
    endfunction

    static function void start_chain(lbg_axis_source tx_source, lbg_axis_source beam_source,
                                     lbg_dac_sink dac_sink);
      fork
        tx_source.run();
        beam_source.run();
        dac_sink.run();
      join_none
    endfunction

    function bit load_script();
      int fd;
      string line;
      int unsigned number;
      fd = $fopen(script_name, "r");
      if (fd == 0) begin
        lbg_tb_log::error($sformatf("cannot open script %s", script_name));
        return 1'b0;
      end
      number = 0;
      while ($fgets(
          line, fd
      ) > 0) begin
        number++;
        lines.push_back(strip(line));
        line_numbers.push_back(number);
      end
      $fclose(fd);
      return 1'b1;
    endfunction

    // Drop the comment and the line end
    static function string strip(string line);
      int last;
      last = line.len();
      for (int i = 0; i < line.len(); i++) begin
        if (line[i] == "#") begin
          last = i;
          break;
        end
      end
      // Trailing blanks and the line end are all at or below the space code
      while (last > 0 && line[last-1] <= " ") begin
        last--;
      end
      return last == 0 ? "" : line.substr(0, last - 1);
    endfunction

    function string data_file(string kind, string name, int chain);
      return $sformatf("%s/%s_%s_%0d.hex", case_dir, kind, name, chain);
    endfunction

    function bit valid_chain(int chain, string where);
      if (chain < 0 || chain >= NumChains) begin
        lbg_tb_log::error($sformatf("%s: chain %0d not in this build", where, chain));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit plant_ready(int chain, string where);
      if (!valid_chain(chain, where)) return 1'b0;
      if (obs.plants[chain] == null) begin
        lbg_tb_log::error($sformatf("%s: no plant on chain %0d", where, chain));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function string out_file(string kind, string name, int chain, string extension);
      return $sformatf("%s/%s_%s_%0d.%s", out_dir, kind, name, chain, extension);
    endfunction

    // Every kept main-lobe sample at the DPD rate, one line each: DAC sample index, re, im
    function void write_history(int chain, string file_name);
      int fd;
      real re;
      real im;
      lbg_tb_plant_pkg::lbg_plant plant;
      plant = obs.plants[chain];
      fd = $fopen(file_name, "w");
      if (fd == 0) begin
        lbg_tb_log::error($sformatf("cannot write %s", file_name));
        return;
      end
      for (longint unsigned k = plant.history_first(); k < plant.history_end(); k++) begin
        plant.history_sample(k, re, im);
        $fdisplay(fd, "%0d %.17e %.17e", k, re, im);
      end
      $fclose(fd);
    endfunction

    function void close_plants();
      for (int c = 0; c < NumChains; c++) begin
        if (obs.plants[c] != null) begin
          obs.plants[c].record_close();
          obs.plants[c].probe_close();
          obs.plants[c].measure_close();
        end
      end
      obs.plant_errors();
    endfunction

    function bit drained();
      for (int c = 0; c < NumChains; c++) begin
        if (dac[c].outstanding() != 0) return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit feeders_idle();
      if (!obs.idle()) return 1'b0;
      for (int c = 0; c < NumChains; c++) begin
        if (!tx[c].idle() || !beam[c].idle()) return 1'b0;
      end
      return 1'b1;
    endfunction

    function void flush_all();
      obs.flush();
      for (int c = 0; c < NumChains; c++) begin
        tx[c].flush();
        beam[c].flush();
        dac[c].discard();
      end
    endfunction

    task timed_out(string what);
      lbg_tb_log::finish($sformatf("timeout after %0d clocks: %s", op_timeout, what));
    endtask

    task apb_op(string where, bit write, logic [ApbAddrWidth-1:0] addr,
                logic [ApbDataWidth-1:0] wdata, logic [3:0] strb, bit expect_err, bit check_data,
                logic [ApbDataWidth-1:0] expected, logic [ApbDataWidth-1:0] mask);
      logic [ApbDataWidth-1:0] rdata;
      logic err;
      bit stuck;
      apb.transfer(write, addr, wdata, strb, rdata, err, stuck);
      if (stuck) timed_out($sformatf("%s, APB %s at %h", where, write ? "write" : "read", addr));
      if (err !== expect_err)
        lbg_tb_log::error($sformatf(
                          "%s: %s %h pslverr %b, expected %b",
                          where,
                          write ? "write" : "read",
                          addr,
                          err,
                          expect_err
                          ));
      if (check_data && !expect_err && (rdata & mask) !== (expected & mask))
        lbg_tb_log::error(
            $sformatf(
            "%s: read %h returned %h, expected %h under mask %h", where, addr, rdata, expected, mask
            ));
    endtask

    task wait_hold(string where, int chain);
      int unsigned waited;
      waited = 0;
      forever begin
        @(negedge vif.clk);
        #(SettleDelay);
        if (lbg_tb_force_pkg::holding[chain]) break;
        waited++;
        if (waited > op_timeout)
          timed_out($sformatf("%s, no op held at the store port of chain %0d", where, chain));
      end
    endtask

    // A write whose setup cycle is offset - 1 clocks after the next pulse of an event, so a
    // write to the adaptation engine's window arrives there offset clocks after the pulse, and a
    // register write completes offset + 1 clocks after it and reaches the units at the end of
    // that clock. The setup cycle follows the falling edge on which the transfer starts, so a
    // start on the edge of the pulse's own clock gives an offset of 2.
    task write_at(string where, string name, int unsigned offset, logic [ApbAddrWidth-1:0] addr,
                  logic [ApbDataWidth-1:0] wdata);
      longint unsigned pulse;
      longint unsigned arrival;
      bit found;
      if (offset < 2) begin
        lbg_tb_log::error($sformatf(
                          "%s: a timed write starts 2 clocks or more after its event", where));
        return;
      end
      wait_pulse(where, name, found);
      if (!found) return;
      pulse = lbg_tb_force_pkg::timed_pulse;
      repeat (offset - 2) @(negedge vif.clk);
      apb_op(where, 1'b1, addr, wdata, 4'hF, 1'b0, 1'b0, '0, '0);

      // the write must land where the case placed it, and a register write reaches the units
      // only after its completing cycle, so the check waits one more clock
      @(negedge vif.clk);
      #(SettleDelay);
      if (addr >= AdaptRangeFirst && addr <= AdaptRangeLast) begin
        arrival = lbg_tb_force_pkg::event_clock[lbg_tb_force_pkg::EventRequest];
        if (arrival != pulse + offset)
          lbg_tb_log::error($sformatf(
                            "%s: the write reached the window %0d clocks after %s, expected %0d",
                            where,
                            arrival - pulse,
                            name,
                            offset
                            ));
      end else if (addr[ApbAddrWidth-1:ByteAddrWidth]
                   == ChainEnableAddr[ApbAddrWidth-1:ByteAddrWidth]) begin
        arrival = lbg_tb_force_pkg::event_clock[lbg_tb_force_pkg::EventEnable];
        if (arrival != pulse + offset + 2)
          lbg_tb_log::error($sformatf(
                            "%s: the engine saw the enable %0d clocks after %s, expected %0d",
                            where,
                            arrival - pulse,
                            name,
                            offset + 2
                            ));
      end
    endtask

    // Waits for the next pulse of an event, just past the falling edge of its clock, and makes
    // it the pulse that timed writes and checks count from
    task wait_pulse(string where, string name, output bit found);
      lbg_tb_force_pkg::event_e kind;
      int unsigned count;
      int unsigned waited;
      found = 1'b0;
      if (!lbg_tb_force_pkg::parse_event(name, kind)) begin
        lbg_tb_log::error($sformatf("%s: unknown event %s", where, name));
        return;
      end
      count  = lbg_tb_force_pkg::event_count[kind];
      waited = 0;
      forever begin
        @(negedge vif.clk);
        #(SettleDelay);
        if (lbg_tb_force_pkg::event_count[kind] != count) break;
        waited++;
        if (waited > op_timeout) timed_out($sformatf("%s, no %s event", where, name));
      end
      lbg_tb_force_pkg::timed_pulse = lbg_tb_force_pkg::event_clock[kind];
      found = 1'b1;
    endtask

    // Waits for the handshake of DAC beat BEAT of a chain (counted from the last expect), just
    // past the falling edge of its clock, and makes that clock the pulse that timed writes and
    // checks count from
    task wait_dac_pulse(string where, int chain, longint unsigned beat);
      int unsigned waited;
      #(2 * SettleDelay);
      if (dac[chain].taken() > beat) begin
        lbg_tb_log::error(
            $sformatf("%s: DAC beat %0d of chain %0d was taken before the wait", where, beat, chain
            ));
        return;
      end
      waited = 0;
      forever begin
        @(negedge vif.clk);
        #(2 * SettleDelay);
        if (dac[chain].taken() > beat) break;
        waited++;
        if (waited > op_timeout)
          timed_out($sformatf(
                    "%s, chain %0d took %0d DAC beats, waiting for beat %0d",
                    where,
                    chain,
                    dac[chain].taken(),
                    beat
                    ));
      end
      lbg_tb_force_pkg::timed_pulse = lbg_tb_force_pkg::clock;
    endtask

    // A write whose setup cycle is offset - 1 clocks after the pulse that the last timed write
    // or pulse op waited for, with no clock spent after it, so two of them can follow each other
    // with a single idle clock between the transfers. The setup clock must still be ahead.
    task write_from(string where, int unsigned offset, logic [ApbAddrWidth-1:0] addr,
                    logic [ApbDataWidth-1:0] wdata, bit expect_err);
      longint unsigned setup;
      longint unsigned now;
      int unsigned requests;
      int unsigned windows;
      longint unsigned arrival;
      #(SettleDelay);
      now   = lbg_tb_force_pkg::clock;
      setup = lbg_tb_force_pkg::timed_pulse + longint'(offset) - 1;
      if (lbg_tb_force_pkg::timed_pulse == 0 || setup <= now) begin
        lbg_tb_log::error($sformatf(
                          "%s: setup %0d clocks after the pulse, but %0d clocks have passed",
                          where,
                          offset - 1,
                          now - lbg_tb_force_pkg::timed_pulse
                          ));
        return;
      end
      repeat (setup - now - 1) @(negedge vif.clk);
      requests = lbg_tb_force_pkg::event_count[lbg_tb_force_pkg::EventRequest];
      windows  = lbg_tb_force_pkg::event_count[lbg_tb_force_pkg::EventWindow];
      apb_op(where, 1'b1, addr, wdata, 4'hF, expect_err, 1'b0, '0, '0);

      // a window request of the write must have come in S+1
      #(SettleDelay);
      if (lbg_tb_force_pkg::event_count[lbg_tb_force_pkg::EventRequest] != requests)
        arrival = lbg_tb_force_pkg::event_clock[lbg_tb_force_pkg::EventRequest];
      else if (lbg_tb_force_pkg::event_count[lbg_tb_force_pkg::EventWindow] != windows)
        arrival = lbg_tb_force_pkg::event_clock[lbg_tb_force_pkg::EventWindow];
      else return;
      if (arrival != setup + 1)
        lbg_tb_log::error($sformatf(
                          "%s: the write reached its window %0d clocks after the pulse, not %0d",
                          where,
                          arrival - lbg_tb_force_pkg::timed_pulse,
                          offset
                          ));
    endtask

    // The latest window request to an address at the beam store of a chain reached it exactly
    // clocks after the pulse that the last timed write or pulse op waited for and, when done is
    // not negative, its APB access completed done clocks after that pulse
    function void check_window(string where, int chain, logic [ApbAddrWidth-1:0] addr,
                               longint clocks, longint done);
      lbg_tb_force_pkg::window_request_t request;
      bit found;
      int unsigned count;
      longint arrival;
      longint completion;
      found = 1'b0;
      count = lbg_tb_force_pkg::window_count[chain];
      for (int k = 1; k <= lbg_tb_force_pkg::WindowHistory && k <= count; k++) begin
        request = lbg_tb_force_pkg::window_request[chain][(count - k)
            % lbg_tb_force_pkg::WindowHistory];
        if (request.addr == addr) begin
          found = 1'b1;
          break;
        end
      end
      if (!found) begin
        lbg_tb_log::error($sformatf(
                          "%s: no request to %h among the latest %0d at the store of chain %0d",
                          where,
                          addr,
                          lbg_tb_force_pkg::WindowHistory,
                          chain
                          ));
        return;
      end
      arrival = longint'(request.arrival) - longint'(lbg_tb_force_pkg::timed_pulse);
      completion = longint'(request.done) - longint'(lbg_tb_force_pkg::timed_pulse);
      lbg_tb_log::info($sformatf(
                       "%s: request to %h at store %0d %0d clocks after the pulse, done after %0d",
                       where,
                       addr,
                       chain,
                       arrival,
                       completion
                       ));
      if (arrival != clocks)
        lbg_tb_log::error($sformatf(
                          "%s: request to %h reached the store %0d clocks after the pulse, not %0d",
                          where,
                          addr,
                          arrival,
                          clocks
                          ));
      if (done >= 0 && (request.done == 0 || completion != done))
        lbg_tb_log::error($sformatf(
                          "%s: window access to %h completed %0d clocks after the pulse, not %0d",
                          where,
                          addr,
                          request.done == 0 ? -1 : completion,
                          done
                          ));
    endfunction

    // One of the latest pulses of an event came exactly clocks after the pulse that the last
    // timed write was placed against
    function void check_after(string where, string name, int unsigned clocks);
      lbg_tb_force_pkg::event_e kind;
      bit found;
      if (!lbg_tb_force_pkg::parse_event(name, kind)) begin
        lbg_tb_log::error($sformatf("%s: unknown event %s", where, name));
        return;
      end
      found = 1'b0;
      for (int k = 0; k < lbg_tb_force_pkg::EventHistory; k++) begin
        if (k < lbg_tb_force_pkg::event_count[kind]
            && lbg_tb_force_pkg::event_history[kind][k] == lbg_tb_force_pkg::timed_pulse + clocks)
          found = 1'b1;
      end
      if (!found)
        lbg_tb_log::error($sformatf(
                          "%s: no %s %0d clocks after the timed event, the last at %0d",
                          where,
                          name,
                          clocks,
                          longint'(lbg_tb_force_pkg::event_clock[kind])
                              - longint'(lbg_tb_force_pkg::timed_pulse)
                          ));
    endfunction

    // Op of a store request check that counts from the last timed write's pulse
    function bit timed_op(string where, string name, output lbg_store_op_e store_op);
      if (!lbg_tb_force_pkg::parse_control_op(name, store_op)) begin
        lbg_tb_log::error($sformatf("%s: unknown control op %s", where, name));
        return 0;
      end
      if (lbg_tb_force_pkg::timed_pulse == 0) begin
        lbg_tb_log::error($sformatf("%s: no timed write to count from", where));
        return 0;
      end
      return 1;
    endfunction

    // Clocks from the last timed write's pulse to request k of an op at the store of a chain
    function longint arrival_offset(string where, int chain, string name, lbg_store_op_e store_op,
                                    int k);
      longint offset;
      offset = longint'(lbg_tb_force_pkg::op_arrival_clock[chain][store_op][k])
          - longint'(lbg_tb_force_pkg::timed_pulse);
      lbg_tb_log::info($sformatf(
                       "%s: %s request %0d at the store of chain %0d %0d clocks after the event",
                       where,
                       name,
                       k,
                       chain,
                       offset
                       ));
      return offset;
    endfunction

    // Every request of a control op at the store of a chain since the last mark arrived clocks
    // or more after the pulse that the last timed write was placed against
    function void check_arrivals(string where, int chain, string name, longint clocks);
      lbg_store_op_e store_op;
      int unsigned count;
      longint offset;
      if (!timed_op(where, name, store_op)) return;
      count = lbg_tb_force_pkg::store_ops[chain][store_op];
      if (count == 0 || count > lbg_tb_force_pkg::OpHistory) begin
        lbg_tb_log::error($sformatf(
                          "%s: %0d %s requests at the store of chain %0d, none or too many to time",
                          where,
                          count,
                          name,
                          chain
                          ));
        return;
      end
      for (int k = 0; k < count; k++) begin
        offset = arrival_offset(where, chain, name, store_op, k);
        if (offset < clocks)
          lbg_tb_log::error($sformatf(
                            "%s: %s request %0d of chain %0d came %0d clocks after, before %0d",
                            where,
                            name,
                            k,
                            chain,
                            offset,
                            clocks
                            ));
      end
    endfunction

    // The requests of a control op at the store of a chain since the last mark, one for each of
    // the given offsets, arrived exactly those clocks after the pulse that the last timed write
    // was placed against, in that order
    function void check_arrivals_at(string where, int chain, string name, longint clocks[$]);
      lbg_store_op_e store_op;
      int unsigned count;
      longint offset;
      if (!timed_op(where, name, store_op)) return;
      count = lbg_tb_force_pkg::store_ops[chain][store_op];
      if (clocks.size() == 0 || clocks.size() > lbg_tb_force_pkg::OpHistory) begin
        lbg_tb_log::error(
            $sformatf("%s: 1 to %0d arrival clocks expected", where, lbg_tb_force_pkg::OpHistory));
        return;
      end
      if (count != clocks.size()) begin
        lbg_tb_log::error($sformatf(
                          "%s: %0d %s requests at the store of chain %0d, expected %0d",
                          where,
                          count,
                          name,
                          chain,
                          clocks.size()
                          ));
        return;
      end
      for (int k = 0; k < count; k++) begin
        offset = arrival_offset(where, chain, name, store_op, k);
        if (offset != clocks[k])
          lbg_tb_log::error($sformatf(
                            "%s: %s request %0d of chain %0d came %0d clocks after, expected %0d",
                            where,
                            name,
                            k,
                            chain,
                            offset,
                            clocks[k]
                            ));
      end
    endfunction

    // The only request of a control op at the store of a chain since the last mark arrived
    // exactly clocks after the latest pulse of an event
    function void check_arrival_from(string where, int chain, string name, string event_name,
                                     longint clocks);
      lbg_store_op_e store_op;
      lbg_tb_force_pkg::event_e kind;
      int unsigned count;
      longint offset;
      if (!lbg_tb_force_pkg::parse_control_op(name, store_op)) begin
        lbg_tb_log::error($sformatf("%s: unknown control op %s", where, name));
        return;
      end
      if (!lbg_tb_force_pkg::parse_event(event_name, kind)) begin
        lbg_tb_log::error($sformatf("%s: unknown event %s", where, event_name));
        return;
      end
      if (lbg_tb_force_pkg::event_count[kind] == 0) begin
        lbg_tb_log::error($sformatf("%s: no %s event to count from", where, event_name));
        return;
      end
      count = lbg_tb_force_pkg::store_ops[chain][store_op];
      if (count != 1) begin
        lbg_tb_log::error(
            $sformatf(
            "%s: %0d %s requests at the store of chain %0d, expected 1", where, count, name, chain
            ));
        return;
      end
      offset = longint'(lbg_tb_force_pkg::op_arrival_clock[chain][store_op][0])
          - longint'(lbg_tb_force_pkg::event_clock[kind]);
      lbg_tb_log::info($sformatf(
                       "%s: %s request at the store of chain %0d %0d clocks after the last %s",
                       where,
                       name,
                       chain,
                       offset,
                       event_name
                       ));
      if (offset != clocks)
        lbg_tb_log::error($sformatf(
                          "%s: %s request of chain %0d came %0d clocks after %s, expected %0d",
                          where,
                          name,
                          chain,
                          offset,
                          event_name,
                          clocks
                          ));
    endfunction

    // Every request of the first control op at the store of a chain since the last mark arrived
    // before the first request of the second, and there was at least one of each
    function void check_order(string where, int chain, string first, string second);
      lbg_store_op_e first_op;
      lbg_store_op_e second_op;
      int unsigned first_count;
      int unsigned second_count;
      longint unsigned last_first;
      longint unsigned first_second;
      if (!lbg_tb_force_pkg::parse_control_op(
              first, first_op
          ) || !lbg_tb_force_pkg::parse_control_op(
              second, second_op
          )) begin
        lbg_tb_log::error($sformatf("%s: unknown control op %s or %s", where, first, second));
        return;
      end
      first_count  = lbg_tb_force_pkg::store_ops[chain][first_op];
      second_count = lbg_tb_force_pkg::store_ops[chain][second_op];
      if (first_count == 0 || second_count == 0 || first_count > lbg_tb_force_pkg::OpHistory) begin
        lbg_tb_log::error($sformatf(
                          "%s: %0d %s, %0d %s requests at the store of chain %0d, too few or many",
                          where,
                          first_count,
                          first,
                          second_count,
                          second,
                          chain
                          ));
        return;
      end
      last_first   = lbg_tb_force_pkg::op_arrival_clock[chain][first_op][first_count-1];
      first_second = lbg_tb_force_pkg::op_arrival_clock[chain][second_op][0];
      if (last_first >= first_second)
        lbg_tb_log::error($sformatf(
                          "%s: %s request %0d of chain %0d came %0d clocks after the first %s",
                          where,
                          first,
                          first_count - 1,
                          chain,
                          longint'(last_first) - longint'(first_second),
                          second
                          ));
    endfunction

    task wait_clocks(int unsigned count);
      repeat (count) @(negedge vif.clk);
    endtask

    task wait_drain(string where, int chain);
      int unsigned waited;
      waited = 0;
      while (chain < 0 ? !drained() : dac[chain].outstanding() != 0) begin
        @(negedge vif.clk);
        waited++;
        if (waited > op_timeout) begin
          if (chain < 0) timed_out($sformatf("%s, DAC beats still due", where));
          else
            timed_out($sformatf(
                      "%s, chain %0d has %0d DAC beats still due (%0d of %0d seen)",
                      where,
                      chain,
                      dac[chain].outstanding(),
                      dac[chain].index,
                      dac[chain].expected.size()
                      ));
        end
      end
      for (int c = 0; c < NumChains; c++) begin
        if ((chain < 0 || chain == c) && dac[c].switching)
          lbg_tb_log::info($sformatf(
                           "chain %0d switched between samples %0d and %0d",
                           c,
                           dac[c].switch_low,
                           dac[c].switch_high
                           ));
      end
    endtask

    task wait_tx(string where, int chain);
      int unsigned waited;
      waited = 0;
      while (!tx[chain].idle()) begin
        @(negedge vif.clk);
        waited++;
        if (waited > op_timeout)
          timed_out(
              $sformatf(
              "%s, chain %0d tx feed has %0d samples left", where, chain, tx[chain].items.size()));
      end
    endtask

    task wait_feeders(string where);
      int unsigned waited;
      waited = 0;
      while (!feeders_idle()) begin
        @(negedge vif.clk);
        waited++;
        if (waited > op_timeout) timed_out($sformatf("%s, a feeder is still busy", where));
      end
    endtask

    static function bit parse_fault(string name, output obs_fault_e kind);
      kind = FaultMissing;
      case (name)
        "miss": kind = FaultMissing;
        "tid": kind = FaultOtherTid;
        "port": kind = FaultPortChange;
        "ovr": kind = FaultOverRange;
        "fs": kind = FaultFullScale;
        "stall": kind = FaultStall;
        "resume": kind = FaultResume;
        default: return 1'b0;
      endcase
      return 1'b1;
    endfunction

    task wait_inputs(string where, int chain, int unsigned count);
      int unsigned waited;
      waited = 0;
      while (tx[chain].accepted() < longint'(count)) begin
        @(negedge vif.clk);
        waited++;
        if (waited > op_timeout)
          timed_out($sformatf(
                    "%s, chain %0d accepted %0d of %0d input beats",
                    where,
                    chain,
                    tx[chain].accepted(),
                    count
                    ));
      end
    endtask

    // Reads ADDR every PollInterval clocks until (prdata & MASK) == EXP, within the
    // operation limit
    task poll(string where, logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] expected,
              logic [ApbDataWidth-1:0] mask);
      logic [ApbDataWidth-1:0] rdata;
      logic err;
      bit stuck;
      longint unsigned start;
      start = obs.cycle;
      forever begin
        apb.transfer(1'b0, addr, '0, '0, rdata, err, stuck);
        if (stuck) timed_out($sformatf("%s, APB read at %h", where, addr));
        if (err !== 1'b0) begin
          lbg_tb_log::error($sformatf("%s: poll of %h answered pslverr", where, addr));
          return;
        end
        if ((rdata & mask) === (expected & mask)) return;
        wait_clocks(PollInterval);
        if (obs.cycle - start > longint'(op_timeout))
          timed_out(
              $sformatf(
              "%s, %h reads %h, waiting for %h under mask %h", where, addr, rdata, expected, mask));
      end
    endtask

    task wait_dac(string where, int chain, int unsigned count);
      int unsigned waited;
      waited = 0;
      while (dac[chain].taken() < longint'(count)) begin
        @(negedge vif.clk);
        waited++;
        if (waited > op_timeout)
          timed_out(
              $sformatf(
              "%s, chain %0d took %0d of %0d DAC beats", where, chain, dac[chain].taken(), count));
      end
    endtask

    // Reads consecutive words from ADDR on and compares them with mem_NAME.hex
    task read_memory(string where, logic [ApbAddrWidth-1:0] addr, string name);
      item_t words[$];
      logic [ApbDataWidth-1:0] rdata;
      logic err;
      bit stuck;
      int unsigned wrong;
      logic [ApbAddrWidth-1:0] word_addr;
      if (!read_items($sformatf("%s/mem_%s.hex", case_dir, name), words)) return;
      wrong = 0;
      foreach (words[k]) begin
        word_addr = addr + ApbAddrWidth'(4 * k);
        apb.transfer(1'b0, word_addr, '0, '0, rdata, err, stuck);
        if (stuck) timed_out($sformatf("%s, APB read at %h", where, word_addr));
        if (err !== 1'b0 || rdata !== words[k][ApbDataWidth-1:0]) begin
          if (wrong < MaxReports)
            lbg_tb_log::error($sformatf(
                              "%s: word %0d at %h read %h pslverr %b, expected %h",
                              where,
                              k,
                              word_addr,
                              rdata,
                              err,
                              words[k][ApbDataWidth-1:0]
                              ));
          wrong++;
        end
      end
      if (wrong != 0)
        lbg_tb_log::error($sformatf(
                          "%s: %0d of %0d words of %s differ", where, wrong, words.size(), name));
    endtask

    // Reset is asserted a quarter period after a rising edge, so it falls
    // between edges, and released the same way.
    task apply_reset(int unsigned clocks);
      @(posedge vif.clk);
      #(ClockQuarter);
      vif.rst_n = 1'b0;
      apb.idle();
      flush_all();
      repeat (clocks) @(posedge vif.clk);
      #(ClockQuarter);
      vif.rst_n = 1'b1;
    endtask

    task run();
      string where;
      string op;
      string args[11];
      logic [63:0] value[4];
      item_t items[$];
      item_t items_after[$];
      bit present[$];
      obs_fault_e fault;
      obs_beat_t obs_beats[$];
      int chain;
      lbg_tb_plant_pkg::lbg_plant plant;
      lbg_store_op_e store_op;

      if (!load_script()) lbg_tb_log::finish("");
      foreach (lines[i]) begin
        where = $sformatf("%s:%0d", script_name, line_numbers[i]);
        // The scan stops at the first missing field, so absent fields stay empty
        op = "";
        for (int k = 0; k < 11; k++) args[k] = "";
        void'($sscanf(
            lines[i],
            "%s %s %s %s %s %s %s %s %s %s %s %s",
            op,
            args[0],
            args[1],
            args[2],
            args[3],
            args[4],
            args[5],
            args[6],
            args[7],
            args[8],
            args[9],
            args[10]
        ));
        if (op == "") continue;
        for (int k = 0; k < 4; k++) value[k] = '0;
        for (int k = 0; k < 4; k++) begin
          if (args[k] != "") void'($sscanf(args[k], "%h", value[k]));
        end
        chain = int'(value[0]);

        if (op == "build") begin
          build_match = args[0] == "both" || (args[0] == "small") == SmallBuild;
          if (args[0] != "both" && args[0] != "small" && args[0] != "large")
            lbg_tb_log::error($sformatf("%s: unknown build %s", where, args[0]));
          continue;
        end
        if (!build_match) continue;

        case (op)
          "wr":
          apb_op(where, 1'b1, value[0][ApbAddrWidth-1:0], value[1][31:0], 4'hF, 1'b0, 1'b0, '0, '0);
          "wrs":
          apb_op(where, 1'b1, value[0][ApbAddrWidth-1:0], value[1][31:0], value[2][3:0], 1'b0, 1'b0,
                 '0, '0);
          "wrerr":
          apb_op(where, 1'b1, value[0][ApbAddrWidth-1:0], value[1][31:0], 4'hF, 1'b1, 1'b0, '0, '0);
          "wrserr":
          apb_op(where, 1'b1, value[0][ApbAddrWidth-1:0], value[1][31:0], value[2][3:0], 1'b1, 1'b0,
                 '0, '0);
          "rd":
          apb_op(where, 1'b0, value[0][ApbAddrWidth-1:0], '0, '0, 1'b0, 1'b1, value[1][31:0],
                 value[2][31:0]);
          "rderr": apb_op(where, 1'b0, value[0][ApbAddrWidth-1:0], '0, '0, 1'b1, 1'b0, '0, '0);
          "poll": poll(where, value[0][ApbAddrWidth-1:0], value[1][31:0], value[2][31:0]);
          "wait": wait_clocks(args[0].atoi());
          "gap": if (valid_chain(chain, where)) tx[chain].gap_percent = args[1].atoi();
          "bp": if (valid_chain(chain, where)) dac[chain].bp_percent = args[1].atoi();
          "expect": begin
            if (valid_chain(
                    chain, where
                ) && read_items(
                    data_file("dac", args[1], chain), items
                )) begin
              dac[chain].expect_file(items);
              obs.mark_dac(chain);
            end
          end
          "expectsw": begin
            if (valid_chain(
                    chain, where
                ) && read_items(
                    data_file("dac", args[1], chain), items
                ) && read_items(
                    $sformatf("%s/dac_%s_%0d.alt.hex", case_dir, args[1], chain), items_after
                )) begin
              dac[chain].expect_switch(items, items_after, longint'(args[2].atoi()),
                                       longint'(args[3].atoi()));
              obs.mark_dac(chain);
            end
          end
          "tx": begin
            if (valid_chain(
                    chain, where
                ) && read_items(
                    data_file("tx", args[1], chain), items
                )) begin
              tx[chain].mark();
              obs.mark_tx(chain);
              tx[chain].load(items);
            end
          end
          "waitin": if (valid_chain(chain, where)) wait_inputs(where, chain, args[1].atoi());
          "waitdac": if (valid_chain(chain, where)) wait_dac(where, chain, args[1].atoi());
          "bpat":
          if (valid_chain(chain, where))
            dac[chain].add_stall(longint'(args[1].atoi()), args[2].atoi());
          "obsfault": begin
            if (valid_chain(chain, where)) begin
              if (parse_fault(args[1], fault) && fault < FaultStall)
                obs.add_input_fault(chain, fault, longint'(args[2].atoi()), args[3].atoi());
              else lbg_tb_log::error($sformatf("%s: unknown fault %s", where, args[1]));
            end
          end
          "wrlat": begin
            chain = int'(value[2]);
            if (valid_chain(chain, where)) begin
              if (!obs.latency_known[chain])
                lbg_tb_log::error($sformatf("%s: no DAC beat of chain %0d yet", where, chain));
              apb_op(where, 1'b1, value[0][ApbAddrWidth-1:0],
                     value[1][31:0] + 32'(obs.latency[chain]), 4'hF, 1'b0, 1'b0, '0, '0);
            end
          end
          "beamready": begin
            #(SettleDelay);
            if (valid_chain(chain, where) && vif.s_axis_beam_tready[chain] !== value[1][0])
              lbg_tb_log::error($sformatf(
                                "%s: s_axis_beam_tready[%0d] %b, expected %b",
                                where,
                                chain,
                                vif.s_axis_beam_tready[chain],
                                value[1][0]
                                ));
          end
          "obsplay": begin
            if (valid_chain(
                    chain, where
                ) && read_play(
                    $sformatf("%s/obs_%s.hex", case_dir, args[1]), items, present
                )) begin
              obs.plays[chain].start(args[2].atoi(), PortWidth'(args[3].atoi()), items, present);
              for (int k = 4; k < 10 && args[k] != ""; k += 2) begin
                if (parse_fault(args[k], fault))
                  obs.plays[chain].add_fault(fault, longint'(args[k+1].atoi()));
                else lbg_tb_log::error($sformatf("%s: unknown fault %s", where, args[k]));
              end
            end
          end
          "obsport":
          if (valid_chain(chain, where)) obs.plays[chain].port = PortWidth'(args[1].atoi());
          "obsfill": begin
            obs.fill_tid = ChainIdWidth'(args[0].atoi());
            obs.fill_percent = args[1].atoi();
          end
          "rdmem": read_memory(where, value[0][ApbAddrWidth-1:0], args[1]);
          "beam": begin
            if (valid_chain(chain, where) && read_items(data_file("beam", args[1], chain), items))
              beam[chain].load(items);
          end
          "cmd": if (valid_chain(chain, where)) beam[chain].push(value[1]);
          "drain": if (valid_chain(chain, where)) wait_drain(where, chain);
          "waittx": if (valid_chain(chain, where)) wait_tx(where, chain);
          "irq": begin
            #(SettleDelay);
            if (vif.irq !== value[0][0])
              lbg_tb_log::error($sformatf("%s: irq %b, expected %b", where, vif.irq, value[0][0]));
          end
          "reset": apply_reset(args[0].atoi());
          "rstapb": begin
            apb.start(value[0][0], value[1][ApbAddrWidth-1:0], value[2][31:0], args[3].atoi());
            apply_reset(args[4].atoi());
          end
          "obs": begin
            if (read_obs($sformatf("%s/obs_%s.hex", case_dir, args[0]), obs_beats))
              foreach (obs_beats[k]) obs.beats.push_back(obs_beats[k]);
          end
          "dump": begin
            if (valid_chain(chain, where))
              dac[chain].dump_open($sformatf("%s/out_%s_%0d.hex", out_dir, args[1], chain));
          end
          "plant": begin
            if (valid_chain(chain, where)) begin
              plant = new(chain, args[1].atoi());
              obs.plant_attach(chain, plant, args[2].atoi());
            end
          end
          "plantbeam": if (plant_ready(chain, where)) obs.plants[chain].point(args[1].atoi());
          "plantsched": if (plant_ready(chain, where)) obs.plants[chain].follow_schedule();
          "plantport": if (plant_ready(chain, where)) obs.plants[chain].select(args[1].atoi());
          "plantgain": begin
            if (plant_ready(chain, where))
              obs.plants[chain].set_gain(args[1].atoi(), args[2].atoi(), args[3].atoreal());
          end
          "plantdelay":
          if (plant_ready(chain, where)) obs.plants[chain].set_loop_delay(args[1].atoreal());
          "plantsave":
          if (plant_ready(chain, where))
            obs.plants[chain].save(out_file("plant", args[1], chain, "txt"));
          "plantprobe": begin
            if (plant_ready(chain, where)) begin
              if (args[1] == "-") obs.plants[chain].probe_close();
              else
                obs.plants[chain].probe_open(out_file("ports", args[1], chain, "txt"), out_file(
                                             "adc", args[1], chain, "txt"));
            end
          end
          "adc": begin
            if (args[0] == "-") obs.adc_select(-1);
            else if (plant_ready(chain, where)) obs.adc_select(chain);
          end
          "mlrec":
          if (plant_ready(chain, where))
            obs.plants[chain].record_open(out_file("ml", args[1], chain, "txt"));
          "mlstop": if (plant_ready(chain, where)) obs.plants[chain].record_close();
          "histstart": if (plant_ready(chain, where)) obs.plants[chain].history_start();
          "histwrite":
          if (plant_ready(chain, where))
            write_history(chain, out_file("hist", args[1], chain, "txt"));
          "dacfree": if (valid_chain(chain, where)) dac[chain].free_run(args[1].atoi() != 0);
          "fw": firmware.run(where, args);
          "refuse": begin
            if (valid_chain(chain, where)) begin
              if (lbg_tb_force_pkg::parse_op(args[1], lbg_tb_force_pkg::refuse_op[chain])) begin
                lbg_tb_force_pkg::refuse_left[chain] = args[2].atoi();
                lbg_tb_force_pkg::refuse_skip[chain] = args[3].atoi();
              end else lbg_tb_log::error($sformatf("%s: unknown store op %s", where, args[1]));
            end
          end
          "refused": begin
            if (valid_chain(chain, where) && lbg_tb_force_pkg::refused[chain] != args[1].atoi())
              lbg_tb_log::error($sformatf(
                                "%s: %0d ops refused by force on chain %0d, expected %s",
                                where,
                                lbg_tb_force_pkg::refused[chain],
                                chain,
                                args[1]
                                ));
          end
          "hold": begin
            if (valid_chain(chain, where)) begin
              if (lbg_tb_force_pkg::parse_control_op(
                      args[1], lbg_tb_force_pkg::hold_op[chain]
                  )) begin
                lbg_tb_force_pkg::hold_left[chain]   = 1;
                lbg_tb_force_pkg::hold_clocks[chain] = args[2].atoi();
                lbg_tb_force_pkg::hold_skip[chain]   = args[3].atoi();
                if (lbg_tb_force_pkg::hold_clocks[chain] == 0)
                  lbg_tb_log::error($sformatf("%s: a hold lasts at least one clock", where));
              end else lbg_tb_log::error($sformatf("%s: unknown control op %s", where, args[1]));
            end
          end
          "waithold": if (valid_chain(chain, where)) wait_hold(where, chain);
          "holding": begin
            #(SettleDelay);
            if (valid_chain(chain, where) && lbg_tb_force_pkg::holding[chain] != value[1][0])
              lbg_tb_log::error($sformatf(
                                "%s: store port of chain %0d %s, expected %s",
                                where,
                                chain,
                                lbg_tb_force_pkg::holding[chain] ? "held" : "not held",
                                value[1][0] ? "held" : "not held"
                                ));
          end
          "held": begin
            if (valid_chain(chain, where) && lbg_tb_force_pkg::held[chain] != args[1].atoi())
              lbg_tb_log::error($sformatf(
                                "%s: %0d ops of chain %0d held by force, expected %s",
                                where,
                                lbg_tb_force_pkg::held[chain],
                                chain,
                                args[1]
                                ));
          end
          "wrat":
          write_at(where, args[0], args[1].atoi(), value[2][ApbAddrWidth-1:0], value[3][31:0]);
          "evat": check_after(where, args[0], args[1].atoi());
          "pulse": begin
            bit found;
            wait_pulse(where, args[0], found);
          end
          "pulsedac": if (valid_chain(chain, where)) wait_dac_pulse(where, chain, args[1].atoi());
          "txgap":
          if (valid_chain(chain, where))
            tx[chain].add_gap(longint'(args[1].atoi()), args[2].atoi());
          "wrfrom":
          write_from(where, args[0].atoi(), value[1][ApbAddrWidth-1:0], value[2][31:0], 1'b0);
          "wrfromerr":
          write_from(where, args[0].atoi(), value[1][ApbAddrWidth-1:0], value[2][31:0], 1'b1);
          "winat": begin
            if (valid_chain(chain, where))
              check_window(where, chain, value[1][ApbAddrWidth-1:0], longint'(args[2].atoi()),
                           args[3] == "" ? -1 : longint'(args[3].atoi()));
          end
          "opsmark": begin
            if (valid_chain(chain, where))
              for (int k = 0; k < 8; k++) lbg_tb_force_pkg::store_ops[chain][k] = 0;
          end
          "opsseen": begin
            if (valid_chain(chain, where)) begin
              if (!lbg_tb_force_pkg::parse_control_op(args[1], store_op))
                lbg_tb_log::error($sformatf("%s: unknown control op %s", where, args[1]));
              else if (lbg_tb_force_pkg::store_ops[chain][store_op] != args[2].atoi())
                lbg_tb_log::error($sformatf(
                                  "%s: %0d %s requests at the store of chain %0d, expected %s",
                                  where,
                                  lbg_tb_force_pkg::store_ops[chain][store_op],
                                  args[1],
                                  chain,
                                  args[2]
                                  ));
            end
          end
          "opsafter": begin
            if (valid_chain(chain, where)) check_arrivals(where, chain, args[1], args[2].atoi());
          end
          "opsat": begin
            if (valid_chain(chain, where)) begin
              longint clocks[$];
              for (int k = 2; k < 11; k++) if (args[k] != "") clocks.push_back(args[k].atoi());
              check_arrivals_at(where, chain, args[1], clocks);
            end
          end
          "opsfrom": begin
            if (valid_chain(chain, where))
              check_arrival_from(where, chain, args[1], args[2], args[3].atoi());
          end
          "opsorder": begin
            if (valid_chain(chain, where)) check_order(where, chain, args[1], args[2]);
          end
          "end": begin
            wait_feeders(where);
            wait_drain(where, -1);
            wait_clocks(EndSettleClocks);
            close_plants();
            for (int c = 0; c < NumChains; c++) dac[c].dump_close();
            lbg_tb_log::finish("");
            return;
          end
          default: lbg_tb_log::error($sformatf("%s: unknown operation %s", where, op));
        endcase
      end
      lbg_tb_log::finish($sformatf("%s has no end operation", script_name));
    endtask
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
