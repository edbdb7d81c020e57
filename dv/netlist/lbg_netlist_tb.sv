// Top-level case on the synthesized lbg_top in Icarus, one chain, with the script operations
// that need no class of the top-level testbench
`timescale 1ns / 1ps
module lbg_netlist_tb;
  import lbg_pkg::*;

  localparam realtime ClockHalfPeriod = 1.017;
  localparam realtime Settle = ClockHalfPeriod / 2;
  localparam int unsigned ResetClocks = 8;
  localparam int unsigned PostResetClocks = 4;
  localparam int unsigned EndClocks = 200;
  localparam int unsigned MaxBeats = 65536;
  localparam int unsigned MaxCommands = 256;
  localparam int unsigned BeatWidth = IqWidth * Lanes;

  logic                                   clk;
  logic                                   rst_n;
  logic [   NumChains-1:0]                s_axis_tx_tvalid;
  logic [   NumChains-1:0]                s_axis_tx_tready;
  logic [   NumChains-1:0][  IqWidth-1:0] s_axis_tx_tdata;
  logic [   NumChains-1:0]                s_axis_beam_tvalid;
  logic [   NumChains-1:0]                s_axis_beam_tready;
  logic [   NumChains-1:0][         63:0] s_axis_beam_tdata;
  logic [   NumChains-1:0]                m_axis_dac_tvalid;
  logic [   NumChains-1:0]                m_axis_dac_tready;
  logic [   NumChains-1:0][BeatWidth-1:0] m_axis_dac_tdata;
  logic                                   s_axis_obs_tvalid;
  logic                                   s_axis_obs_tready;
  logic [   BeatWidth-1:0]                s_axis_obs_tdata;
  logic [ChainIdWidth-1:0]                s_axis_obs_tid;
  logic [             2:0]                s_axis_obs_tuser;
  logic [ApbAddrWidth-1:0]                paddr;
  logic                                   psel;
  logic                                   penable;
  logic                                   pwrite;
  logic [ApbDataWidth-1:0]                pwdata;
  logic [             3:0]                pstrb;
  logic [             2:0]                pprot;
  logic [ApbDataWidth-1:0]                prdata;
  logic                                   pready;
  logic                                   pslverr;
  logic                                   irq;

  lbg_top u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_tx_tvalid  (s_axis_tx_tvalid),
      .s_axis_tx_tready  (s_axis_tx_tready),
      .s_axis_tx_tdata   (s_axis_tx_tdata),
      .s_axis_beam_tvalid(s_axis_beam_tvalid),
      .s_axis_beam_tready(s_axis_beam_tready),
      .s_axis_beam_tdata (s_axis_beam_tdata),
      .m_axis_dac_tvalid (m_axis_dac_tvalid),
      .m_axis_dac_tready (m_axis_dac_tready),
      .m_axis_dac_tdata  (m_axis_dac_tdata),
      .s_axis_obs_tvalid (s_axis_obs_tvalid),
      .s_axis_obs_tready (s_axis_obs_tready),
      .s_axis_obs_tdata  (s_axis_obs_tdata),
      .s_axis_obs_tid    (s_axis_obs_tid),
      .s_axis_obs_tuser  (s_axis_obs_tuser),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq)
  );

  initial clk = 1'b0;
  always #(ClockHalfPeriod) clk = ~clk;

  int unsigned clocks;
  int unsigned errors;
  int unsigned op_timeout;
  string       case_dir;

  always @(posedge clk) clocks <= clocks + 1;

  task automatic fail(input string message);
    errors++;
    $display("FAIL at clock %0d: %s", clocks, message);
    $finish;
  endtask

  // Chain 0 streams
  logic        [  IqWidth-1:0] tx_mem       [   MaxBeats];
  int unsigned                 tx_count;
  int unsigned                 tx_index;
  logic        [         63:0] beam_mem     [MaxCommands];
  int unsigned                 beam_count;
  int unsigned                 beam_index;
  logic        [BeatWidth-1:0] dac_mem      [   MaxBeats];
  int unsigned                 dac_count;
  int unsigned                 dac_index;
  logic                        dac_expected;

  // Feeders and sink change pins on the falling edge, and a handshake seen a quarter clock later
  // is the one that the next rising edge takes
  always @(negedge clk) begin
    s_axis_tx_tvalid[0] = tx_index < tx_count;
    s_axis_tx_tdata[0] = tx_index < tx_count ? tx_mem[tx_index] : '0;
    s_axis_beam_tvalid[0] = beam_index < beam_count;
    s_axis_beam_tdata[0] = beam_index < beam_count ? beam_mem[beam_index] : '0;
    #(Settle);
    if (s_axis_tx_tvalid[0] && s_axis_tx_tready[0] === 1'b1) tx_index++;
    if (s_axis_beam_tvalid[0] && s_axis_beam_tready[0] === 1'b1) beam_index++;
    if (rst_n && m_axis_dac_tvalid[0] !== 1'b0) begin
      if (m_axis_dac_tvalid[0] !== 1'b1) begin
        fail("m_axis_dac_tvalid unknown");
      end else if (!dac_expected || dac_index >= dac_count) begin
        fail("DAC beat without an expectation");
      end else if (m_axis_dac_tdata[0] !== dac_mem[dac_index]) begin
        fail($sformatf(
             "DAC beat %0d is %h, expected %h", dac_index, m_axis_dac_tdata[0], dac_mem[dac_index]
             ));
      end else begin
        dac_index++;
      end
    end
  end

  // One hex word a line, a count of lines read
  task automatic load_tx(input string name);
    int file;
    file = $fopen({case_dir, "/tx_", name, "_0.hex"}, "r");
    if (file == 0) fail({"no tx_", name, "_0.hex"});
    tx_count = 0;
    tx_index = 0;
    while ($fscanf(file, "%h", tx_mem[tx_count]) == 1) tx_count++;
    $fclose(file);
  endtask

  task automatic load_beam(input string name);
    int file;
    file = $fopen({case_dir, "/beam_", name, "_0.hex"}, "r");
    if (file == 0) fail({"no beam_", name, "_0.hex"});
    beam_count = 0;
    beam_index = 0;
    while ($fscanf(file, "%h", beam_mem[beam_count]) == 1) beam_count++;
    $fclose(file);
  endtask

  task automatic load_dac(input string name);
    int file;
    file = $fopen({case_dir, "/dac_", name, "_0.hex"}, "r");
    if (file == 0) fail({"no dac_", name, "_0.hex"});
    dac_count = 0;
    dac_index = 0;
    while ($fscanf(file, "%h", dac_mem[dac_count]) == 1) dac_count++;
    $fclose(file);
    dac_expected = 1'b1;
  endtask

  // APB transfer from a falling edge, returning at the falling edge after its last clock
  task automatic apb(input logic write, input logic [ApbAddrWidth-1:0] addr,
                     input logic [ApbDataWidth-1:0] data, output logic [ApbDataWidth-1:0] rdata,
                     output logic error);
    int unsigned waited;
    paddr  = addr;
    pwrite = write;
    pwdata = data;
    pstrb  = 4'hF;
    psel   = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    #(Settle);
    while (pready !== 1'b1) begin
      if (waited == op_timeout) fail($sformatf("APB access to %h: no pready", addr));
      @(negedge clk);
      #(Settle);
      waited++;
    end
    rdata = prdata;
    error = pslverr;
    if (pslverr === 1'bx || pslverr === 1'bz)
      fail($sformatf("APB access to %h: pslverr unknown", addr));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  function automatic logic busy();
    return tx_index < tx_count || beam_index < beam_count ||
        (dac_expected && dac_index < dac_count);
  endfunction

  task automatic wait_drained();
    int unsigned waited;
    waited = 0;
    while (busy()) begin
      if (waited == op_timeout) begin
        fail($sformatf(
             "drain: %0d of %0d inputs, %0d of %0d DAC beats",
             tx_index,
             tx_count,
             dac_index,
             dac_count
             ));
      end
      @(negedge clk);
      waited++;
    end
  endtask

  // Script player
  task automatic run_script(input string path);
    int file;
    int fields;
    string line;
    string op;
    string name;
    int unsigned number;
    int unsigned chain;
    logic [ApbAddrWidth-1:0] addr;
    logic [ApbDataWidth-1:0] data;
    logic [ApbDataWidth-1:0] mask;
    logic [ApbDataWidth-1:0] rdata;
    logic error;

    file = $fopen(path, "r");
    if (file == 0) fail({"no script ", path});
    while ($fgets(
        line, file
    ) > 0) begin
      for (int k = 0; k < line.len(); k++) begin
        if (line.substr(k, k) == "#") begin
          line = line.substr(0, k - 1);
          break;
        end
      end
      op = "";
      fields = $sscanf(line, "%s", op);
      if (fields < 1 || op == "") continue;
      if (op == "wr" || op == "wrerr") begin
        void'($sscanf(line, "%s %h %h", op, addr, data));
        apb(1'b1, addr, data, rdata, error);
        if (error !== (op == "wrerr")) begin
          fail($sformatf("write %h: pslverr %b", addr, error));
        end
      end else if (op == "rd") begin
        void'($sscanf(line, "%s %h %h %h", op, addr, data, mask));
        apb(1'b0, addr, '0, rdata, error);
        if (error !== 1'b0) fail($sformatf("read %h: pslverr %b", addr, error));
        if ((rdata & mask) !== (data & mask)) begin
          fail($sformatf("read %h: %h, expected %h under mask %h", addr, rdata, data, mask));
        end
      end else if (op == "wait") begin
        void'($sscanf(line, "%s %d", op, number));
        repeat (number) @(negedge clk);
      end else if (op == "beam" || op == "tx" || op == "expect" || op == "drain") begin
        void'($sscanf(line, "%s %d %s", op, chain, name));
        if (chain != 0) fail({"chain other than 0: ", line});
        if (op == "beam") load_beam(name);
        if (op == "tx") load_tx(name);
        if (op == "expect") begin
          if (dac_expected && dac_index < dac_count) fail("expect with beats still due");
          load_dac(name);
        end
        if (op == "drain") wait_drained();
      end else if (op == "irq") begin
        void'($sscanf(line, "%s %d", op, number));
        if (irq !== number[0]) fail($sformatf("irq is %b, expected %0d", irq, number));
      end else if (op == "end") begin
        wait_drained();
        repeat (EndClocks) @(negedge clk);
        $display("PASS %s, %0d clocks, %0d DAC beats compared", path, clocks, dac_index);
        $finish;
      end else begin
        // An operation that this player does not have fails the run rather than being skipped
        fail({"operation not supported on the netlist: ", line});
      end
    end
    fail("script without end");
  endtask

  initial begin
    string path;

    clocks = 0;
    errors = 0;
    tx_count = 0;
    tx_index = 0;
    beam_count = 0;
    beam_index = 0;
    dac_count = 0;
    dac_index = 0;
    dac_expected = 1'b0;
    if (!$value$plusargs("case=%s", case_dir)) fail("no +case given");
    if (!$value$plusargs("optimeout=%d", op_timeout)) op_timeout = 200000;
    path = {case_dir, "/script.txt"};

    rst_n = 1'b1;
    s_axis_tx_tvalid = '0;
    s_axis_tx_tdata = '0;
    s_axis_beam_tvalid = '0;
    s_axis_beam_tdata = '0;
    m_axis_dac_tready = '1;
    s_axis_obs_tvalid = 1'b0;
    s_axis_obs_tdata = '0;
    s_axis_obs_tid = '0;
    s_axis_obs_tuser = '0;
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;

    #(ClockHalfPeriod / 2);
    rst_n = 1'b0;
    repeat (ResetClocks) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (PostResetClocks) @(negedge clk);

    run_script(path);
  end

endmodule
