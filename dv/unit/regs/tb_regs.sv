// Unit testbench of the register bank against the register table of the specification
module tb_regs;

  import lbg_pkg::*;

  localparam int unsigned NumTargets = NumChains + 2;
  localparam int unsigned CaptureTarget = NumChains;
  localparam int unsigned AdaptTarget = NumChains + 1;
  localparam int unsigned WinMaxLatency = 128;
  localparam int unsigned NumGlobalRegs = 9;
  localparam int unsigned NumChainRegs = 17;
  localparam int unsigned NumShadows = 8;
  localparam int unsigned NumCounters = 6;
  localparam int unsigned SpecChains = 4;
  localparam logic [31:0] MaxCount = 32'hFFFF_FFFF;

  typedef enum int {
    AccRw,
    AccRo,
    AccWo,
    AccW1c
  } access_e;

  typedef struct {
    string           name;
    int unsigned     offset;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;
  } reg_spec_t;

  typedef enum int {
    KindReg,
    KindWindow,
    KindError
  } kind_e;

  typedef struct {
    kind_e       kind;
    bit          chain_reg;
    int unsigned index;
    int unsigned chain;
    int unsigned target;
  } class_t;

  // Register table as written in the specification
  reg_spec_t        global_regs    [NumGlobalRegs];
  reg_spec_t        chain_regs     [ NumChainRegs];
  logic      [31:0] irq_bits;
  logic      [31:0] chain_bits;
  logic      [31:0] build_expected;

  function automatic reg_spec_t spec(string name, int unsigned offset, access_e access,
                                     logic [31:0] reset, logic [31:0] mask);
    reg_spec_t r;
    r.name   = name;
    r.offset = offset;
    r.access = access;
    r.reset  = reset;
    r.mask   = mask;
    return r;
  endfunction

  initial begin
    irq_bits = 32'h01FF_0000;
    for (int c = 0; c < NumChains; c++) begin
      irq_bits[4*c+:4] = 4'hF;
    end
    chain_bits = (32'd1 << NumChains) - 1;
    build_expected = NumChains | (Lanes << 4) | (NumBeams << 8) | (NumSlots << 16);
    global_regs[0] = spec("ID", 'h000, AccRo, 32'h4C42_4744, 0);
    global_regs[1] = spec("VERSION", 'h004, AccRo, 32'h0001_0000, 0);
    global_regs[2] = spec("BUILD", 'h008, AccRo, build_expected, 0);
    global_regs[3] = spec("SCRATCH", 'h00C, AccRw, 0, 32'hFFFF_FFFF);
    global_regs[4] = spec("CHAIN_ENABLE", 'h010, AccRw, 0, chain_bits);
    global_regs[5] = spec("COMMIT", 'h014, AccWo, 0, chain_bits);
    global_regs[6] = spec("COUNTER_CLEAR", 'h018, AccWo, 0, chain_bits);
    global_regs[7] = spec("IRQ_STATUS", 'h020, AccW1c, 0, irq_bits);
    global_regs[8] = spec("IRQ_ENABLE", 'h024, AccRw, 0, irq_bits);
    chain_regs[0] = spec("CFR_CTRL", 'h000, AccRw, 0, 32'h3);
    chain_regs[1] = spec("CFR_THRESH0", 'h004, AccRw, 32'h7FFF, 32'hFFFF);
    chain_regs[2] = spec("CFR_THRESH1", 'h008, AccRw, 32'h7FFF, 32'hFFFF);
    chain_regs[3] = spec("DPD_CTRL", 'h00C, AccRw, 0, 32'h1);
    chain_regs[4] = spec("GMP_X_DELAY", 'h010, AccRw, 32'h2100_3210, 32'h7777_7777);
    chain_regs[5] = spec("GMP_MAG_DELAY", 'h014, AccRw, 32'h0021_3210, 32'h7777_7777);
    chain_regs[6] = spec("CAP_SETTLE", 'h018, AccRw, 0, 32'hFFFF);
    chain_regs[7] = spec("CAP_DELAY", 'h01C, AccRw, 0, 32'hFFFF);
    chain_regs[8] = spec("STATUS", 'h100, AccRo, 0, 0);
    chain_regs[9] = spec("SAMPLE_LO", 'h104, AccRo, 0, 0);
    chain_regs[10] = spec("SAMPLE_HI", 'h108, AccRo, 0, 0);
    chain_regs[11] = spec("SWITCH_COUNT", 'h110, AccRo, 0, 0);
    chain_regs[12] = spec("LATE_COUNT", 'h114, AccRo, 0, 0);
    chain_regs[13] = spec("INVALID_COUNT", 'h118, AccRo, 0, 0);
    chain_regs[14] = spec("CFR_DROP0_COUNT", 'h11C, AccRo, 0, 0);
    chain_regs[15] = spec("CFR_DROP1_COUNT", 'h120, AccRo, 0, 0);
    chain_regs[16] = spec("DPD_SAT_COUNT", 'h124, AccRo, 0, 0);
  end

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test
  logic               [ApbAddrWidth-1:0] paddr = '0;
  logic                                  psel = 1'b0;
  logic                                  penable = 1'b0;
  logic                                  pwrite = 1'b0;
  logic               [            31:0] pwdata = '0;
  logic               [             3:0] pstrb = '0;
  logic               [             2:0] pprot = '0;
  logic               [            31:0] prdata;
  logic                                  pready;
  logic                                  pslverr;
  logic                                  irq;
  lbg_chain_cfg_t     [   NumChains-1:0] regs_chain_cfg;
  logic               [   NumChains-1:0] regs_chain_enable;
  lbg_chain_status_t  [   NumChains-1:0] chain_regs_status = '0;
  lbg_chain_event_t   [   NumChains-1:0] chain_regs_event = '0;
  lbg_win_req_t       [   NumChains-1:0] regs_chain_win_req;
  lbg_win_rsp_t       [   NumChains-1:0] chain_regs_win_rsp = '0;
  lbg_capture_event_t                    capture_regs_event = '0;
  lbg_win_req_t                          regs_capture_win_req;
  lbg_win_rsp_t                          capture_regs_win_rsp = '0;
  logic [lbg_reg_pkg::IrqLoopWidth-1:0] adapt_regs_irq = '0;
  lbg_win_req_t                          regs_adapt_win_req;
  lbg_win_rsp_t                          adapt_regs_win_rsp = '0;

  lbg_regs dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .regs_chain_cfg(regs_chain_cfg),
      .regs_chain_enable(regs_chain_enable),
      .chain_regs_status(chain_regs_status),
      .chain_regs_event(chain_regs_event),
      .regs_chain_win_req(regs_chain_win_req),
      .chain_regs_win_rsp(chain_regs_win_rsp),
      .capture_regs_event(capture_regs_event),
      .regs_capture_win_req(regs_capture_win_req),
      .capture_regs_win_rsp(capture_regs_win_rsp),
      .adapt_regs_irq(adapt_regs_irq),
      .regs_adapt_win_req(regs_adapt_win_req),
      .adapt_regs_win_rsp(adapt_regs_win_rsp)
  );

  bind lbg_regs lbg_apb_chk #(
      .WinMaxLatency(128)
  ) u_unit_apb_chk (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .regs_chain_win_req(regs_chain_win_req),
      .chain_regs_win_rsp(chain_regs_win_rsp),
      .regs_capture_win_req(regs_capture_win_req),
      .capture_regs_win_rsp(capture_regs_win_rsp),
      .regs_adapt_win_req(regs_adapt_win_req),
      .adapt_regs_win_rsp(adapt_regs_win_rsp)
  );

  // Bookkeeping
  int errors = 0;
  int checks = 0;
  int unsigned reset_gen = 0;
  int unsigned event_rate = 0;
  bit stim_status = 1'b0;

  task automatic fail(string msg);
    errors++;
    if (errors <= 30) $display("FAIL %0t: %s", $time, msg);
  endtask

  task automatic expect_eq(string what, logic [31:0] seen, logic [31:0] expected);
    checks++;
    if (seen !== expected) begin
      fail($sformatf("%s: seen 0x%08h expected 0x%08h", what, seen, expected));
    end
  endtask

  // Reference model of the specification
  logic               [31:0] model_scratch;
  logic               [31:0] model_chain_enable;
  logic               [31:0] model_irq_enable;
  logic               [31:0] model_irq_status;
  logic                      model_irq;
  logic               [31:0] model_shadow       [NumChains] [ NumShadows];
  logic               [31:0] model_active       [NumChains] [ NumShadows];
  logic               [31:0] model_count        [NumChains] [NumCounters];
  logic               [15:0] model_sample_hi    [NumChains];
  lbg_chain_event_t          model_event_d      [NumChains];
  lbg_capture_event_t        model_capture_d;
  logic               [lbg_reg_pkg::IrqLoopWidth-1:0] model_adapt_irq_d;

  // Actions that land on the next clock edge
  bit                        pending_write;
  int unsigned               pending_index;
  bit                        pending_chain_reg;
  int unsigned               pending_chain;
  logic               [31:0] pending_data;
  logic               [31:0] pending_mask;
  bit                        pending_latch      [NumChains];

  function automatic logic [31:0] byte_mask(logic [3:0] strb);
    logic [31:0] m;
    for (int b = 0; b < 4; b++) m[8*b+:8] = {8{strb[b]}};
    return m;
  endfunction

  function automatic logic [31:0] sat_add(logic [31:0] a, int unsigned inc);
    longint unsigned s;
    s = longint'(a) + inc;
    return s > longint'(MaxCount) ? MaxCount : s[31:0];
  endfunction

  task automatic model_reset();
    model_scratch = 0;
    model_chain_enable = 0;
    model_irq_enable = 0;
    model_irq_status = 0;
    model_irq = 0;
    model_capture_d = '0;
    model_adapt_irq_d = '0;
    pending_write = 0;
    for (int c = 0; c < NumChains; c++) begin
      for (int r = 0; r < NumShadows; r++) begin
        model_shadow[c][r] = chain_regs[r].reset;
        model_active[c][r] = chain_regs[r].reset;
      end
      for (int i = 0; i < NumCounters; i++) model_count[c][i] = 0;
      model_sample_hi[c] = 0;
      model_event_d[c]   = '0;
      pending_latch[c]   = 0;
    end
  endtask

  function automatic logic [31:0] event_irq_bits();
    logic [31:0] s;
    s = 0;
    for (int c = 0; c < NumChains; c++) begin
      s[4*c+0] = model_event_d[c].late;
      s[4*c+1] = model_event_d[c].invalid_beam;
      s[4*c+2] = |model_event_d[c].cfr_drop_count;
      s[4*c+3] = |model_event_d[c].dpd_sat_count;
    end
    s[16] = model_capture_d.complete;
    s[17] = model_capture_d.rejected;
    s[18] = model_capture_d.declined;
    s[lbg_reg_pkg::IrqLoopLsb+:lbg_reg_pkg::IrqLoopWidth] = model_adapt_irq_d;
    return s;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      logic [31:0] clear;
      logic [31:0] commit;
      logic [31:0] zero;
      clear = 0;
      commit = 0;
      zero = 0;
      model_irq = |(model_irq_status & model_irq_enable);
      if (pending_write && !pending_chain_reg) begin
        unique case (global_regs[pending_index].name)
          "SCRATCH":
          model_scratch = (model_scratch & ~pending_mask) | (pending_data & pending_mask);
          "CHAIN_ENABLE":
          model_chain_enable = ((model_chain_enable & ~pending_mask) | (pending_data & pending_mask)) & chain_bits;
          "IRQ_ENABLE":
          model_irq_enable = ((model_irq_enable & ~pending_mask) | (pending_data & pending_mask)) & irq_bits;
          "IRQ_STATUS": clear = pending_data & pending_mask;
          "COMMIT": commit = pending_data & pending_mask & chain_bits;
          "COUNTER_CLEAR": zero = pending_data & pending_mask & chain_bits;
          default: ;
        endcase
      end
      if (pending_write && pending_chain_reg) begin
        model_shadow[pending_chain][pending_index] = ((model_shadow[pending_chain][pending_index] & ~pending_mask) | (pending_data & pending_mask)) &
            chain_regs[pending_index].mask;
      end
      model_irq_status = ((model_irq_status & ~clear) | event_irq_bits()) & irq_bits;
      for (int c = 0; c < NumChains; c++) begin
        if (commit[c]) begin
          for (int r = 0; r < NumShadows; r++) model_active[c][r] = model_shadow[c][r];
        end
        if (zero[c]) begin
          for (int i = 0; i < NumCounters; i++) model_count[c][i] = 0;
        end else begin
          model_count[c][0] = sat_add(model_count[c][0], model_event_d[c].switched);
          model_count[c][1] = sat_add(model_count[c][1], model_event_d[c].late);
          model_count[c][2] = sat_add(model_count[c][2], model_event_d[c].invalid_beam);
          model_count[c][3] = sat_add(model_count[c][3], model_event_d[c].cfr_drop_count[0]);
          model_count[c][4] = sat_add(model_count[c][4], model_event_d[c].cfr_drop_count[1]);
          model_count[c][5] = sat_add(model_count[c][5], model_event_d[c].dpd_sat_count);
        end
        if (pending_latch[c]) model_sample_hi[c] = chain_regs_status[c].sample_num[47:32];
        pending_latch[c] = 0;
        model_event_d[c] = chain_regs_event[c];
      end
      model_capture_d = capture_regs_event;
      model_adapt_irq_d = adapt_regs_irq;
      pending_write   = 0;
    end
  end

  function automatic logic [31:0] status_view(lbg_chain_status_t s);
    logic [31:0] v;
    v = 0;
    v[4:0] = s.active_beam;
    v[5] = s.active_valid;
    v[6] = s.active_half;
    v[11:8] = s.queue_level;
    v[12] = s.preload_busy;
    v[20:16] = s.active_slot;
    return v;
  endfunction

  function automatic logic [31:0] model_read(bit chain_reg, int unsigned index, int unsigned c);
    if (!chain_reg) begin
      unique case (global_regs[index].name)
        "SCRATCH": return model_scratch;
        "CHAIN_ENABLE": return model_chain_enable;
        "IRQ_STATUS": return model_irq_status;
        "IRQ_ENABLE": return model_irq_enable;
        "COMMIT", "COUNTER_CLEAR": return 0;
        default: return global_regs[index].reset;
      endcase
    end
    if (index < NumShadows) return model_shadow[c][index];
    unique case (chain_regs[index].name)
      "STATUS": return status_view(chain_regs_status[c]);
      "SAMPLE_LO": return chain_regs_status[c].sample_num[31:0];
      "SAMPLE_HI": return 32'(model_sample_hi[c]);
      default: return model_count[c][index-11];
    endcase
  endfunction

  // Expected configuration at the chain ports
  function automatic lbg_chain_cfg_t expected_cfg(int unsigned c);
    lbg_chain_cfg_t cfg;
    cfg.cfr_enable = model_active[c][0][1:0];
    cfg.cfr_threshold[0] = model_active[c][1][15:0];
    cfg.cfr_threshold[1] = model_active[c][2][15:0];
    cfg.dpd_bypass = model_active[c][3][0];
    for (int b = 0; b < NumBranches; b++) begin
      cfg.gmp_x_delay[b]   = model_active[c][4][4*b+:3];
      cfg.gmp_mag_delay[b] = model_active[c][5][4*b+:3];
    end
    cfg.capture_settle = model_active[c][6][15:0];
    cfg.capture_delay  = model_active[c][7][15:0];
    return cfg;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      checks++;
      if (irq !== model_irq) fail($sformatf("irq seen %0b expected %0b", irq, model_irq));
      if (32'(regs_chain_enable) !== model_chain_enable) begin
        fail($sformatf(
             "regs_chain_enable seen %0h expected %0h", regs_chain_enable, model_chain_enable));
      end
      for (int c = 0; c < NumChains; c++) begin
        if (regs_chain_cfg[c] !== expected_cfg(c)) begin
          fail($sformatf(
               "regs_chain_cfg[%0d] seen %h expected %h", c, regs_chain_cfg[c], expected_cfg(c)));
        end
      end
    end
  end

  // Status and event stimulus
  always @(posedge clk) begin
    for (int c = 0; c < NumChains; c++) begin
      if (stim_status) begin
        chain_regs_status[c].sample_num <= chain_regs_status[c].sample_num +
            (($urandom % 64 == 0) ? {$urandom, $urandom} : 48'(Lanes));
        chain_regs_status[c].active_beam <= 5'($urandom);
        chain_regs_status[c].active_slot <= 5'($urandom);
        chain_regs_status[c].active_valid <= 1'($urandom);
        chain_regs_status[c].active_half <= 1'($urandom);
        chain_regs_status[c].queue_level <= 4'($urandom);
        chain_regs_status[c].preload_busy <= 1'($urandom);
      end
      if (event_rate != 0 && $urandom % 100 < event_rate) begin
        chain_regs_event[c] <= lbg_chain_event_t'($bits(lbg_chain_event_t)'($urandom));
      end else begin
        chain_regs_event[c] <= '0;
      end
    end
    if (event_rate != 0 && $urandom % 100 < event_rate) begin
      capture_regs_event <= lbg_capture_event_t'($bits(lbg_capture_event_t)'($urandom));
    end else begin
      capture_regs_event <= '0;
    end
    if (event_rate != 0 && $urandom % 100 < event_rate) begin
      adapt_regs_irq <= lbg_reg_pkg::IrqLoopWidth'($urandom);
    end else begin
      adapt_regs_irq <= '0;
    end
  end

  // Window units
  int unsigned         win_count         [NumTargets];
  lbg_win_req_t        win_last_req      [NumTargets];
  int unsigned         win_last_delay    [NumTargets];
  logic         [31:0] win_last_rdata    [NumTargets];
  logic                win_last_err      [NumTargets];
  logic         [31:0] win_mem           [NumTargets] [logic [19:0]];
  int unsigned         win_long_rate = 5;

  function automatic lbg_win_req_t target_req(int unsigned t);
    if (t == AdaptTarget) return regs_adapt_win_req;
    if (t == CaptureTarget) return regs_capture_win_req;
    return regs_chain_win_req[t];
  endfunction

  task automatic drive_rsp(int unsigned t, lbg_win_rsp_t rsp);
    if (t == AdaptTarget) adapt_regs_win_rsp = rsp;
    else if (t == CaptureTarget) capture_regs_win_rsp = rsp;
    else chain_regs_win_rsp[t] = rsp;
  endtask

  function automatic logic stub_err(logic [19:0] addr);
    return addr[6:2] == 5'h1F;
  endfunction

  task automatic window_unit(int unsigned t);
    lbg_win_req_t req;
    lbg_win_rsp_t rsp;
    int unsigned  delay;
    int unsigned  gen;
    forever begin
      @(negedge clk);
      req = target_req(t);
      if (rst_n && req.valid) begin
        gen = reset_gen;
        win_count[t]++;
        win_last_req[t] = req;
        delay = ($urandom % 100 < win_long_rate) ? 1 + $urandom % WinMaxLatency : 1 + $urandom % 4;
        if ($urandom % 50 == 0) delay = WinMaxLatency;
        win_last_delay[t] = delay;
        rsp.valid = 1'b1;
        rsp.err = stub_err(req.addr);
        if (req.write) begin
          rsp.rdata = $urandom;
          if (!rsp.err) win_mem[t][req.addr] = req.wdata;
        end else begin
          rsp.rdata = win_mem[t].exists(req.addr) ? win_mem[t][req.addr] : {12'hABC, req.addr};
        end
        win_last_rdata[t] = rsp.rdata;
        win_last_err[t]   = rsp.err;
        repeat (delay) @(negedge clk);
        if (gen == reset_gen) begin
          drive_rsp(t, rsp);
          @(negedge clk);
        end
        rsp = '0;
        rsp.rdata = $urandom;
        rsp.err = 1'($urandom);
        drive_rsp(t, rsp);
      end else if ($urandom % 4 == 0) begin
        rsp = '0;
        rsp.rdata = $urandom;
        rsp.err = 1'($urandom);
        drive_rsp(t, rsp);
      end
    end
  endtask

  // Address classes of the address map
  function automatic class_t classify(logic [19:0] addr, bit write, logic [3:0] strb);
    class_t k;
    int unsigned word;
    k.kind = KindError;
    k.chain_reg = 0;
    k.index = 0;
    k.chain = 0;
    k.target = 0;
    word = {addr[19:2], 2'b00};
    if (word < 'h100) begin
      for (int i = 0; i < NumGlobalRegs; i++) begin
        if (global_regs[i].offset == word) begin
          k.kind  = KindReg;
          k.index = i;
        end
      end
    end else if (word >= 'h400 && word < 'h800) begin
      k.kind   = KindWindow;
      k.target = CaptureTarget;
    end else if (word >= 'h1000 && word < 'h1000 + SpecChains * 'h1000) begin
      k.chain = (word - 'h1000) / 'h1000;
      if (k.chain < NumChains) begin
        if (word % 'h1000 < 'h400) begin
          for (int i = 0; i < NumChainRegs; i++) begin
            if (chain_regs[i].offset == word % 'h1000) begin
              k.kind = KindReg;
              k.chain_reg = 1;
              k.index = i;
            end
          end
        end else begin
          k.kind   = KindWindow;
          k.target = k.chain;
        end
      end
    end else if (word >= 'h8000 && word < 'hC000) begin
      k.kind   = KindWindow;
      k.target = AdaptTarget;
    end else if (word >= 'h40000 && word < 'h80000) begin
      k.chain = (word - 'h40000) / 'h10000;
      if (k.chain < NumChains) begin
        k.kind   = KindWindow;
        k.target = k.chain;
      end
    end else if (word >= 'h80000 && word < 'hC0000) begin
      k.kind   = KindWindow;
      k.target = CaptureTarget;
    end
    if (k.kind == KindReg && write) begin
      access_e a;
      a = k.chain_reg ? chain_regs[k.index].access : global_regs[k.index].access;
      if (a == AccRo) k.kind = KindError;
    end
    if (k.kind == KindWindow && write && strb != 4'hF) k.kind = KindError;
    return k;
  endfunction

  // APB master with the checks of one transfer
  task automatic xfer(bit write, logic [19:0] addr, logic [31:0] wdata, logic [3:0] strb,
                      output logic [31:0] rdata);
    class_t k;
    int unsigned count_before[NumTargets];
    logic [31:0] expected;
    int waits;
    string what;
    k = classify(addr, write, write ? strb : 4'h0);
    for (int t = 0; t < NumTargets; t++) count_before[t] = win_count[t];
    what = $sformatf("%s 0x%05h", write ? "write" : "read", addr);

    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    paddr = addr;
    pwrite = write;
    pwdata = write ? wdata : $urandom;
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom);
    @(negedge clk);
    penable  = 1'b1;
    expected = 0;
    if (k.kind == KindReg && !write) begin
      expected = model_read(k.chain_reg, k.index, k.chain);
      if (k.chain_reg && chain_regs[k.index].name == "SAMPLE_LO") pending_latch[k.chain] = 1;
    end
    waits = 0;
    while (!pready) begin
      waits++;
      @(negedge clk);
    end
    rdata = prdata;
    if (k.kind == KindReg && write) begin
      pending_write = 1;
      pending_index = k.index;
      pending_chain_reg = k.chain_reg;
      pending_chain = k.chain;
      pending_data = wdata;
      pending_mask = byte_mask(strb);
    end

    // Result of the transfer
    case (k.kind)
      KindReg: begin
        expect_eq({what, " wait states"}, waits, 1);
        expect_eq({what, " pslverr"}, pslverr, 0);
        expect_eq({what, " prdata"}, prdata, write ? 0 : expected);
      end
      KindError: begin
        expect_eq({what, " wait states"}, waits, 1);
        expect_eq({what, " pslverr"}, pslverr, 1);
        expect_eq({what, " prdata"}, prdata, 0);
      end
      default: begin
        expect_eq({what, " wait states"}, waits, win_last_delay[k.target] + 1);
        expect_eq({what, " pslverr"}, pslverr, win_last_err[k.target]);
        expect_eq({what, " prdata"}, prdata, write ? 0 : win_last_rdata[k.target]);
        expect_eq({what, " request address"}, 32'(win_last_req[k.target].addr), 32'(addr));
        expect_eq({what, " request write"}, 32'(win_last_req[k.target].write), 32'(write));
        if (write) expect_eq({what, " request data"}, win_last_req[k.target].wdata, wdata);
      end
    endcase
    for (int t = 0; t < NumTargets; t++) begin
      int unsigned n;
      n = (k.kind == KindWindow && t == k.target) ? 1 : 0;
      expect_eq($sformatf("%s requests to unit %0d", what, t), win_count[t] - count_before[t], n);
    end

    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic write_reg(logic [19:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    xfer(1'b1, addr, data, strb, unused);
  endtask

  task automatic read_reg(logic [19:0] addr, output logic [31:0] data);
    xfer(1'b0, addr, 0, 0, data);
  endtask

  function automatic logic [19:0] chain_addr(int unsigned c, int unsigned offset);
    return 20'('h1000 + c * 'h1000 + offset);
  endfunction

  task automatic idle(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  // Every register against its reset value
  task automatic check_reset_values();
    logic [31:0] d;
    for (int i = 0; i < NumGlobalRegs; i++) begin
      read_reg(20'(global_regs[i].offset), d);
      expect_eq({"reset ", global_regs[i].name}, d, global_regs[i].reset);
    end
    for (int c = 0; c < NumChains; c++) begin
      for (int i = 0; i < NumChainRegs; i++) begin
        if (chain_regs[i].name == "STATUS") continue;
        if (stim_status && chain_regs[i].name inside {"SAMPLE_LO", "SAMPLE_HI"}) continue;
        read_reg(chain_addr(c, chain_regs[i].offset), d);
        expect_eq($sformatf("reset chain %0d %s", c, chain_regs[i].name), d, chain_regs[i].reset);
      end
    end
  endtask

  // Read, write and strobe behaviour of every register
  task automatic test_access_types();
    logic [31:0] d;
    for (int pass = 0; pass < 4; pass++) begin
      for (int i = 0; i < NumGlobalRegs; i++) begin
        if (global_regs[i].name inside {"COMMIT", "COUNTER_CLEAR", "IRQ_STATUS"}) continue;
        write_reg(20'(global_regs[i].offset), $urandom, 4'($urandom));
        read_reg(20'(global_regs[i].offset), d);
      end
      for (int c = 0; c < NumChains; c++) begin
        for (int i = 0; i < NumChainRegs; i++) begin
          write_reg(chain_addr(c, chain_regs[i].offset) | 20'($urandom % 4), $urandom,
                    4'($urandom));
          read_reg(chain_addr(c, chain_regs[i].offset), d);
        end
      end
    end
    read_reg(20'h014, d);
    read_reg(20'h018, d);
    $display("access types: done");
  endtask

  // Shadow writes reach the chain only through COMMIT
  task automatic test_commit();
    logic [31:0] d;
    for (int round = 0; round < 6; round++) begin
      for (int c = 0; c < NumChains; c++) begin
        for (int r = 0; r < NumShadows; r++) begin
          write_reg(chain_addr(c, chain_regs[r].offset), $urandom, 4'hF);
        end
      end
      idle(3);
      write_reg(20'h014, $urandom, 4'($urandom));
      idle(2);
      for (int c = 0; c < NumChains; c++) read_reg(chain_addr(c, 'h010), d);
    end
    write_reg(20'h014, 32'hF, 4'h1);
    $display("commit: done");
  endtask

  // Unmapped addresses and refused window writes
  task automatic test_errors();
    logic [31:0] d;
    logic [19:0] holes[$];
    holes = '{
        20'h0001C,
        20'h00028,
        20'h000FC,
        20'h00100,
        20'h003FC,
        20'h00800,
        20'h00FFC,
        20'h05000,
        20'h07FFC,
        20'h07FFF,
        20'h0C000,
        20'h3FFFC,
        20'hC0000,
        20'hC0003,
        20'hFFFFC,
        20'h0110C,
        20'h01020,
        20'h013FC,
        20'h01128
    };
    for (int c = NumChains; c < SpecChains; c++) begin
      holes.push_back(chain_addr(c, 0));
      holes.push_back(chain_addr(c, 'h104));
      holes.push_back(chain_addr(c, 'h400));
      holes.push_back(chain_addr(c, 'h800));
      holes.push_back(chain_addr(c, 'hFFC));
      holes.push_back(20'('h40000 + c * 'h10000));
      holes.push_back(20'('h4FFFC + c * 'h10000));
    end
    foreach (holes[i]) begin
      read_reg(holes[i], d);
      write_reg(holes[i], $urandom, 4'hF);
    end
    for (int i = 0; i < 40; i++) begin
      logic [19:0] a;
      logic [ 3:0] s;
      a = window_addr();
      s = 4'($urandom % 15);
      write_reg(a, $urandom, s);
    end
    $display("errors: done");
  endtask

  function automatic logic [19:0] window_addr();
    int unsigned c;
    int unsigned pick;
    c = $urandom % NumChains;
    pick = $urandom % 9;
    unique case (pick)
      0: return 20'('h400 + $urandom % 'h400);
      1: return 20'('h80000 + $urandom % 'h40000);
      2: return chain_addr(c, 'h400 + $urandom % 'hC00);
      3: return 20'('h40000 + c * 'h10000 + $urandom % 'h10000);
      4: return 20'('h8000 + $urandom % 'h4000);
      5: return 20'('h8000 + $urandom % 8);
      6: return 20'('hBFF8 + $urandom % 8);
      7: return ($urandom % 2 == 0) ? 20'('h80000 + $urandom % 8) : 20'('hBFFF8 + $urandom % 8);
      default: return 20'('h40000 + c * 'h10000 + ($urandom % 4) * 4);
    endcase
  endfunction

  task automatic test_windows(int unsigned n);
    logic [31:0] d;
    logic [19:0] edges[$];

    // First and last word of every window range
    edges = '{20'h00400, 20'h007FC, 20'h08000, 20'h0BFFC, 20'h80000, 20'hBFFFC};
    for (int c = 0; c < NumChains; c++) begin
      edges.push_back(chain_addr(c, 'h400));
      edges.push_back(chain_addr(c, 'hFFC));
      edges.push_back(20'('h40000 + c * 'h10000));
      edges.push_back(20'('h4FFFC + c * 'h10000));
    end
    foreach (edges[i]) begin
      write_reg(edges[i], $urandom, 4'hF);
      read_reg(edges[i], d);
      read_reg(edges[i] | 20'h3, d);
    end

    for (int i = 0; i < n; i++) begin
      logic [19:0] a;
      a = window_addr();
      if ($urandom % 2 == 0) write_reg(a, $urandom, ($urandom % 8 == 0) ? 4'($urandom) : 4'hF);
      else read_reg(a, d);
    end
    $display("windows: done");
  endtask

  // Counters and interrupts under random events
  task automatic test_counters_and_irq(int unsigned n);
    logic [31:0] d;
    int unsigned c;
    event_rate = 30;
    write_reg(20'h024, $urandom, 4'hF);
    for (int i = 0; i < n; i++) begin
      int unsigned pick;
      c = $urandom % NumChains;
      pick = $urandom % 8;
      unique case (pick)
        0: write_reg(20'h018, $urandom, 4'($urandom));
        1: write_reg(20'h020, $urandom, 4'($urandom));
        2: write_reg(20'h024, $urandom, 4'($urandom));
        3: read_reg(20'h020, d);
        4: read_reg(chain_addr(c, 'h104), d);
        5: read_reg(chain_addr(c, 'h108), d);
        default: read_reg(chain_addr(c, 'h110 + 4 * ($urandom % NumCounters)), d);
      endcase
      if ($urandom % 4 == 0) idle($urandom % 4);
    end
    event_rate = 0;
    $display("counters and interrupts: done");
  endtask

  // Saturation needs 2^32 events, so the counters are preset through the hierarchy
  task automatic test_saturation();
    logic [31:0] d;
    event_rate = 0;
    idle(4);
    @(negedge clk);
    for (int c = 0; c < NumChains; c++) begin
      for (int i = 0; i < NumCounters; i++) model_count[c][i] = MaxCount - 5;
    end
    preset_counters(MaxCount - 5);
    event_rate = 100;
    for (int k = 0; k < 8; k++) begin
      for (int c = 0; c < NumChains; c++) begin
        for (int i = 0; i < NumCounters; i++) read_reg(chain_addr(c, 'h110 + 4 * i), d);
      end
    end
    for (int c = 0; c < NumChains; c++) begin
      for (int i = 0; i < NumCounters; i++) begin
        read_reg(chain_addr(c, 'h110 + 4 * i), d);
        expect_eq("saturated counter", d, MaxCount);
      end
    end
    write_reg(20'h018, 32'hF, 4'h1);
    event_rate = 0;
    idle(4);
    for (int c = 0; c < NumChains; c++) read_reg(chain_addr(c, 'h110), d);
    $display("saturation: done");
  endtask

  task automatic preset_counters(logic [31:0] value);
    for (int c = 0; c < NumChains; c++) begin
      for (int i = 0; i < NumCounters; i++) deposit_counter(c, i, value);
    end
  endtask

  task automatic deposit_counter(int unsigned c, int unsigned i, logic [31:0] value);
    unique case (c)
      0: deposit_chain0(i, value);
`ifndef LBG_SMALL
      1: deposit_chain1(i, value);
      2: deposit_chain2(i, value);
      3: deposit_chain3(i, value);
`endif
      default: ;
    endcase
  endtask

  `define LBG_DEPOSIT(NAME, IDX)                                          \
  task automatic NAME(int unsigned i, logic [31:0] value);              \
    unique case (i)                                                     \
      0: dut.g_chain[IDX].u_chain_regs.count_q[0] = value;              \
      1: dut.g_chain[IDX].u_chain_regs.count_q[1] = value;              \
      2: dut.g_chain[IDX].u_chain_regs.count_q[2] = value;              \
      3: dut.g_chain[IDX].u_chain_regs.count_q[3] = value;              \
      4: dut.g_chain[IDX].u_chain_regs.count_q[4] = value;              \
      default: dut.g_chain[IDX].u_chain_regs.count_q[5] = value;        \
    endcase                                                             \
  endtask
  `LBG_DEPOSIT(deposit_chain0, 0)
`ifndef LBG_SMALL
  `LBG_DEPOSIT(deposit_chain1, 1)
  `LBG_DEPOSIT(deposit_chain2, 2)
  `LBG_DEPOSIT(deposit_chain3, 3)
`endif

  // Everything at once
  task automatic test_random(int unsigned n);
    logic [31:0] d;
    event_rate = 20;
    for (int i = 0; i < n; i++) begin
      int unsigned c;
      logic [19:0] a;
      int unsigned pick;
      c = $urandom % NumChains;
      pick = $urandom % 6;
      unique case (pick)
        0: a = 20'(global_regs[$urandom%NumGlobalRegs].offset);
        1: a = chain_addr(c, chain_regs[$urandom%NumChainRegs].offset);
        2: a = window_addr();
        3: a = 20'($urandom);
        default: a = chain_addr($urandom % SpecChains, $urandom % 'h1000);
      endcase
      if ($urandom % 2 == 0) write_reg(a, $urandom, ($urandom % 3 == 0) ? 4'($urandom) : 4'hF);
      else read_reg(a, d);
      if ($urandom % 3 == 0) idle($urandom % 3);
    end
    event_rate = 0;
    $display("random: done");
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    reset_gen++;
    psel = 1'b0;
    penable = 1'b0;
    chain_regs_win_rsp = '0;
    capture_regs_win_rsp = '0;
    adapt_regs_win_rsp = '0;
    idle(3);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Reset in the middle of traffic, then the reset values again
  task automatic test_reset_under_traffic();
    int unsigned cut;
    cut = 20 + $urandom % 200;
    fork
      begin
        fork
          test_random(100000);
          begin
            repeat (cut) @(negedge clk);
            #3;
          end
        join_any
        disable fork;
      end
    join
    event_rate = 0;
    apply_reset();
    idle(4);
    check_reset_values();
    $display("reset under traffic: done");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model_reset();
    for (int t = 0; t < NumTargets; t++) begin
      automatic int unsigned tt = t;
      win_count[t] = 0;
      win_last_delay[t] = 0;
      fork
        window_unit(tt);
      join_none
    end
    idle(3);
    @(negedge clk);
    rst_n = 1'b1;
    idle(3);

    check_reset_values();
    stim_status = 1'b1;
    test_access_types();
    test_commit();
    test_errors();
    test_windows(300);
    test_counters_and_irq(600);
    test_saturation();
    test_random(1500);
    test_reset_under_traffic();
    test_random(300);

    // Every window unit must have been reached
    for (int t = 0; t < NumTargets; t++) begin
      checks++;
      if (win_count[t] == 0) fail($sformatf("window unit %0d got no request", t));
      $display("window unit %0d: %0d requests", t, win_count[t]);
    end

    $display("tb_regs NumChains=%0d seed=%0d: %0d checks, %0d errors", NumChains, seed, checks,
             errors);
    if (errors != 0) $fatal(1, "tb_regs: %0d errors", errors);
    $display("PASS tb_regs");
    $finish;
  end

  initial begin
    #200000000;
    $fatal(1, "tb_regs: timeout");
  end

endmodule
