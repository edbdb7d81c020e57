// Unit testbench of the GMP actuator, one stimulus line per clock, outputs logged per clock
module tb_gmp;
  import lbg_pkg::*;

  localparam int unsigned DrainClocks = 64;
  localparam int unsigned ResetClocks = 5;
  localparam int unsigned StimFields = 8;

  logic                                                   clk;
  logic                                                   rst_n;
  logic                                                   chain_act_clear;
  logic                                                   cfr_act_valid;
  lbg_beat_t                                              cfr_act_data;
  lbg_beat_sel_t                                          switcher_act_sel;
  lbg_lut_write_t                                         switcher_act_lut_write;
  logic           [NumBranches-1:0][BranchDelayWidth-1:0] regs_act_x_delay;
  logic           [NumBranches-1:0][BranchDelayWidth-1:0] regs_act_mag_delay;
  logic                                                   regs_act_bypass;
  logic                                                   act_blank_valid;
  lbg_beat_t                                              act_blank_data;
  logic           [      Lanes-1:0]                       act_blank_blank;
  logic           [            1:0]                       act_chain_sat_count;

  lbg_gmp_actuator u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .chain_act_clear       (chain_act_clear),
      .cfr_act_valid         (cfr_act_valid),
      .cfr_act_data          (cfr_act_data),
      .switcher_act_sel      (switcher_act_sel),
      .switcher_act_lut_write(switcher_act_lut_write),
      .regs_act_x_delay      (regs_act_x_delay),
      .regs_act_mag_delay    (regs_act_mag_delay),
      .regs_act_bypass       (regs_act_bypass),
      .act_blank_valid       (act_blank_valid),
      .act_blank_data        (act_blank_data),
      .act_blank_blank       (act_blank_blank),
      .act_chain_sat_count   (act_chain_sat_count)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  task automatic drive_idle();
    chain_act_clear        = 1'b0;
    cfr_act_valid          = 1'b0;
    cfr_act_data           = '0;
    switcher_act_sel       = '0;
    switcher_act_lut_write = '0;
    regs_act_x_delay       = '0;
    regs_act_mag_delay     = '0;
    regs_act_bypass        = 1'b0;
  endtask

  task automatic log_outputs(int fd, int cycle);
    if (act_blank_valid || (act_chain_sat_count != '0)) begin
      $fwrite(fd, "%0d %h %h %h %h\n", cycle, act_blank_valid, act_blank_data, act_blank_blank,
              act_chain_sat_count);
    end
  endtask

  initial begin
    string stim_path;
    string out_path;
    int stim_fd;
    int out_fd;
    int cycle;
    int fields;
    logic valid;
    lbg_beat_t data;
    lbg_beat_sel_t sel;
    lbg_lut_write_t lut_write;
    logic [NumBranches-1:0][BranchDelayWidth-1:0] x_delay;
    logic [NumBranches-1:0][BranchDelayWidth-1:0] mag_delay;
    logic bypass;
    logic clear;

    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("out=%s", out_path)) begin
      $fatal(1, "usage: +stim=FILE +out=FILE");
    end
    stim_fd = $fopen(stim_path, "r");
    out_fd  = $fopen(out_path, "w");
    if (stim_fd == 0 || out_fd == 0) begin
      $fatal(1, "cannot open %s or %s", stim_path, out_path);
    end

    // Reset
    drive_idle();
    rst_n = 1'b0;
    repeat (ResetClocks) @(negedge clk);
    rst_n = 1'b1;

    // One stimulus line per clock, outputs of the clock logged first
    cycle = 0;
    forever begin
      @(negedge clk);
      log_outputs(out_fd, cycle);
      fields = $fscanf(
          stim_fd,
          "%h %h %h %h %h %h %h %h\n",
          valid,
          data,
          sel,
          lut_write,
          x_delay,
          mag_delay,
          bypass,
          clear
      );
      if (fields != StimFields) begin
        break;
      end
      cfr_act_valid          = valid;
      cfr_act_data           = data;
      switcher_act_sel       = sel;
      switcher_act_lut_write = lut_write;
      regs_act_x_delay       = x_delay;
      regs_act_mag_delay     = mag_delay;
      regs_act_bypass        = bypass;
      chain_act_clear        = clear;
      cycle++;
    end

    // Drain
    cfr_act_valid = 1'b0;
    switcher_act_lut_write.valid = 1'b0;
    chain_act_clear = 1'b0;
    cycle++;
    repeat (DrainClocks) begin
      @(negedge clk);
      log_outputs(out_fd, cycle);
      cycle++;
    end

    $fclose(stim_fd);
    $fclose(out_fd);
    $display("tb_gmp: %0d clocks", cycle);
    $finish;
  end

endmodule
