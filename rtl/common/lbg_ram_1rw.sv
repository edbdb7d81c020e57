// Single-port RAM wrapper
//
// Arrays under 4096 bits are flops, and larger ones are tiled from ASAP7 single-port macros
// in rows (depth) and columns (width). rdata shows the word one clock after a read (en high,
// write low) and holds until the next read. A write never changes rdata.
//
//   Width      macro              used for
//   > 64       fakeram7_256x256   slot store, capture buffers
//   33 to 64   fakeram7_128x64    solver factor
//   <= 32      fakeram7_256x32    narrow tables
module lbg_ram_1rw #(
    parameter  int unsigned Depth     = 256,
    parameter  int unsigned Width     = 256,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 en,
    input  logic                 write,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    Width-1:0] wdata,
    output logic [    Width-1:0] rdata
);

  localparam int unsigned FlopBits = 4096;
  localparam bit UseFlops = (Depth * Width) < FlopBits;

  localparam int unsigned LargeMacroWidth = 256;
  localparam int unsigned LargeMacroDepth = 256;
  localparam int unsigned MidMacroWidth = 64;
  localparam int unsigned MidMacroDepth = 128;
  localparam int unsigned NarrowMacroWidth = 32;
  localparam int unsigned NarrowMacroDepth = 256;

  localparam int unsigned MacroWidth = (Width > MidMacroWidth) ? LargeMacroWidth :
      (Width > NarrowMacroWidth) ? MidMacroWidth : NarrowMacroWidth;
  localparam int unsigned MacroDepth = (MacroWidth == LargeMacroWidth) ? LargeMacroDepth :
      (MacroWidth == MidMacroWidth) ? MidMacroDepth : NarrowMacroDepth;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned BankWidth = (Rows > 1) ? $clog2(Rows) : 1;

  if (UseFlops) begin : g_flops

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en && write) begin
        mem_q[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !write) begin
        rdata_q <= mem_q[addr];
      end
    end

    assign rdata = rdata_q;

  end else begin : g_macro

    localparam int unsigned RowWidth = Columns * MacroWidth;
    localparam int unsigned Banks = 2 ** BankWidth;

    logic [BankWidth+MacroAddrWidth-1:0] addr_wide;
    logic [MacroAddrWidth-1:0] word;
    logic [BankWidth-1:0] bank;
    logic [BankWidth-1:0] bank_q;
    logic [Rows-1:0] row_enable;
    logic [RowWidth-1:0] wdata_wide;
    logic [Banks-1:0][RowWidth-1:0] tile_rdata;
    logic [RowWidth-1:0] rdata_wide;
    logic unused_rdata_pad;

    // Address split
    always_comb begin
      addr_wide = '0;
      addr_wide[AddrWidth-1:0] = addr;
    end

    assign word = addr_wide[MacroAddrWidth-1:0];
    assign bank = addr_wide[MacroAddrWidth+:BankWidth];

    always_comb begin
      wdata_wide = '0;
      wdata_wide[Width-1:0] = wdata;
    end

    // The bank of the last read picks the row that drives rdata. It carries no reset because
    // rdata has no meaning before the first read.
    always_ff @(posedge clk) begin
      if (en && !write) begin
        bank_q <= bank;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row

      localparam logic [BankWidth-1:0] RowBank = BankWidth'(r);

      assign row_enable[r] = en && (bank == RowBank);

      for (genvar c = 0; c < Columns; c++) begin : g_column
        if (MacroWidth == LargeMacroWidth) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[r]),
              .we_in  (write),
              .addr_in(word),
              .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
              .rd_out (tile_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroWidth == MidMacroWidth) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[r]),
              .we_in  (write),
              .addr_in(word),
              .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
              .rd_out (tile_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[r]),
              .we_in  (write),
              .addr_in(word),
              .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
              .rd_out (tile_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end
      end

    end

    // Banks past the last row read as zero so the select never leaves the array
    if (Banks > Rows) begin : g_bank_pad
      assign tile_rdata[Banks-1:Rows] = '0;
    end

    assign rdata_wide = tile_rdata[bank_q];
    assign rdata = rdata_wide[Width-1:0];
    assign unused_rdata_pad = ^rdata_wide;

  end

endmodule
