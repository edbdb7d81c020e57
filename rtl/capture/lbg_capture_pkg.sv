// Capture engine sizes, states, reject reasons and records
package lbg_capture_pkg;

  import lbg_pkg::*;

  // Buffers. A transmit word holds four samples of x and u, an observation word eight of o.
  localparam int unsigned CaptureSlotWidth = (CaptureSlots > 1) ? $clog2(CaptureSlots) : 1;
  localparam int unsigned WordSamples = 8;
  localparam int unsigned WordWidth = WordSamples * IqWidth;
  localparam int unsigned TxWordSamples = 4;
  localparam int unsigned TxSampleWidth = 2 * IqWidth;
  localparam int unsigned WindowBeats = CaptureSamples / Lanes;
  localparam int unsigned BeatCountWidth = $clog2(WindowBeats);
  localparam int unsigned ObsBeatsPerWord = WordSamples / Lanes;
  localparam int unsigned ObsWordPosWidth = $clog2(ObsBeatsPerWord);
  localparam int unsigned TxBeatsPerWord = TxWordSamples / Lanes;
  localparam int unsigned TxWordPosWidth = $clog2(TxBeatsPerWord);

  // Configuration widths
  localparam int unsigned DelayWidth = 16;
  localparam int unsigned WatchdogWidth = 32;
  localparam logic [WatchdogWidth-1:0] WatchdogReset = 32'h0004_0000;

  // Registers between the ports and the slots. The tap needs one for its early trigger compare,
  // and the observation stream waits for the DAC record, which the chain registers once more.
  localparam int unsigned TapDelay = 2;
  localparam int unsigned DacDelay = 2;
  localparam int unsigned ObsDelay = 3;

  typedef enum logic [1:0] {
    CapIdle     = 2'd0,
    CapArmed    = 2'd1,
    CapFilling  = 2'd2,
    CapComplete = 2'd3
  } lbg_capture_state_e;

  typedef enum logic [2:0] {
    RejectNone        = 3'd0,
    RejectNextCommand = 3'd1,
    RejectRefMissing  = 3'd2,
    RejectObsMissing  = 3'd3,
    RejectPortChange  = 3'd4,
    RejectSaturation  = 3'd5,
    RejectWatchdog    = 3'd6,
    RejectDacMiss     = 3'd7
  } lbg_reject_reason_e;

  localparam int unsigned NumRejectReasons = 7;

  // What a completed capture measured
  typedef struct packed {
    lbg_chain_id_t        chain;
    lbg_beam_id_t         beam;
    logic [PortWidth-1:0] port;
    lbg_slot_id_t         beam_slot;
    lbg_gen_t             generation;
  } lbg_capture_rec_t;

  // Head of the completion queue toward the adaptation engine
  typedef struct packed {
    logic                        valid;
    logic [CaptureSlotWidth-1:0] slot;
    lbg_capture_rec_t            rec;
  } lbg_capture_head_t;

  // Tap beat at the slots, and its position one stage earlier for the trigger compare
  typedef struct packed {
    logic      valid;
    lbg_beat_t u;
    lbg_beat_t x;
  } lbg_capture_beat_t;

  typedef struct packed {
    logic            valid;
    lbg_sample_num_t number;
  } lbg_capture_mark_t;

  // Observation beat after the input registers, with its saturation flag
  typedef struct packed {
    logic                 valid;
    lbg_chain_id_t        chain;
    logic [PortWidth-1:0] port;
    logic                 saturated;
    lbg_beat_t            data;
  } lbg_capture_obs_t;

  // Buffer read port of the adaptation engine. The transmit buffer holds four samples a word,
  // sample 4w+j in bits 64j+63:64j of word w with x in the low and u in the high 32 bits. The
  // observation buffer holds eight samples a word as the register window sees them. A request
  // is taken on a clock with valid and ready both high, and its word is on the response exactly
  // CapReadLatency clocks later.
  localparam int unsigned TxBufferWords = CaptureSamples / 4;
  localparam int unsigned ObsBufferWords = CaptureSamples / 8;
  localparam int unsigned CapReadAddrWidth = $clog2(TxBufferWords);
  localparam int unsigned CapReadLatency = 3;

  typedef enum logic {
    CapBufTx  = 1'b0,
    CapBufObs = 1'b1
  } lbg_cap_buf_e;

  typedef struct packed {
    logic                        valid;
    logic [CaptureSlotWidth-1:0] slot;
    lbg_cap_buf_e                buffer;
    logic [CapReadAddrWidth-1:0] addr;
  } lbg_cap_rd_req_t;

  typedef struct packed {
    logic                 valid;
    logic [WordWidth-1:0] data;
  } lbg_cap_rd_rsp_t;

endpackage
