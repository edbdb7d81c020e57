// Unit testbench of lbg_hb_interp against the Python model's vectors, both builds
module tb_hb;
  import lbg_pkg::*;
  import lbg_hb_coeffs_pkg::*;

  localparam int unsigned MaxCycles = 1 << 16;
  localparam int unsigned Latency = 6 + $clog2(HbUniqueTaps + 1);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic chain_hb_clear = 1'b0;
  logic chain_hb_valid = 1'b0;
  lbg_iq_t chain_hb_data = '0;
  logic hb_cfr_valid;
  lbg_beat_t hb_cfr_data;

  always #1 clk = ~clk;

  lbg_hb_interp u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .chain_hb_clear(chain_hb_clear),
      .chain_hb_valid(chain_hb_valid),
      .chain_hb_data (chain_hb_data),
      .hb_cfr_valid  (hb_cfr_valid),
      .hb_cfr_data   (hb_cfr_data)
  );

  logic [33:0] stimulus[MaxCycles];
  lbg_iq_t expected[2*MaxCycles];
  int unsigned due[$];

  initial begin
    string dir;
    int unsigned cycles;
    int unsigned samples;
    int unsigned cycle;
    int unsigned next_sample;
    int unsigned errors;
    int fd;
    logic odd_due;

    if (!$value$plusargs("cases=%s", dir)) begin
      $fatal(1, "missing +cases=<folder>");
    end
    fd = $fopen({dir, "/counts.txt"}, "r");
    if (fd == 0 || $fscanf(fd, "%d %d", cycles, samples) != 2) begin
      $fatal(1, "cannot read %s/counts.txt", dir);
    end
    $fclose(fd);
    if (cycles > MaxCycles || samples > 2 * MaxCycles || samples == 0) begin
      $fatal(1, "bad vector counts %0d %0d", cycles, samples);
    end
    $readmemh({dir, "/hb_stimulus.hex"}, stimulus);
    $readmemh({dir, "/hb_expected.hex"}, expected);

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    next_sample = 0;
    odd_due = 1'b0;
    errors = 0;
    for (cycle = 0; cycle < cycles; cycle++) begin
      chain_hb_clear = stimulus[cycle][33];
      chain_hb_valid = stimulus[cycle][32];
      chain_hb_data  = stimulus[cycle][31:0];
      if (chain_hb_valid) begin
        due.push_back(cycle + Latency);
      end
      @(posedge clk);
      @(negedge clk);

      // The odd sample of the small build, one clock after its even sample
      if (odd_due) begin
        odd_due = 1'b0;
        if (!hb_cfr_valid || hb_cfr_data[0] !== expected[next_sample]) begin
          errors++;
          if (errors < 10) begin
            $display("sample %0d: got %0b %08h, want %08h", next_sample, hb_cfr_valid,
                     hb_cfr_data[0], expected[next_sample]);
          end
        end
        next_sample++;
      end else if (due.size() != 0 && due[0] == cycle + 1) begin
        void'(due.pop_front());
        if (!hb_cfr_valid) begin
          errors++;
          $display("cycle %0d: output beat missing", cycle + 1);
        end
        for (int l = 0; l < Lanes; l++) begin
          if (hb_cfr_data[l] !== expected[next_sample]) begin
            errors++;
            if (errors < 10) begin
              $display("sample %0d: got %08h, want %08h", next_sample, hb_cfr_data[l],
                       expected[next_sample]);
            end
          end
          next_sample++;
        end
        odd_due = (Lanes == 1);
      end else if (hb_cfr_valid) begin
        errors++;
        $display("cycle %0d: unexpected output beat", cycle + 1);
      end
    end

    $display("tb_hb (Lanes = %0d): %0d cycles, %0d of %0d samples checked, %0d errors", Lanes,
             cycles, next_sample, samples, errors);
    if (errors != 0 || next_sample != samples) begin
      $fatal(1, "FAIL");
    end
    $display("PASS");
    $finish;
  end

endmodule
