// Build constants and the structs that pass between units
package lbg_pkg;

  // Build selection
`ifdef LBG_SMALL
  localparam bit SmallBuild = 1'b1;
`else
  localparam bit SmallBuild = 1'b0;
`endif

  localparam int unsigned NumChains = SmallBuild ? 1 : 4;
  localparam int unsigned Lanes = SmallBuild ? 1 : 2;
  localparam int unsigned NumBeams = SmallBuild ? 8 : 16;
  localparam int unsigned NumSpares = 2;
  localparam int unsigned NumSlots = NumBeams + NumSpares;
  // Output beats per accepted input beat
  localparam int unsigned OutBeatsPerInput = SmallBuild ? 2 : 1;

  // Widths
  localparam int unsigned SampleWidth = 16;
  localparam int unsigned IqWidth = 2 * SampleWidth;
  localparam int unsigned SampleNumWidth = 48;
  localparam int unsigned ChainIdWidth = 2;
  localparam int unsigned PortWidth = 2;
  localparam int unsigned BeamIdWidth = 5;
  localparam int unsigned SlotIdWidth = 5;
  localparam int unsigned GenWidth = 8;
  localparam int unsigned NumBranches = 8;
  localparam int unsigned BranchDelayWidth = 3;
  localparam int unsigned LutEntries = 64;
  localparam int unsigned LutIndexWidth = 6;
  localparam int unsigned LutFracWidth = 9;
  localparam int unsigned MagWidth = LutIndexWidth + LutFracWidth;
  localparam int unsigned CfrStages = 2;
  localparam int unsigned CpgsPerStage = 8;
  localparam int unsigned PulseTaps = 127;
  localparam int unsigned CaptureSamples = 8192;
  localparam int unsigned CaptureSlots = 2;
  localparam int unsigned CmdQueueDepth = 8;
  localparam int unsigned OutFifoDepth = 256;
  localparam int unsigned ApbAddrWidth = 20;
  localparam int unsigned ApbDataWidth = 32;

  // Beam id 31 marks the TX-off period and is never a beam
  localparam logic [BeamIdWidth-1:0] BeamTxOff = 5'd31;

  // Clocks from a beat's valid at the actuator input to its lane selects
  localparam int unsigned SwitchLead = 4;

  // Clocks from a beat's valid at the actuator input to its working-LUT read
  localparam int unsigned ActLutReadDelay = 24;

  // Pipeline depths of the arithmetic primitives, in advance steps
  localparam int unsigned MagLatency = 20;
  localparam int unsigned RecipLatency = 14;
  localparam int unsigned RecipMantWidth = 18;
  localparam int unsigned RecipShiftWidth = 6;

  typedef logic [SampleNumWidth-1:0] lbg_sample_num_t;
  typedef logic [BeamIdWidth-1:0] lbg_beam_id_t;
  typedef logic [SlotIdWidth-1:0] lbg_slot_id_t;
  typedef logic [GenWidth-1:0] lbg_gen_t;
  typedef logic [ChainIdWidth-1:0] lbg_chain_id_t;

  // Complex sample, I in the low half as on every stream
  typedef struct packed {
    logic signed [SampleWidth-1:0] q;
    logic signed [SampleWidth-1:0] i;
  } lbg_iq_t;

  typedef lbg_iq_t [Lanes-1:0] lbg_beat_t;

  // Beam command as carried on s_axis_beam tdata
  typedef struct packed {
    logic [9:0]      reserved;
    logic            capture;
    lbg_beam_id_t    beam;
    lbg_sample_num_t start;
  } lbg_beam_cmd_t;

  // Observation tuser
  typedef struct packed {
    logic                 over_range;
    logic [PortWidth-1:0] port;
  } lbg_obs_user_t;

  // Active configuration of one chain, copied from the shadows on commit
  typedef struct packed {
    logic [NumBranches-1:0][BranchDelayWidth-1:0] gmp_x_delay;
    logic [NumBranches-1:0][BranchDelayWidth-1:0] gmp_mag_delay;
    logic                                         dpd_bypass;
    logic [CfrStages-1:0][SampleWidth-1:0]        cfr_threshold;
    logic [CfrStages-1:0]                         cfr_enable;
    logic [15:0]                                  capture_settle;
    logic [15:0]                                  capture_delay;
  } lbg_chain_cfg_t;

  // Switcher state seen by the register bank
  typedef struct packed {
    lbg_sample_num_t sample_num;
    lbg_beam_id_t    active_beam;
    lbg_slot_id_t    active_slot;
    logic            active_valid;
    logic            active_half;
    logic [3:0]      queue_level;
    logic            preload_busy;
  } lbg_chain_status_t;

  // One-clock event strobes of one chain, counted and raised as interrupts
  typedef struct packed {
    logic                      switched;
    logic                      late;
    logic                      invalid_beam;
    logic [CfrStages-1:0][1:0] cfr_drop_count;
    logic [1:0]                dpd_sat_count;
  } lbg_chain_event_t;

  // Registered window bus from the register bank, one access outstanding
  typedef struct packed {
    logic                    valid;
    logic                    write;
    logic [ApbAddrWidth-1:0] addr;
    logic [ApbDataWidth-1:0] wdata;
  } lbg_win_req_t;

  typedef struct packed {
    logic                    valid;
    logic                    err;
    logic [ApbDataWidth-1:0] rdata;
  } lbg_win_rsp_t;

  // Per-lane set select and blanking from the switcher
  typedef struct packed {
    logic half;
    logic blank;
  } lbg_lane_sel_t;

  typedef lbg_lane_sel_t [Lanes-1:0] lbg_beat_sel_t;

  // Working-LUT entry: base in the low word, halved slope in the high word
  typedef struct packed {
    lbg_iq_t slope;
    lbg_iq_t base;
  } lbg_lut_word_t;

  typedef struct packed {
    logic                            valid;
    logic                            half;
    logic [LutIndexWidth-1:0]        entry;
    lbg_lut_word_t [NumBranches-1:0] data;
  } lbg_lut_write_t;

  // Slot word: one entry index of all eight branches
  typedef lbg_iq_t [NumBranches-1:0] lbg_slot_word_t;

  // Actuator output tap for the capture engine: x as it entered the actuator and u as it left
  typedef struct packed {
    logic            valid;
    lbg_sample_num_t number;
    lbg_beat_t       u;
    lbg_beat_t       x;
  } lbg_tap_t;

  // One m_axis_dac handshake and the lane-0 number of its beat
  typedef struct packed {
    logic            valid;
    lbg_sample_num_t number;
  } lbg_dac_tap_t;

  // Command execution seen by the capture engine, one per switch of a chain
  typedef struct packed {
    logic            valid;
    logic            capture;
    lbg_beam_id_t    beam;
    lbg_slot_id_t    slot;
    lbg_gen_t        generation;
    lbg_sample_num_t start;
  } lbg_cmd_exec_t;

  // Beam-store port of the adaptation engine. Reserve moves a spare straight to TARGET, and
  // code 7 is left unused and always refused.
  typedef enum logic [2:0] {
    StoreOpReserve  = 3'd0,
    StoreOpRead     = 3'd1,
    StoreOpWrite    = 3'd2,
    StoreOpMapTrial = 3'd3,
    StoreOpAccept   = 3'd4,
    StoreOpRollback = 3'd5,
    StoreOpFree     = 3'd6
  } lbg_store_op_e;

  typedef struct packed {
    logic                     valid;
    lbg_store_op_e            op;
    lbg_beam_id_t             beam;
    lbg_slot_id_t             slot;
    logic [LutIndexWidth-1:0] entry;
    lbg_slot_word_t           wdata;
  } lbg_store_req_t;

  typedef struct packed {
    logic           valid;
    logic           ok;
    lbg_slot_id_t   slot;
    lbg_gen_t       generation;
    lbg_slot_word_t rdata;
  } lbg_store_rsp_t;

  // Capture engine events and configuration
  typedef struct packed {
    logic complete;
    logic rejected;
    logic declined;
  } lbg_capture_event_t;

endpackage
