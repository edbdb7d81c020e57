// Unit testbench of lbg_cfr, checked afterwards against the Python reference model
module tb_cfr;
  import lbg_pkg::*;

  localparam int unsigned MaxSamples = 1 << 20;
  localparam int unsigned WindowBase = 32'h01800;
  localparam int unsigned WindowTimeout = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic chain_cfr_clear = 1'b1;
  logic hb_cfr_valid = 1'b0;
  lbg_beat_t hb_cfr_data = '0;
  logic cfr_act_valid;
  lbg_beat_t cfr_act_data;
  logic [CfrStages-1:0] regs_cfr_enable = '0;
  logic [CfrStages-1:0][SampleWidth-1:0] regs_cfr_threshold = '1;
  lbg_win_req_t win_req = '0;
  lbg_win_rsp_t win_rsp;
  logic [CfrStages-1:0][1:0] drop_count;

  lbg_cfr dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .chain_cfr_clear     (chain_cfr_clear),
      .hb_cfr_valid        (hb_cfr_valid),
      .hb_cfr_data         (hb_cfr_data),
      .cfr_act_valid       (cfr_act_valid),
      .cfr_act_data        (cfr_act_data),
      .regs_cfr_enable     (regs_cfr_enable),
      .regs_cfr_threshold  (regs_cfr_threshold),
      .chain_cfr_win_req   (win_req),
      .cfr_chain_win_rsp   (win_rsp),
      .cfr_chain_drop_count(drop_count)
  );

  always #1 clk = ~clk;

  int unsigned cycle = 0;
  int log_fd;
  int errors = 0;
  logic [IqWidth-1:0] samples[MaxSamples];
  logic [IqWidth-1:0] pulse[PulseTaps+1];
  int unsigned sample_count;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && cfr_act_valid) begin
      $fwrite(log_fd, "O %0d %h\n", cycle, cfr_act_data);
    end
    if (rst_n && hb_cfr_valid) begin
      $fwrite(log_fd, "I %0d %h\n", cycle, hb_cfr_data);
    end
    if (rst_n && (drop_count != '0)) begin
      $fwrite(log_fd, "D %0d %0d %0d\n", cycle, drop_count[0], drop_count[CfrStages-1]);
    end
  end

  // Configuration as seen on the clock edge of the given cycle
  logic [CfrStages-1:0] last_enable = '0;
  logic [CfrStages-1:0][SampleWidth-1:0] last_threshold = '1;
  always @(posedge clk) begin
    if (regs_cfr_enable != last_enable || regs_cfr_threshold != last_threshold) begin
      $fwrite(log_fd, "C %0d %0d %0d %0d\n", cycle, regs_cfr_enable, regs_cfr_threshold[0],
              regs_cfr_threshold[CfrStages-1]);
      last_enable <= regs_cfr_enable;
      last_threshold <= regs_cfr_threshold;
    end
  end

  // Window access with a check on the response count and delay
  task automatic window(input bit write, input int unsigned tap, input logic [31:0] wdata,
                        output logic err, output logic [31:0] rdata, output int unsigned clocks);
    @(negedge clk);
    win_req.valid = 1'b1;
    win_req.write = write;
    win_req.addr  = ApbAddrWidth'(WindowBase + 4 * tap);
    win_req.wdata = wdata;
    @(negedge clk);
    win_req = '0;
    clocks  = 1;
    while (!win_rsp.valid) begin
      @(negedge clk);
      clocks++;
      if (clocks > WindowTimeout) begin
        $display("ERROR window access to tap %0d got no response", tap);
        errors++;
        break;
      end
    end
    err   = win_rsp.err;
    rdata = win_rsp.rdata;
    @(negedge clk);
    if (win_rsp.valid) begin
      $display("ERROR second window response for tap %0d", tap);
      errors++;
    end
  endtask

  initial begin
    string input_file;
    string pulse_file;
    string log_file;
    int unsigned seed;
    int unsigned gap_percent;
    int unsigned change_rate;
    int unsigned clear_at;
    int unsigned enable_init;
    int unsigned threshold0;
    int unsigned threshold1;
    int unsigned clocks;
    int unsigned worst_clocks;
    logic err;
    logic [31:0] rdata;
    int unsigned next;

    if (!$value$plusargs("input=%s", input_file)) $fatal(1, "missing +input");
    if (!$value$plusargs("pulse=%s", pulse_file)) $fatal(1, "missing +pulse");
    if (!$value$plusargs("log=%s", log_file)) $fatal(1, "missing +log");
    if (!$value$plusargs("samples=%d", sample_count)) $fatal(1, "missing +samples");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("change=%d", change_rate)) change_rate = 0;
    if (!$value$plusargs("clear_at=%d", clear_at)) clear_at = 0;
    if (!$value$plusargs("enable=%d", enable_init)) enable_init = 3;
    if (!$value$plusargs("t0=%d", threshold0)) threshold0 = 32767;
    if (!$value$plusargs("t1=%d", threshold1)) threshold1 = 32767;
    void'($urandom(seed));
    $readmemh(input_file, samples, 0, sample_count - 1);
    $readmemh(pulse_file, pulse);
    log_fd = $fopen(log_file, "w");

    // Reset and clear
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (6) @(negedge clk);
    chain_cfr_clear = 1'b0;

    // Pulse load and read back, tap 127 is ignored
    for (int t = 0; t <= PulseTaps; t++) begin
      window(1'b1, t, pulse[t], err, rdata, clocks);
      if (err) begin
        $display("ERROR pulse write to tap %0d refused", t);
        errors++;
      end

      // No enable has been set since reset, so the first access is not held
      if (t == 0 && clocks != 5) begin
        $display("ERROR first pulse write after reset answered in %0d clocks", clocks);
        errors++;
      end
    end
    for (int t = 0; t <= PulseTaps; t++) begin
      window(1'b0, t, '0, err, rdata, clocks);
      if (err || rdata != ((t == PulseTaps) ? 32'h0 : pulse[t])) begin
        $display("ERROR pulse read tap %0d: err %0d data %h, expected %h", t, err, rdata,
                 (t == PulseTaps) ? 32'h0 : pulse[t]);
        errors++;
      end
    end

    // Refused while enabled, then held until the pipeline is quiet
    regs_cfr_enable = 2'b10;
    repeat (3) @(negedge clk);
    window(1'b1, 5, 32'h12345678, err, rdata, clocks);
    if (!err) begin
      $display("ERROR pulse write accepted while enabled");
      errors++;
    end
    window(1'b0, 5, '0, err, rdata, clocks);
    if (!err || rdata != '0) begin
      $display("ERROR pulse read accepted while enabled");
      errors++;
    end
    regs_cfr_enable = '0;
    window(1'b0, 5, '0, err, rdata, clocks);
    worst_clocks = clocks;
    if (err || rdata != pulse[5] || clocks > 36 || clocks < 30) begin
      $display("ERROR pulse read after disable: err %0d data %h in %0d clocks", err, rdata, clocks);
      errors++;
    end
    window(1'b0, 6, '0, err, rdata, clocks);
    if (err || rdata != pulse[6] || clocks != 5) begin
      $display("ERROR quiet pulse read: err %0d data %h in %0d clocks", err, rdata, clocks);
      errors++;
    end
    $display("window: %0d clocks after disable, %0d when quiet", worst_clocks, clocks);

    // Stream with gaps and configuration changes
    regs_cfr_enable = enable_init[CfrStages-1:0];
    regs_cfr_threshold[0] = threshold0[SampleWidth-1:0];
    regs_cfr_threshold[CfrStages-1] = threshold1[SampleWidth-1:0];
    repeat (2) @(negedge clk);
    next = 0;
    while (next < sample_count) begin
      @(negedge clk);
      hb_cfr_valid = 1'b0;
      chain_cfr_clear = 1'b0;
      if (clear_at != 0 && next == clear_at) begin
        chain_cfr_clear = 1'b1;
        $fwrite(log_fd, "X %0d\n", cycle);
        clear_at = 0;
        continue;
      end
      if (change_rate != 0 && ($urandom % change_rate) == 0) begin
        case ($urandom % 4)
          0: regs_cfr_enable = CfrStages'($urandom);
          1: regs_cfr_threshold[0] = threshold0[SampleWidth-1:0] + SampleWidth'($urandom % 2048);
          2:
          regs_cfr_threshold[CfrStages-1] = threshold1[SampleWidth-1:0] -
                 SampleWidth'($urandom % 2048);
          default: regs_cfr_enable = enable_init[CfrStages-1:0];
        endcase
      end
      if (($urandom % 100) >= gap_percent) begin
        hb_cfr_valid = 1'b1;
        for (int l = 0; l < Lanes; l++) begin
          hb_cfr_data[l] = samples[next+l];
        end
        next += Lanes;
      end
    end
    @(negedge clk);
    hb_cfr_valid = 1'b0;
    repeat (200) @(negedge clk);
    $fwrite(log_fd, "E %0d %0d\n", cycle, errors);
    $fclose(log_fd);
    $display("tb_cfr: %0d errors", errors);
    $finish;
  end

endmodule
