// One-read one-write RAM wrapper
//
// Arrays under 4096 bits are flops, and larger ones are tiled from ASAP7 register-file macros
// in rows (depth) and columns of 64 bits. read_data shows the word one clock after read_en and
// holds until the next read. A read of the address being written on the same clock returns
// the old word, in the flops and in the macro models alike.
//
//   Depth      macro                used for
//   <= 64      fakeregfile_64x64    working LUTs, CFR pulse copies
//   > 64       fakeregfile_128x64   output FIFO
module lbg_ram_1r1w #(
    parameter  int unsigned Depth     = 64,
    parameter  int unsigned Width     = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 write_en,
    input  logic [AddrWidth-1:0] write_addr,
    input  logic [    Width-1:0] write_data,
    input  logic                 read_en,
    input  logic [AddrWidth-1:0] read_addr,
    output logic [    Width-1:0] read_data
);

  localparam int unsigned FlopBits = 4096;
  localparam bit UseFlops = (Depth * Width) < FlopBits;

  localparam int unsigned MacroWidth = 64;
  localparam int unsigned ShallowMacroDepth = 64;
  localparam int unsigned DeepMacroDepth = 128;

  localparam int unsigned MacroDepth = (Depth > ShallowMacroDepth) ? DeepMacroDepth :
      ShallowMacroDepth;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned BankWidth = (Rows > 1) ? $clog2(Rows) : 1;

  if (UseFlops) begin : g_flops

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] read_data_q;

    always_ff @(posedge clk) begin
      if (write_en) begin
        mem_q[write_addr] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_en) begin
        read_data_q <= mem_q[read_addr];
      end
    end

    assign read_data = read_data_q;

  end else begin : g_macro

    localparam int unsigned RowWidth = Columns * MacroWidth;
    localparam int unsigned Banks = 2 ** BankWidth;

    logic [BankWidth+MacroAddrWidth-1:0] write_addr_wide;
    logic [BankWidth+MacroAddrWidth-1:0] read_addr_wide;
    logic [MacroAddrWidth-1:0] write_word;
    logic [MacroAddrWidth-1:0] read_word;
    logic [BankWidth-1:0] write_bank;
    logic [BankWidth-1:0] read_bank;
    logic [BankWidth-1:0] read_bank_q;
    logic [Rows-1:0] row_write;
    logic [Rows-1:0] row_read;
    logic [RowWidth-1:0] write_data_wide;
    logic [RowWidth-1:0] write_mask;
    logic [Banks-1:0][RowWidth-1:0] tile_read_data;
    logic [RowWidth-1:0] read_data_wide;
    logic unused_read_data_pad;

    // Address split
    always_comb begin
      write_addr_wide = '0;
      write_addr_wide[AddrWidth-1:0] = write_addr;
      read_addr_wide = '0;
      read_addr_wide[AddrWidth-1:0] = read_addr;
    end

    assign write_word = write_addr_wide[MacroAddrWidth-1:0];
    assign write_bank = write_addr_wide[MacroAddrWidth+:BankWidth];
    assign read_word  = read_addr_wide[MacroAddrWidth-1:0];
    assign read_bank  = read_addr_wide[MacroAddrWidth+:BankWidth];

    always_comb begin
      write_data_wide = '0;
      write_data_wide[Width-1:0] = write_data;
    end

    // Whole words only
    assign write_mask = '1;

    // The bank of the last read picks the row that drives read_data. It carries no reset
    // because read_data has no meaning before the first read.
    always_ff @(posedge clk) begin
      if (read_en) begin
        read_bank_q <= read_bank;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row

      localparam logic [BankWidth-1:0] RowBank = BankWidth'(r);

      assign row_write[r] = write_en && (write_bank == RowBank);
      assign row_read[r]  = read_en && (read_bank == RowBank);

      for (genvar c = 0; c < Columns; c++) begin : g_column
        if (MacroDepth == ShallowMacroDepth) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read[r]),
              .wen_in   (row_write[r]),
              .raddr_in (read_word),
              .waddr_in (write_word),
              .wdata_in (write_data_wide[c*MacroWidth+:MacroWidth]),
              .wmask_in (write_mask[c*MacroWidth+:MacroWidth]),
              .rdata_out(tile_read_data[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read[r]),
              .wen_in   (row_write[r]),
              .raddr_in (read_word),
              .waddr_in (write_word),
              .wdata_in (write_data_wide[c*MacroWidth+:MacroWidth]),
              .wmask_in (write_mask[c*MacroWidth+:MacroWidth]),
              .rdata_out(tile_read_data[r][c*MacroWidth+:MacroWidth])
          );
        end
      end

    end

    // Banks past the last row read as zero so the select never leaves the array
    if (Banks > Rows) begin : g_bank_pad
      assign tile_read_data[Banks-1:Rows] = '0;
    end

    assign read_data_wide = tile_read_data[read_bank_q];
    assign read_data = read_data_wide[Width-1:0];
    assign unused_read_data_pad = ^read_data_wide;

  end

endmodule
