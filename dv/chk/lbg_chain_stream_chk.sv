// Transmit stream of one chain: beats counted from s_axis_tx to m_axis_dac, one tracked beat
//
// Every accepted input beat owes BeatsPerInput output beats. We count the beats still in the
// datapath and the beats queued behind it, hold the credit count, the FIFO level and the output
// register to those counts, and follow one pushed beat, taken while track is high and nothing is
// tracked, through the queue to its DAC handshake. With FixedLatency, simulation also checks
// that every push comes exactly Latency clocks after its acceptance.
module lbg_chain_stream_chk #(
    parameter  int unsigned Depth         = 256,
    parameter  int unsigned Width         = 64,
    parameter  int unsigned BeatsPerInput = 1,
    parameter  int unsigned Latency       = 126,
    parameter  bit          FixedLatency  = 1'b1,
    localparam int unsigned CreditWidth   = $clog2(Depth + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   chain_credit_enable,
    input logic                   s_axis_tx_tvalid,
    input logic                   s_axis_tx_tready,
    input logic                   blank_fifo_valid,
    input logic [      Width-1:0] blank_fifo_data,
    input logic                   m_axis_dac_tvalid,
    input logic                   m_axis_dac_tready,
    input logic [      Width-1:0] m_axis_dac_tdata,
    input logic [CreditWidth-1:0] credit_count,
    input logic [CreditWidth-1:0] fifo_level,
    input logic                   out_reg_valid,
    input logic                   out_reg_spare,
    input logic                   track
);

  localparam int unsigned CountWidth = $clog2(2 * Depth + 2 * BeatsPerInput + 1);
  localparam logic [CountWidth-1:0] DepthCount = CountWidth'(Depth);
  localparam logic [CountWidth-1:0] BeatsCount = CountWidth'(BeatsPerInput);

  // A queued beat is popped on the third clock after its push and shown the clock after, so
  // with the DAC ready it waits at most three clocks.
  localparam int unsigned DacWaitLimit = 3;
  // Once the datapath has pushed every owed beat, the queue returns the missing credits
  localparam int unsigned DrainedWaitLimit = DacWaitLimit + 1;
  // The datapath owes nothing Latency + BeatsPerInput - 1 clocks after its last acceptance
  localparam int unsigned TxWaitLimit = Latency + BeatsPerInput - 1 + DrainedWaitLimit;
  localparam int unsigned WaitWidth = $clog2(TxWaitLimit + 2);
  localparam logic [WaitWidth-1:0] WaitMax = '1;

  logic                  enabled;
  logic                  accept;
  logic                  push;
  logic                  taken;

  logic [CountWidth-1:0] inflight_q;
  logic [CountWidth-1:0] queued_q;
  logic [CountWidth-1:0] outstanding;
  logic [CountWidth-1:0] held;
  logic                  accept_q;
  logic                  ready_expected;

  logic                  tracked_q;
  logic [     Width-1:0] tracked_data_q;
  logic [CountWidth-1:0] tracked_ahead_q;

  logic [ WaitWidth-1:0] dac_wait_q;
  logic [ WaitWidth-1:0] drained_wait_q;
  logic [ WaitWidth-1:0] tx_wait_q;

  assign enabled = chain_credit_enable;
  assign accept = s_axis_tx_tvalid && s_axis_tx_tready;
  assign push = blank_fifo_valid && enabled;
  assign taken = m_axis_dac_tvalid && m_axis_dac_tready;

  // Beats in the datapath and in the queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
      queued_q   <= '0;
      accept_q   <= 1'b0;
    end else if (!enabled) begin
      inflight_q <= '0;
      queued_q   <= '0;
      accept_q   <= 1'b0;
    end else begin
      inflight_q <= inflight_q + (accept ? BeatsCount : '0) - CountWidth'(push);
      queued_q   <= queued_q + CountWidth'(push) - CountWidth'(taken);
      accept_q   <= accept;
    end
  end

  assign outstanding = inflight_q + queued_q;
  assign held = CountWidth'(fifo_level) + CountWidth'(out_reg_valid) + CountWidth'(out_reg_spare);
  assign ready_expected = enabled && (outstanding + BeatsCount <= DepthCount) &&
      !((BeatsPerInput > 1) && accept_q);

  // Tracked beat and the queued beats ahead of it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q       <= 1'b0;
      tracked_data_q  <= '0;
      tracked_ahead_q <= '0;
    end else if (!enabled) begin
      tracked_q <= 1'b0;
    end else if (!tracked_q) begin
      if (push && track) begin
        tracked_q       <= 1'b1;
        tracked_data_q  <= blank_fifo_data;
        tracked_ahead_q <= queued_q - CountWidth'(taken);
      end
    end else if (taken) begin
      if (tracked_ahead_q == '0) begin
        tracked_q <= 1'b0;
      end else begin
        tracked_ahead_q <= tracked_ahead_q - 1'b1;
      end
    end
  end

  // Clocks of a ready DAC without progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dac_wait_q     <= '0;
      drained_wait_q <= '0;
      tx_wait_q      <= '0;
    end else begin
      if (enabled && m_axis_dac_tready && (queued_q != '0) && !taken) begin
        dac_wait_q <= (dac_wait_q == WaitMax) ? dac_wait_q : dac_wait_q + 1'b1;
      end else begin
        dac_wait_q <= '0;
      end
      if (enabled && m_axis_dac_tready && s_axis_tx_tvalid && !accept && (inflight_q == '0)) begin
        drained_wait_q <= (drained_wait_q == WaitMax) ? drained_wait_q : drained_wait_q + 1'b1;
      end else begin
        drained_wait_q <= '0;
      end
      if (enabled && m_axis_dac_tready && s_axis_tx_tvalid && !accept) begin
        tx_wait_q <= (tx_wait_q == WaitMax) ? tx_wait_q : tx_wait_q + 1'b1;
      end else begin
        tx_wait_q <= '0;
      end
    end
  end

`ifdef FORMAL

  f_outstanding_in_range :
  assert property (@(posedge clk) !rst_n || !enabled || (outstanding <= DepthCount));
  f_credit_balance :
  assert property (@(posedge clk) !rst_n || !enabled ||
      (CountWidth'(credit_count) + outstanding == DepthCount));
  f_queue_balance :
  assert property (@(posedge clk) !rst_n || !enabled || (held == queued_q));
  f_admission :
  assert property (@(posedge clk) !rst_n || (s_axis_tx_tready == ready_expected));
  f_push_owed :
  assert property (@(posedge clk) !rst_n || !(push && (inflight_q == '0)));
  f_dac_owed :
  assert property (@(posedge clk) !rst_n || !(enabled && m_axis_dac_tvalid && (queued_q == '0)));
  f_tracked_present :
  assert property (@(posedge clk) !rst_n || !(enabled && tracked_q &&
      (tracked_ahead_q >= queued_q)));
  f_tracked_order :
  assert property (@(posedge clk) !rst_n || !(enabled && tracked_q && taken &&
      (tracked_ahead_q == '0) && (m_axis_dac_tdata != tracked_data_q)));
  f_dac_progress :
  assert property (@(posedge clk) !rst_n || (dac_wait_q <= WaitWidth'(DacWaitLimit)));
  f_drained_progress :
  assert property (@(posedge clk) !rst_n || (drained_wait_q <= WaitWidth'(DrainedWaitLimit)));

`else

  outstanding_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) enabled |-> outstanding <= DepthCount)
  else $error("lbg_chain: %0d output beats outstanding, above %0d", outstanding, Depth);

  credit_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
      enabled |-> CountWidth'(credit_count) + outstanding == DepthCount)
  else
    $error(
        "lbg_chain: %0d credits with %0d beats in the datapath and %0d queued",
        credit_count,
        inflight_q,
        queued_q
    );

  queue_balance :
  assert property (@(posedge clk) disable iff (!rst_n) enabled |-> held == queued_q)
  else $error("lbg_chain: FIFO and output register hold %0d, %0d were pushed", held, queued_q);

  admission :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tx_tready == ready_expected)
  else
    $error(
        "lbg_chain: s_axis_tx_tready %0d with %0d beats outstanding", s_axis_tx_tready, outstanding
    );

  push_owed :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> inflight_q != '0)
  else $error("lbg_chain: FIFO push with no beat owed by the datapath");

  dac_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      enabled && m_axis_dac_tvalid |-> queued_q != '0)
  else $error("lbg_chain: DAC beat offered with nothing queued");

  tracked_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      enabled && tracked_q |-> tracked_ahead_q < queued_q)
  else $error("lbg_chain: tracked beat lost from the output queue");

  tracked_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      enabled && tracked_q && taken && (tracked_ahead_q == '0) |-> m_axis_dac_tdata == tracked_data_q)
  else
    $error(
        "lbg_chain: DAC beat %h where the tracked beat %h was due", m_axis_dac_tdata, tracked_data_q
    );

  dac_progress :
  assert property (@(posedge clk) disable iff (!rst_n) dac_wait_q <= WaitWidth'(DacWaitLimit))
  else $error("lbg_chain: queued beat held %0d clocks with the DAC ready", dac_wait_q);

  drained_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      drained_wait_q <= WaitWidth'(DrainedWaitLimit))
  else
    $error(
        "lbg_chain: input beat refused %0d clocks with the DAC ready and nothing owed",
        drained_wait_q
    );

  // Accepted beats, one bit per clock, so every push can be timed against its acceptance
  if (FixedLatency) begin : g_latency
    logic [Latency:0] accept_line_q;
    logic             push_expected;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        accept_line_q <= '0;
      end else if (!enabled) begin
        accept_line_q <= '0;
      end else begin
        accept_line_q <= {accept_line_q[Latency-1:0], accept};
      end
    end

    assign push_expected = accept_line_q[Latency-1] ||
        ((BeatsPerInput > 1) && accept_line_q[Latency]);

    push_on_time :
    assert property (@(posedge clk) disable iff (!rst_n) enabled |-> push == push_expected)
    else
      $error(
          "lbg_chain: FIFO push %0d where the acceptance %0d clocks before expects %0d",
          push,
          Latency,
          push_expected
      );

    tx_progress :
    assert property (@(posedge clk) disable iff (!rst_n) tx_wait_q <= WaitWidth'(TxWaitLimit))
    else $error("lbg_chain: input beat refused %0d clocks with the DAC ready", tx_wait_q);
  end

`endif

endmodule
