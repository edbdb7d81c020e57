// Capture engine sizes, states, reject reasons and records
package lbg_capture_pkg;

  import lbg_pkg::*;

  // Buffers
  localparam int unsigned CaptureSlotWidth = (CaptureSlots > 1) ? $clog2(CaptureSlots) : 1;
  localparam int unsigned WordSamples = 8;
  localparam int unsigned WordWidth = WordSamples * IqWidth;
  localparam int unsigned BufferWords = CaptureSamples / WordSamples;
  localparam int unsigned BufferAddrWidth = $clog2(BufferWords);
  localparam int unsigned WindowBeats = CaptureSamples / Lanes;
  localparam int unsigned BeatsPerWord = WordSamples / Lanes;
  localparam int unsigned BeatCountWidth = $clog2(WindowBeats);
  localparam int unsigned WordPosWidth = $clog2(BeatsPerWord);

  // Configuration widths
  localparam int unsigned DelayWidth = 16;
  localparam int unsigned WatchdogWidth = 32;
  localparam logic [WatchdogWidth-1:0] WatchdogReset = 32'h0004_0000;

  // Clocks between a tap or observation beat at the ports and its use by the slots. An
  // execution record reaches the ports 3 clocks after the tap beat of its start and takes 5
  // clocks to arm a slot, so every trigger and every next command is seen in sample order.
  localparam int unsigned StreamDelay = 8;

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
    RejectWatchdog    = 3'd6
  } lbg_reject_reason_e;

  localparam int unsigned NumRejectReasons = 6;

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
    lbg_beat_t data;
  } lbg_capture_beat_t;

  typedef struct packed {
    logic            valid;
    lbg_sample_num_t number;
  } lbg_capture_mark_t;

  // Observation beat after the input register, with its saturation flag
  typedef struct packed {
    logic                 valid;
    lbg_chain_id_t        chain;
    logic [PortWidth-1:0] port;
    logic                 saturated;
    lbg_beat_t            data;
  } lbg_capture_obs_t;

endpackage
