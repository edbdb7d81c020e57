// Top-level testbench of lbg_top, one binary per build runs any case
module lbg_tb;
  import lbg_pkg::*;
  import lbg_tb_pkg::*;

  localparam int unsigned DefaultTestTimeout = 2_000_000;
  localparam int unsigned DefaultOpTimeout = 200_000;
  localparam int unsigned PowerOnResetClocks = 8;
  localparam int unsigned PostResetClocks = 4;

  logic clk;

  initial clk = 1'b0;
  always #(ClockHalfPeriod) clk = ~clk;

  lbg_tb_if u_pins (.clk(clk));

  lbg_top u_dut (
      .clk               (clk),
      .rst_n             (u_pins.rst_n),
      .s_axis_tx_tvalid  (u_pins.s_axis_tx_tvalid),
      .s_axis_tx_tready  (u_pins.s_axis_tx_tready),
      .s_axis_tx_tdata   (u_pins.s_axis_tx_tdata),
      .s_axis_beam_tvalid(u_pins.s_axis_beam_tvalid),
      .s_axis_beam_tready(u_pins.s_axis_beam_tready),
      .s_axis_beam_tdata (u_pins.s_axis_beam_tdata),
      .m_axis_dac_tvalid (u_pins.m_axis_dac_tvalid),
      .m_axis_dac_tready (u_pins.m_axis_dac_tready),
      .m_axis_dac_tdata  (u_pins.m_axis_dac_tdata),
      .s_axis_obs_tvalid (u_pins.s_axis_obs_tvalid),
      .s_axis_obs_tready (u_pins.s_axis_obs_tready),
      .s_axis_obs_tdata  (u_pins.s_axis_obs_tdata),
      .s_axis_obs_tid    (u_pins.s_axis_obs_tid),
      .s_axis_obs_tuser  (u_pins.s_axis_obs_tuser),
      .paddr             (u_pins.paddr),
      .psel              (u_pins.psel),
      .penable           (u_pins.penable),
      .pwrite            (u_pins.pwrite),
      .pwdata            (u_pins.pwdata),
      .pstrb             (u_pins.pstrb),
      .pprot             (u_pins.pprot),
      .prdata            (u_pins.prdata),
      .pready            (u_pins.pready),
      .pslverr           (u_pins.pslverr),
      .irq               (u_pins.irq)
  );

  bind lbg_top lbg_top_chk u_top_chk (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_tx_tvalid  (s_axis_tx_tvalid),
      .s_axis_tx_tready  (s_axis_tx_tready),
      .s_axis_beam_tready(s_axis_beam_tready),
      .m_axis_dac_tvalid (m_axis_dac_tvalid),
      .m_axis_dac_tready (m_axis_dac_tready),
      .m_axis_dac_tdata  (m_axis_dac_tdata),
      .s_axis_obs_tready (s_axis_obs_tready),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq)
  );

  initial begin
    string case_path;
    string out_dir;
    int unsigned seed;
    int unsigned test_timeout;
    int unsigned op_timeout;
    lbg_case_player player;

    // Plusargs
    case_path = "";
    out_dir = "";
    seed = 1;
    test_timeout = DefaultTestTimeout;
    op_timeout = DefaultOpTimeout;
    void'($value$plusargs("case=%s", case_path));
    void'($value$plusargs("outdir=%s", out_dir));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("timeout=%d", test_timeout));
    void'($value$plusargs("optimeout=%d", op_timeout));
    lbg_tb_log::verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    lbg_tb_log::info(
        $sformatf("case %s, seed %0d, %s build", case_path, seed, SmallBuild ? "small" : "large"));

    // Power-on reset with every input idle. The reset is given a falling
    // edge before the first clock, because flops that start from random values
    // only see an asynchronous reset on its edge.
    u_pins.rst_n = 1'b1;
    player = new(u_pins, case_path, out_dir, op_timeout);
    player.start_drivers();
    if (case_path == "") lbg_tb_log::finish("no +case given");
    #(ClockQuarter);
    u_pins.rst_n = 1'b0;
    repeat (PowerOnResetClocks) @(posedge clk);
    #(ClockQuarter);
    u_pins.rst_n = 1'b1;
    repeat (PostResetClocks) @(posedge clk);

    // Test watchdog
    fork
      begin
        repeat (test_timeout) @(posedge clk);
        lbg_tb_log::finish($sformatf("test timeout after %0d clocks", test_timeout));
      end
    join_none

    player.run();
  end

endmodule
