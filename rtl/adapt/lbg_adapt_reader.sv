// Capture reader of the adaptation engine
//
// A pass request names a slot, a first reference sample, a first observation sample and a
// count. We fetch transmit and observation words through the capture engine's read port into
// two word queues, unpack them one sample a clock, and send every sample with the four
// observation neighbours that the equalizer needs into the equalizer, whose beats wait in the
// output queue. Reads and equalizer entries are issued only against free places downstream, so
// backpressure on the port or on the beats never drops a word or a beat.
module lbg_adapt_reader
  import lbg_pkg::*;
  import lbg_capture_pkg::*;
  import lbg_adapt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pass requests
    input  lbg_pass_req_t adapt_reader_req,
    output logic          reader_adapt_req_ready,

    // Capture read port
    output lbg_cap_rd_req_t reader_capture_rd_req,
    input  logic            capture_reader_rd_ready,
    input  lbg_cap_rd_rsp_t capture_reader_rd_rsp,

    // Equalizer of the observation model
    output lbg_eq_in_t     reader_model_eq,
    input  lbg_pass_beat_t model_reader_eq,

    // Pass beats
    output lbg_pass_beat_t reader_adapt_beat,
    input  logic           adapt_reader_beat_ready
);

  localparam int unsigned WordDepth = 4;
  localparam int unsigned OutDepth = 16;
  localparam int unsigned CreditWidth = $clog2(WordDepth + 1);
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);

  // Sample indices are signed and wide enough for obs_first + count + 1
  localparam int unsigned IndexWidth = ProcCountWidth + 2;
  localparam int unsigned TxWordWidth = $clog2(TxBufferWords);
  localparam int unsigned ObsWordWidth = $clog2(ObsBufferWords);
  localparam int unsigned TxSampleSelWidth = $clog2(CaptureSamples / TxBufferWords);
  localparam int unsigned ObsSampleSelWidth = $clog2(CaptureSamples / ObsBufferWords);
  localparam int unsigned EqSideTaps = EqTaps - 1;
  localparam int unsigned WindowFillWidth = $clog2(EqTaps);

  localparam logic signed [IndexWidth-1:0] LastSample = IndexWidth'(CaptureSamples - 1);
  localparam logic signed [IndexWidth-1:0] EqSpan = IndexWidth'(EqCentre);
  localparam logic [TxWordWidth-1:0] LastTxWord = TxWordWidth'(TxBufferWords - 1);
  localparam logic [ObsWordWidth-1:0] LastObsWord = ObsWordWidth'(ObsBufferWords - 1);
  localparam logic [WindowFillWidth-1:0] WindowFull = WindowFillWidth'(EqSideTaps);
  localparam logic [CreditWidth-1:0] WordCredits = CreditWidth'(WordDepth);
  localparam logic [OutCountWidth-1:0] OutCredits = OutCountWidth'(OutDepth);

  typedef logic signed [IndexWidth-1:0] index_t;

  typedef struct packed {
    logic [CaptureSlotWidth-1:0] slot;
    lbg_cap_buf_e                buffer;
    logic [CapReadAddrWidth-1:0] addr;
  } read_body_t;

  typedef struct packed {
    logic    first;
    logic    last;
    lbg_iq_t x;
    lbg_iq_t u;
    lbg_iq_t o;
  } beat_body_t;

  typedef struct packed {
    logic                 first;
    logic                 last;
    lbg_iq_t              x;
    lbg_iq_t              u;
    lbg_iq_t [EqTaps-1:0] o;
  } eq_body_t;

  // Pass state
  logic                                 pass_busy_q;
  logic       [   CaptureSlotWidth-1:0] pass_slot_q;
  logic                                 pass_first_q;
  logic       [     ProcCountWidth-1:0] pass_left_q;
  index_t                               tx_index_q;
  index_t                               tx_end_q;
  index_t                               obs_index_q;
  index_t                               obs_end_q;
  logic       [        TxWordWidth-1:0] tx_word_q;
  logic       [        TxWordWidth-1:0] tx_words_left_q;
  logic       [       ObsWordWidth-1:0] obs_word_q;
  logic       [       ObsWordWidth-1:0] obs_words_left_q;
  logic                                 tx_words_pending_q;
  logic                                 obs_words_pending_q;

  logic                                 req_take;
  index_t                               req_ref_first;
  index_t                               req_ref_end;
  index_t                               req_obs_first;
  index_t                               req_obs_end;
  logic       [        TxWordWidth-1:0] req_tx_word_first;
  logic       [        TxWordWidth-1:0] req_tx_word_last;
  logic       [       ObsWordWidth-1:0] req_obs_word_first;
  logic       [       ObsWordWidth-1:0] req_obs_word_last;

  // Reads
  logic       [        CreditWidth-1:0] tx_credit_q;
  logic       [        CreditWidth-1:0] obs_credit_q;
  logic                                 read_skid_ready;
  logic                                 tx_issue;
  logic                                 obs_issue;
  logic                                 read_issue;
  read_body_t                           read_body;
  read_body_t                           read_port_body;
  logic                                 read_port_valid;
  logic                                 read_taken;
  logic       [     CapReadLatency-1:0] read_inflight_q;
  logic       [     CapReadLatency-1:0] read_obs_q;
  logic                                 tx_word_push;
  logic                                 obs_word_push;

  // Word queues
  logic       [          WordWidth-1:0] tx_word_data;
  logic                                 tx_word_empty;
  logic                                 tx_word_full;
  logic                                 tx_word_pop;
  logic       [          WordWidth-1:0] obs_word_data;
  logic                                 obs_word_empty;
  logic                                 obs_word_full;
  logic                                 obs_word_pop;
  logic       [$clog2(WordDepth+1)-1:0] tx_word_level;
  logic       [$clog2(WordDepth+1)-1:0] obs_word_level;

  // Samples and the equalizer window
  logic                                 tx_outside;
  logic                                 tx_ready;
  logic       [      TxSampleWidth-1:0] tx_sample;
  logic                                 obs_outside;
  logic                                 obs_started_q;
  logic                                 obs_ready;
  lbg_iq_t                              obs_sample;
  lbg_iq_t    [         EqSideTaps-1:0] window_q;
  logic       [    WindowFillWidth-1:0] window_fill_q;
  logic                                 window_full;
  logic                                 admit;
  logic                                 obs_take;
  logic                                 pass_end;
  logic                                 eq_in_valid_q;
  eq_body_t                             eq_in_q;

  // Output queue
  logic       [      OutCountWidth-1:0] out_count_q;
  logic                                 out_room;
  logic                                 out_pop;
  beat_body_t                           out_push_body;
  beat_body_t                           out_pop_body;
  logic                                 out_empty;
  logic                                 out_full;
  logic       [ $clog2(OutDepth+1)-1:0] out_level;

  // Pass request
  assign reader_adapt_req_ready = !pass_busy_q;
  assign req_take = adapt_reader_req.valid && !pass_busy_q;

  assign req_ref_first = index_t'(adapt_reader_req.ref_first);
  assign req_ref_end = req_ref_first + index_t'(adapt_reader_req.count) - index_t'(1);
  assign req_obs_first = index_t'(adapt_reader_req.obs_first) - EqSpan;
  assign req_obs_end = index_t'(adapt_reader_req.obs_first) + index_t'(adapt_reader_req.count) +
      EqSpan - index_t'(1);

  // Words that hold samples inside the buffer, the rest of a pass reads as zero
  assign req_tx_word_first = req_ref_first[SampleIndexWidth-1:TxSampleSelWidth];
  assign req_tx_word_last = (req_ref_end > LastSample) ? LastTxWord :
      req_ref_end[SampleIndexWidth-1:TxSampleSelWidth];
  assign req_obs_word_first = req_obs_first[IndexWidth-1] ? '0 :
      req_obs_first[SampleIndexWidth-1:ObsSampleSelWidth];
  assign req_obs_word_last = (req_obs_end > LastSample) ? LastObsWord :
      req_obs_end[SampleIndexWidth-1:ObsSampleSelWidth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_busy_q <= 1'b0;
      pass_first_q <= 1'b0;
      pass_left_q <= '0;
      tx_words_pending_q <= 1'b0;
      obs_words_pending_q <= 1'b0;
    end else begin
      if (req_take) begin
        pass_busy_q <= 1'b1;
      end else if (pass_end) begin
        pass_busy_q <= 1'b0;
      end
      if (req_take) begin
        pass_first_q <= 1'b1;
      end else if (admit) begin
        pass_first_q <= 1'b0;
      end
      if (req_take) begin
        pass_left_q <= adapt_reader_req.count;
      end else if (admit) begin
        pass_left_q <= pass_left_q - 1'b1;
      end
      if (req_take) begin
        tx_words_pending_q <= 1'b1;
      end else if (tx_issue && tx_words_left_q == '0) begin
        tx_words_pending_q <= 1'b0;
      end
      if (req_take) begin
        obs_words_pending_q <= 1'b1;
      end else if (obs_issue && obs_words_left_q == '0) begin
        obs_words_pending_q <= 1'b0;
      end
    end
  end

  // Indices and word pointers carry no reset, because pass_busy_q gates every use
  always_ff @(posedge clk) begin
    if (req_take) begin
      pass_slot_q <= adapt_reader_req.slot;
      tx_end_q <= req_ref_end;
      obs_end_q <= req_obs_end;
    end
    if (req_take) begin
      tx_index_q <= req_ref_first;
    end else if (admit) begin
      tx_index_q <= tx_index_q + index_t'(1);
    end
    if (req_take) begin
      obs_index_q <= req_obs_first;
    end else if (obs_take) begin
      obs_index_q <= obs_index_q + index_t'(1);
    end
    if (req_take) begin
      tx_word_q <= req_tx_word_first;
      tx_words_left_q <= req_tx_word_last - req_tx_word_first;
    end else if (tx_issue) begin
      tx_word_q <= tx_word_q + 1'b1;
      tx_words_left_q <= tx_words_left_q - 1'b1;
    end
    if (req_take) begin
      obs_word_q <= req_obs_word_first;
      obs_words_left_q <= req_obs_word_last - req_obs_word_first;
    end else if (obs_issue) begin
      obs_word_q <= obs_word_q + 1'b1;
      obs_words_left_q <= obs_words_left_q - 1'b1;
    end
  end

  // Read issue. Observation words go first, so the equalizer window fills before the first
  // transmit word is needed, and every read has a place waiting in its word queue.
  assign obs_issue  = read_skid_ready && obs_words_pending_q && obs_credit_q != '0;
  assign tx_issue   = read_skid_ready && tx_words_pending_q && tx_credit_q != '0 && !obs_issue;
  assign read_issue = tx_issue || obs_issue;

  always_comb begin
    read_body.slot = pass_slot_q;
    if (obs_issue) begin
      read_body.buffer = CapBufObs;
      read_body.addr   = CapReadAddrWidth'(obs_word_q);
    end else begin
      read_body.buffer = CapBufTx;
      read_body.addr   = CapReadAddrWidth'(tx_word_q);
    end
  end

  lbg_skid #(
      .Width($bits(read_body_t))
  ) u_read_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (read_issue),
      .in_ready (read_skid_ready),
      .in_data  (read_body),
      .out_valid(read_port_valid),
      .out_ready(capture_reader_rd_ready),
      .out_data (read_port_body)
  );

  always_comb begin
    reader_capture_rd_req.valid  = read_port_valid;
    reader_capture_rd_req.slot   = read_port_body.slot;
    reader_capture_rd_req.buffer = read_port_body.buffer;
    reader_capture_rd_req.addr   = read_port_body.addr;
  end

  assign read_taken = read_port_valid && capture_reader_rd_ready;

  // The answer comes a fixed number of clocks after the request, in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_inflight_q <= '0;
      read_obs_q <= '0;
    end else begin
      read_inflight_q <= {read_inflight_q[CapReadLatency-2:0], read_taken};
      read_obs_q <= {read_obs_q[CapReadLatency-2:0], read_port_body.buffer == CapBufObs};
    end
  end

  assign tx_word_push  = read_inflight_q[CapReadLatency-1] && !read_obs_q[CapReadLatency-1];
  assign obs_word_push = read_inflight_q[CapReadLatency-1] && read_obs_q[CapReadLatency-1];

  // Credits count the places of a word queue not yet claimed by a read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_credit_q  <= WordCredits;
      obs_credit_q <= WordCredits;
    end else begin
      if (tx_issue != tx_word_pop) begin
        tx_credit_q <= tx_issue ? tx_credit_q - 1'b1 : tx_credit_q + 1'b1;
      end
      if (obs_issue != obs_word_pop) begin
        obs_credit_q <= obs_issue ? obs_credit_q - 1'b1 : obs_credit_q + 1'b1;
      end
    end
  end

  // Word queues
  lbg_fifo #(
      .Depth(WordDepth),
      .Width(WordWidth)
  ) u_tx_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (tx_word_push),
      .push_data(capture_reader_rd_rsp.data),
      .full     (tx_word_full),
      .pop      (tx_word_pop),
      .pop_data (tx_word_data),
      .empty    (tx_word_empty),
      .level    (tx_word_level)
  );

  lbg_fifo #(
      .Depth(WordDepth),
      .Width(WordWidth)
  ) u_obs_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (obs_word_push),
      .push_data(capture_reader_rd_rsp.data),
      .full     (obs_word_full),
      .pop      (obs_word_pop),
      .pop_data (obs_word_data),
      .empty    (obs_word_empty),
      .level    (obs_word_level)
  );

  // Transmit sample of the next beat
  assign tx_outside = tx_index_q > LastSample;
  assign tx_ready = tx_outside || !tx_word_empty;
  assign tx_sample = tx_outside ? '0 :
      tx_word_data[tx_index_q[TxSampleSelWidth-1:0]*TxSampleWidth+:TxSampleWidth];
  assign tx_word_pop = admit && !tx_outside &&
      (tx_index_q[TxSampleSelWidth-1:0] == '1 || tx_index_q == tx_end_q);

  // Next observation sample of the window. Zeros before the buffer start wait for the first
  // word, so beat 0 comes at the same clock wherever the pass starts.
  assign obs_outside = obs_index_q[IndexWidth-1] || obs_index_q > LastSample;
  assign obs_ready = !obs_word_empty || (obs_outside && obs_started_q);
  assign obs_sample = obs_outside ? '0 :
      obs_word_data[obs_index_q[ObsSampleSelWidth-1:0]*IqWidth+:IqWidth];
  assign obs_word_pop = obs_take && !obs_outside &&
      (obs_index_q[ObsSampleSelWidth-1:0] == '1 || obs_index_q == obs_end_q);

  // A beat enters the equalizer with its four window samples and the newest one
  assign window_full = window_fill_q == WindowFull;
  assign out_room = out_count_q != OutCredits;
  assign admit = pass_busy_q && window_full && obs_ready && tx_ready && out_room;
  assign obs_take = pass_busy_q && obs_ready && (!window_full || admit);
  assign pass_end = admit && pass_left_q == ProcCountWidth'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obs_started_q <= 1'b0;
    end else if (req_take) begin
      obs_started_q <= 1'b0;
    end else if (pass_busy_q && !obs_word_empty) begin
      obs_started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_fill_q <= '0;
    end else if (pass_end) begin
      window_fill_q <= '0;
    end else if (obs_take && !window_full) begin
      window_fill_q <= window_fill_q + 1'b1;
    end
  end

  // Entry k - 1 of the window holds sample n+2-k of the beat about to enter
  always_ff @(posedge clk) begin
    if (obs_take) begin
      window_q <= {window_q[EqSideTaps-2:0], obs_sample};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_in_valid_q <= 1'b0;
    end else begin
      eq_in_valid_q <= admit;
    end
  end

  always_ff @(posedge clk) begin
    if (admit) begin
      eq_in_q.first <= pass_first_q;
      eq_in_q.last <= pass_left_q == ProcCountWidth'(1);
      eq_in_q.x <= tx_sample[IqWidth-1:0];
      eq_in_q.u <= tx_sample[TxSampleWidth-1:IqWidth];
      eq_in_q.o <= {window_q, obs_sample};
    end
  end

  always_comb begin
    reader_model_eq.valid = eq_in_valid_q;
    reader_model_eq.first = eq_in_q.first;
    reader_model_eq.last = eq_in_q.last;
    reader_model_eq.x = eq_in_q.x;
    reader_model_eq.u = eq_in_q.u;
    reader_model_eq.o = eq_in_q.o;
  end

  // Beats claim their place in the output queue when they enter the equalizer
  assign out_pop = !out_empty && adapt_reader_beat_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q <= '0;
    end else if (admit != out_pop) begin
      out_count_q <= admit ? out_count_q + 1'b1 : out_count_q - 1'b1;
    end
  end

  always_comb begin
    out_push_body.first = model_reader_eq.first;
    out_push_body.last = model_reader_eq.last;
    out_push_body.x = model_reader_eq.x;
    out_push_body.u = model_reader_eq.u;
    out_push_body.o = model_reader_eq.o;
  end

  lbg_fifo #(
      .Depth(OutDepth),
      .Width($bits(beat_body_t))
  ) u_out_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (model_reader_eq.valid),
      .push_data(out_push_body),
      .full     (out_full),
      .pop      (out_pop),
      .pop_data (out_pop_body),
      .empty    (out_empty),
      .level    (out_level)
  );

  always_comb begin
    reader_adapt_beat.valid = !out_empty;
    reader_adapt_beat.first = out_pop_body.first;
    reader_adapt_beat.last = out_pop_body.last;
    reader_adapt_beat.x = out_pop_body.x;
    reader_adapt_beat.u = out_pop_body.u;
    reader_adapt_beat.o = out_pop_body.o;
  end

  // Queue flags and the answer's valid are covered by the credits and checked by the binds
  logic unused_flags;
  assign unused_flags = ^{tx_word_full, obs_word_full, out_full, tx_word_level, obs_word_level,
                          out_level, capture_reader_rd_rsp.valid};

endmodule
