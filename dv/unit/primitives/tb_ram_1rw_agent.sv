// Random reads and writes on one lbg_ram_1rw against an array model
module tb_ram_1rw_agent #(
    parameter int unsigned Depth  = 256,
    parameter int unsigned Width  = 256,
    parameter int unsigned Cycles = 20000
) (
    input  logic clk,
    input  logic rst_n,
    input  logic enable,
    output logic done,
    output int   errors
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic                        en;
  logic                        write;
  logic        [AddrWidth-1:0] addr;
  logic        [    Width-1:0] wdata;
  logic        [    Width-1:0] rdata;

  logic        [    Width-1:0] model          [Depth];
  logic        [    Width-1:0] expected;
  logic                        expected_valid;
  int unsigned                 cycle;
  int unsigned                 reads;
  logic                        started;

  lbg_ram_1rw #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .write(write),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int i = 0; i < Width; i += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  task automatic report(input string what);
    errors++;
    if (errors <= 10) begin
      $display("%m: cycle %0d: %s", cycle, what);
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    reads = 0;
    expected_valid = 1'b0;
    started = 1'b0;
    en = 1'b0;
    write = 1'b0;
  end

  always @(posedge clk) begin
    // The RAM has no reset, so traffic runs on through a later reset
    if (!enable) begin
      en <= 1'b0;
      write <= 1'b0;
      done <= 1'b1;
    end else if (!started) begin
      en <= 1'b0;
      write <= 1'b0;
      done <= 1'b0;
      started <= rst_n;
    end else if (!done) begin
      cycle <= cycle + 1;

      // rdata shows the last read and holds through writes and idle clocks
      if (expected_valid && rdata != expected) begin
        report($sformatf("rdata %h, expected %h", rdata, expected));
      end

      // Operation of this clock
      if (en && write) begin
        model[addr] = wdata;
      end else if (en) begin
        expected = model[addr];
        expected_valid = 1'b1;
        reads <= reads + 1;
      end

      // Every word is written once before random traffic starts
      if (cycle < Depth) begin
        en <= 1'b1;
        write <= 1'b1;
        addr <= AddrWidth'(cycle);
      end else begin
        en <= $urandom_range(99) < 80;
        write <= $urandom_range(99) < 40;
        addr <= AddrWidth'($urandom_range(Depth - 1));
      end
      wdata <= random_word();

      if (cycle >= Cycles) begin
        done <= 1'b1;
        $display("%m: %0d reads, %0d errors", reads, errors);
      end
    end
  end

endmodule
