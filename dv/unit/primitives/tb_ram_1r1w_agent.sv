// Random reads and writes on one lbg_ram_1r1w against an array model
module tb_ram_1r1w_agent #(
    parameter int unsigned Depth  = 64,
    parameter int unsigned Width  = 64,
    parameter int unsigned Cycles = 20000
) (
    input  logic clk,
    input  logic rst_n,
    input  logic enable,
    output logic done,
    output int   errors
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic                        write_en;
  logic        [AddrWidth-1:0] write_addr;
  logic        [    Width-1:0] write_data;
  logic                        read_en;
  logic        [AddrWidth-1:0] read_addr;
  logic        [    Width-1:0] read_data;

  logic        [    Width-1:0] model          [Depth];
  logic        [    Width-1:0] expected;
  logic                        expected_valid;
  int unsigned                 cycle;
  int unsigned                 reads;
  logic                        started;
  int unsigned                 collisions;

  lbg_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk       (clk),
      .write_en  (write_en),
      .write_addr(write_addr),
      .write_data(write_data),
      .read_en   (read_en),
      .read_addr (read_addr),
      .read_data (read_data)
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
    collisions = 0;
    expected_valid = 1'b0;
    started = 1'b0;
    write_en = 1'b0;
    read_en = 1'b0;
  end

  always @(posedge clk) begin
    // The RAM has no reset, so traffic runs on through a later reset
    if (!enable) begin
      write_en <= 1'b0;
      read_en <= 1'b0;
      done <= 1'b1;
    end else if (!started) begin
      write_en <= 1'b0;
      read_en <= 1'b0;
      done <= 1'b0;
      started <= rst_n;
    end else if (!done) begin
      cycle <= cycle + 1;

      if (expected_valid && read_data != expected) begin
        report($sformatf("read_data %h, expected %h", read_data, expected));
      end

      // A read of the word being written returns the old word
      if (read_en) begin
        expected = model[read_addr];
        expected_valid = 1'b1;
        reads <= reads + 1;
        if (write_en && write_addr == read_addr) begin
          collisions <= collisions + 1;
        end
      end
      if (write_en) begin
        model[write_addr] = write_data;
      end

      if (cycle < Depth) begin
        write_en <= 1'b1;
        write_addr <= AddrWidth'(cycle);
        read_en <= 1'b0;
      end else begin
        automatic logic [AddrWidth-1:0] next_write = AddrWidth'($urandom_range(Depth - 1));
        write_en <= $urandom_range(99) < 60;
        write_addr <= next_write;
        read_en <= $urandom_range(99) < 70;
        read_addr <= ($urandom_range(3) == 0) ? next_write : AddrWidth'($urandom_range(Depth - 1));
      end
      write_data <= random_word();

      if (cycle >= Cycles) begin
        done <= 1'b1;
        if (collisions == 0) begin
          report("no read met a write on the same word");
        end
        $display("%m: %0d reads, %0d on the written word, %0d errors", reads, collisions, errors);
      end
    end
  end

endmodule
