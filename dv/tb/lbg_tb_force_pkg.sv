// Adaptation ops that a case makes the beam stores refuse or holds at a store port, and the
// clocks of the events that a timed write is placed against, shared by the player and
// lbg_tb_force
package lbg_tb_force_pkg;
  import lbg_pkg::*;

  lbg_store_op_e refuse_op[NumChains];
  int unsigned refuse_skip[NumChains];
  int unsigned refuse_left[NumChains];
  int unsigned refused[NumChains];

  // Adaptation requests of every op code that each store has seen since the case marked it,
  // and the clocks at which the first of them arrived
  localparam int unsigned OpHistory = 8;

  int unsigned store_ops[NumChains][8];
  longint unsigned op_arrival_clock[NumChains][8][OpHistory];

  lbg_store_op_e hold_op[NumChains];
  int unsigned hold_skip[NumChains];
  int unsigned hold_left[NumChains];
  int unsigned hold_clocks[NumChains];
  int unsigned held[NumChains];
  bit holding[NumChains];

  // Events at unit ports of the adaptation engine and the beam stores that a timed write or a
  // check is placed against, with the falling edges counted as clocks and the clock and count
  // of each event
  typedef enum int unsigned {
    EventQualityLast,
    EventQuality,
    EventTake,
    EventRelease,
    EventAccum,
    EventAccumTake,
    EventSolve,
    EventCompile,
    EventCompileDone,
    EventCompileIdle,
    EventAnswer,
    EventRequest,
    EventEnable,
    EventWindow,
    EventPreload,
    EventCount
  } event_e;

  localparam int unsigned EventHistory = 8;

  longint unsigned clock;
  longint unsigned event_clock[EventCount];
  int unsigned event_count[EventCount];
  longint unsigned event_history[EventCount][EventHistory];
  // The clock of the event pulse that the last timed write was placed against
  longint unsigned timed_pulse;

  // The latest window requests that reached each chain's beam store, with the clock of their
  // arrival and of the completing cycle of their APB access (0 while it is open)
  localparam int unsigned WindowHistory = 8;

  typedef struct {
    logic [ApbAddrWidth-1:0] addr;
    bit write;
    longint unsigned arrival;
    longint unsigned done;
  } window_request_t;

  window_request_t window_request[NumChains][WindowHistory];
  int unsigned window_count[NumChains];

  function automatic bit parse_event(string name, output event_e kind);
    kind = EventQuality;
    case (name)
      "qlast": kind = EventQualityLast;
      "quality": kind = EventQuality;
      "take": kind = EventTake;
      "release": kind = EventRelease;
      "accum": kind = EventAccum;
      "xe": kind = EventAccumTake;
      "solve": kind = EventSolve;
      "compile": kind = EventCompile;
      "compiledone": kind = EventCompileDone;
      "compileidle": kind = EventCompileIdle;
      "answer": kind = EventAnswer;
      "request": kind = EventRequest;
      "enable": kind = EventEnable;
      "window": kind = EventWindow;
      "preload": kind = EventPreload;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function automatic bit parse_op(string name, output lbg_store_op_e op);
    op = StoreOpMapTrial;
    case (name)
      "maptrial": op = StoreOpMapTrial;
      "write": op = StoreOpWrite;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function automatic bit parse_control_op(string name, output lbg_store_op_e op);
    op = StoreOpReserve;
    case (name)
      "reserve": op = StoreOpReserve;
      "free": op = StoreOpFree;
      "maptrial": op = StoreOpMapTrial;
      "accept": op = StoreOpAccept;
      "rollback": op = StoreOpRollback;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

endpackage
