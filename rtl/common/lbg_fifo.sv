// Synchronous show-ahead FIFO on a 1R1W RAM
//
// Entries go through the RAM into a two-entry prefetch buffer whose head drives pop_data, so
// pop_data is valid whenever empty is low. A read is issued whenever the buffer, counting the read
// in flight, still has room after this clock's pop, which sustains a push and a pop every clock.
// Note that pop therefore reaches the RAM read enable in the same clock. An entry can be popped on
// the third clock after its push at the earliest, and level counts every accepted entry.
module lbg_fifo #(
    parameter  int unsigned Depth      = 256,
    parameter  int unsigned Width      = 64,
    localparam int unsigned LevelWidth = $clog2(Depth + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    input  logic                  push,
    input  logic [     Width-1:0] push_data,
    output logic                  full,
    input  logic                  pop,
    output logic [     Width-1:0] pop_data,
    output logic                  empty,
    output logic [LevelWidth-1:0] level
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned PrefetchDepth = 2;
  localparam int unsigned PrefetchWidth = $clog2(PrefetchDepth + 1);

  localparam logic [AddrWidth-1:0] LastAddr = AddrWidth'(Depth - 1);
  localparam logic [LevelWidth-1:0] FullLevel = LevelWidth'(Depth);
  localparam logic [PrefetchWidth-1:0] PrefetchFull = PrefetchWidth'(PrefetchDepth);

  logic [AddrWidth-1:0] fifo_ram_write_addr_q;
  logic [AddrWidth-1:0] fifo_ram_read_addr_q;
  logic [LevelWidth-1:0] ram_stored_q;
  logic ram_fetch_pending_q;
  logic [Width-1:0] ram_fetch_data;
  logic [PrefetchWidth-1:0] prefetch_count_q;
  logic [Width-1:0] prefetch_head_q;
  logic [Width-1:0] prefetch_next_q;
  logic [LevelWidth-1:0] level_q;
  logic full_q;

  logic push_accept;
  logic pop_accept;
  logic fetch;
  logic [PrefetchWidth-1:0] prefetch_kept;
  logic [PrefetchWidth-1:0] prefetch_count_d;
  logic head_from_next;
  logic head_from_ram;
  logic next_from_ram;
  logic [LevelWidth-1:0] level_d;

  // Handshakes, clear wins over both
  assign push_accept = push && !full_q && !clear;
  assign pop_accept = pop && (prefetch_count_q != '0) && !clear;

  // Room for one more read counts the read already in flight
  assign prefetch_kept = prefetch_count_q - PrefetchWidth'(pop_accept);
  assign prefetch_count_d = prefetch_kept + PrefetchWidth'(ram_fetch_pending_q);
  assign fetch = (ram_stored_q != '0) && (prefetch_count_d < PrefetchFull) && !clear;

  // Storage
  lbg_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk       (clk),
      .write_en  (push_accept),
      .write_addr(fifo_ram_write_addr_q),
      .write_data(push_data),
      .read_en   (fetch),
      .read_addr (fifo_ram_read_addr_q),
      .read_data (ram_fetch_data)
  );

  // Pointers and counts
  assign level_d = level_q + LevelWidth'(push_accept) - LevelWidth'(pop_accept);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_ram_write_addr_q <= '0;
      fifo_ram_read_addr_q <= '0;
      ram_stored_q <= '0;
      ram_fetch_pending_q <= 1'b0;
      prefetch_count_q <= '0;
      level_q <= '0;
      full_q <= 1'b0;
    end else if (clear) begin
      fifo_ram_write_addr_q <= '0;
      fifo_ram_read_addr_q <= '0;
      ram_stored_q <= '0;
      ram_fetch_pending_q <= 1'b0;
      prefetch_count_q <= '0;
      level_q <= '0;
      full_q <= 1'b0;
    end else begin
      if (push_accept) begin
        fifo_ram_write_addr_q <= (fifo_ram_write_addr_q == LastAddr) ? '0 :
            fifo_ram_write_addr_q + 1'b1;
      end
      if (fetch) begin
        fifo_ram_read_addr_q <= (fifo_ram_read_addr_q == LastAddr) ? '0 :
            fifo_ram_read_addr_q + 1'b1;
      end
      if (push_accept || fetch) begin
        ram_stored_q <= ram_stored_q + LevelWidth'(push_accept) - LevelWidth'(fetch);
      end
      ram_fetch_pending_q <= fetch;
      if (ram_fetch_pending_q || pop_accept) begin
        prefetch_count_q <= prefetch_count_d;
      end
      if (push_accept || pop_accept) begin
        level_q <= level_d;
        full_q  <= (level_d == FullLevel);
      end
    end
  end

  // Prefetch buffer
  assign head_from_next = pop_accept && (prefetch_count_q == PrefetchFull);
  assign head_from_ram  = ram_fetch_pending_q && (prefetch_kept == '0);
  assign next_from_ram  = ram_fetch_pending_q && (prefetch_kept == PrefetchWidth'(1));

  always_ff @(posedge clk) begin
    if (head_from_next) begin
      prefetch_head_q <= prefetch_next_q;
    end else if (head_from_ram) begin
      prefetch_head_q <= ram_fetch_data;
    end
    if (next_from_ram) begin
      prefetch_next_q <= ram_fetch_data;
    end
  end

  assign pop_data = prefetch_head_q;
  assign empty = (prefetch_count_q == '0);
  assign full = full_q;
  assign level = level_q;

endmodule
