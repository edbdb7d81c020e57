// Capture reader: every pass stays inside the buffers, and its reads are exactly its words
module lbg_adapt_reader_chk
  import lbg_pkg::*;
  import lbg_capture_pkg::*;
  import lbg_adapt_pkg::*;
#(
    // The reader reads a sample outside the buffers as zero and never issues its word, so only
    // the request shows such a read. The reader's own unit test clears this to exercise the zeros.
    parameter bit RequestsInside = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input lbg_pass_req_t   adapt_reader_req,
    input logic            reader_adapt_req_ready,
    input lbg_cap_rd_req_t reader_capture_rd_req,
    input logic            capture_reader_rd_ready
);

  localparam int LastSample = CaptureSamples - 1;
  localparam int TxSamplesPerWord = CaptureSamples / TxBufferWords;
  localparam int ObsSamplesPerWord = CaptureSamples / ObsBufferWords;

  logic req_take;
  logic read_taken;
  int   req_ref_last;
  int   req_obs_first;
  int   req_obs_last;

  assign req_take = adapt_reader_req.valid && reader_adapt_req_ready;
  assign read_taken = reader_capture_rd_req.valid && capture_reader_rd_ready;

  // Samples the pass needs, with the equalizer's neighbours of the observation
  assign req_ref_last = int'(adapt_reader_req.ref_first) + int'(adapt_reader_req.count) - 1;
  assign req_obs_first = int'(adapt_reader_req.obs_first) - int'(EqCentre);
  assign req_obs_last = int'(adapt_reader_req.obs_first) + int'(adapt_reader_req.count) - 1 +
      int'(EqCentre);

  request_count :
  assert property (@(posedge clk) disable iff (!rst_n) req_take |-> adapt_reader_req.count != '0)
  else $error("lbg_adapt_reader: pass of no samples");

  if (RequestsInside) begin : g_inside
    request_inside :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_take |-> (req_ref_last <= LastSample) && (req_obs_first >= 0) &&
                     (req_obs_last <= LastSample))
    else
      $error(
          "lbg_adapt_reader: pass ref %0d obs %0d count %0d reads outside the buffers",
          adapt_reader_req.ref_first,
          adapt_reader_req.obs_first,
          adapt_reader_req.count
      );
  end

  // Words of the pass in progress, clipped to the buffers as the reader clips them
  logic                        open_q;
  logic [CaptureSlotWidth-1:0] slot_q;
  int                          tx_next_q;
  int                          tx_last_q;
  int                          obs_next_q;
  int                          obs_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      slot_q <= '0;
      tx_next_q <= 0;
      tx_last_q <= -1;
      obs_next_q <= 0;
      obs_last_q <= -1;
    end else begin
      if (req_take) begin
        open_q <= 1'b1;
        slot_q <= adapt_reader_req.slot;
        tx_next_q <= int'(adapt_reader_req.ref_first) / TxSamplesPerWord;
        tx_last_q <= ((req_ref_last > LastSample) ? LastSample : req_ref_last) / TxSamplesPerWord;
        obs_next_q <= ((req_obs_first < 0) ? 0 : req_obs_first) / ObsSamplesPerWord;
        obs_last_q <= ((req_obs_last > LastSample) ? LastSample : req_obs_last) / ObsSamplesPerWord;
      end else begin
        if (reader_adapt_req_ready) begin
          open_q <= 1'b0;
        end
        if (read_taken && (reader_capture_rd_req.buffer == CapBufTx)) begin
          tx_next_q <= tx_next_q + 1;
        end
        if (read_taken && (reader_capture_rd_req.buffer == CapBufObs)) begin
          obs_next_q <= obs_next_q + 1;
        end
      end
    end
  end

  read_tx_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_taken && (reader_capture_rd_req.buffer == CapBufTx) |->
      open_q && (reader_capture_rd_req.slot == slot_q) &&
      (int'(reader_capture_rd_req.addr) < TxBufferWords) &&
      (int'(reader_capture_rd_req.addr) == tx_next_q) && (tx_next_q <= tx_last_q))
  else
    $error(
        "lbg_adapt_reader: transmit word %0d read, the pass needs word %0d of %0d",
        reader_capture_rd_req.addr,
        tx_next_q,
        tx_last_q
    );

  read_obs_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_taken && (reader_capture_rd_req.buffer == CapBufObs) |->
      open_q && (reader_capture_rd_req.slot == slot_q) &&
      (int'(reader_capture_rd_req.addr) < ObsBufferWords) &&
      (int'(reader_capture_rd_req.addr) == obs_next_q) && (obs_next_q <= obs_last_q))
  else
    $error(
        "lbg_adapt_reader: observation word %0d read, the pass needs word %0d of %0d",
        reader_capture_rd_req.addr,
        obs_next_q,
        obs_last_q
    );

  // When the reader is free again, the pass has read each of its words
  pass_words_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_q && reader_adapt_req_ready |->
      (tx_next_q == tx_last_q + 1) && (obs_next_q == obs_last_q + 1))
  else
    $error(
        "lbg_adapt_reader: pass ended after transmit word %0d of %0d, observation %0d of %0d",
        tx_next_q - 1,
        tx_last_q,
        obs_next_q - 1,
        obs_last_q
    );

  pass_read_cover :
  cover property (@(posedge clk) disable iff (!rst_n) read_taken && open_q);

endmodule
