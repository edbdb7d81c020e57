// Unit testbench of lbg_magnitude and lbg_recip against the Python model
module tb_recip;
  import lbg_pkg::*;

  localparam int unsigned MaxCases = 65536;
  localparam int unsigned RecipEntryWidth = 32 + 2 * (RecipMantWidth + 2 + 8);
  localparam int unsigned MagEntryWidth = 48;

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  logic                          advance = 1'b0;
  logic    [               31:0] operand = '0;
  lbg_iq_t                       in_data = '0;

  logic    [ RecipMantWidth-1:0] recip_mant;
  logic    [RecipShiftWidth-1:0] recip_shift;
  logic    [ RecipMantWidth-1:0] rsqrt_mant;
  logic    [RecipShiftWidth-1:0] rsqrt_shift;
  logic    [       MagWidth-1:0] mag;

  always #1 clk = ~clk;

  lbg_recip #(
      .Rsqrt(1'b0)
  ) u_recip (
      .clk     (clk),
      .rst_n   (rst_n),
      .advance (advance),
      .operand (operand),
      .mantissa(recip_mant),
      .shift   (recip_shift)
  );

  lbg_recip #(
      .Rsqrt(1'b1)
  ) u_rsqrt (
      .clk     (clk),
      .rst_n   (rst_n),
      .advance (advance),
      .operand (operand),
      .mantissa(rsqrt_mant),
      .shift   (rsqrt_shift)
  );

  lbg_magnitude u_magnitude (
      .clk    (clk),
      .rst_n  (rst_n),
      .advance(advance),
      .in_data(in_data),
      .out_mag(mag)
  );

  logic [RecipEntryWidth-1:0] recip_cases[MaxCases];
  logic [MagEntryWidth-1:0] mag_cases[MaxCases];
  int unsigned recip_sent[$];
  int unsigned mag_sent[$];
  int unsigned num_cases;
  int unsigned errors;
  int unsigned checks;

  // Expected fields of one vector
  function automatic logic [RecipMantWidth-1:0] want_mant(int unsigned n, bit rsqrt);
    logic [RecipEntryWidth-1:0] entry;
    entry = recip_cases[n];
    return rsqrt ? entry[27:8] : entry[55:36];
  endfunction

  function automatic logic [RecipShiftWidth-1:0] want_shift(int unsigned n, bit rsqrt);
    logic [RecipEntryWidth-1:0] entry;
    entry = recip_cases[n];
    return rsqrt ? entry[7:0] : entry[35:28];
  endfunction

  task automatic check_recip(int unsigned n);
    checks++;
    if (recip_mant !== want_mant(n, 1'b0) || recip_shift !== want_shift(n, 1'b0)) begin
      errors++;
      if (errors < 10) begin
        $display("recip(%08h): got %05h/%0d, want %05h/%0d", recip_cases[n][87:56], recip_mant,
                 recip_shift, want_mant(n, 1'b0), want_shift(n, 1'b0));
      end
    end
    if (rsqrt_mant !== want_mant(n, 1'b1) || rsqrt_shift !== want_shift(n, 1'b1)) begin
      errors++;
      if (errors < 10) begin
        $display("rsqrt(%08h): got %05h/%0d, want %05h/%0d", recip_cases[n][87:56], rsqrt_mant,
                 rsqrt_shift, want_mant(n, 1'b1), want_shift(n, 1'b1));
      end
    end
  endtask

  task automatic check_mag(int unsigned m);
    checks++;
    if (mag !== mag_cases[m][14:0]) begin
      errors++;
      if (errors < 10) begin
        $display("magnitude(%08h): got %0d, want %0d", mag_cases[m][47:16], mag,
                 mag_cases[m][14:0]);
      end
    end
  endtask

  initial begin
    string dir;
    int unsigned next;
    int unsigned seed;
    int unsigned advance_percent;
    logic [RecipMantWidth-1:0] hold_mant;
    logic [MagWidth-1:0] hold_mag;

    if (!$value$plusargs("cases=%s", dir)) begin
      $fatal(1, "missing +cases=<folder>");
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $readmemh({dir, "/recip_cases.hex"}, recip_cases);
    $readmemh({dir, "/mag_cases.hex"}, mag_cases);
    if (!$value$plusargs("count=%d", num_cases) || num_cases == 0 || num_cases > MaxCases) begin
      $fatal(1, "missing or bad +count=<vectors>");
    end

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Random advance pattern, busier in the second half
    next   = 0;
    errors = 0;
    checks = 0;
    while (next < num_cases + RecipLatency + MagLatency) begin
      advance_percent = (next < num_cases / 2) ? 60 : 95;
      advance = ($urandom_range(99) < advance_percent);
      operand = recip_cases[next%num_cases][87:56];
      in_data = mag_cases[next%num_cases][47:16];
      hold_mant = recip_mant;
      hold_mag = mag;
      @(posedge clk);
      @(negedge clk);
      if (advance) begin
        recip_sent.push_back(next % num_cases);
        mag_sent.push_back(next % num_cases);
        next++;
        if (recip_sent.size() >= RecipLatency) begin
          check_recip(recip_sent.pop_front());
        end
        if (mag_sent.size() >= MagLatency) begin
          check_mag(mag_sent.pop_front());
        end
      end else if (recip_mant !== hold_mant || mag !== hold_mag) begin
        errors++;
        $display("output moved without advance");
      end
    end

    $display("tb_recip: %0d vectors, %0d checks, %0d errors", num_cases, checks, errors);
    if (errors != 0 || checks == 0) begin
      $fatal(1, "FAIL");
    end
    $display("PASS");
    $finish;
  end

endmodule
