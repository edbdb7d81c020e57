// Makes the beam store of a chain refuse the adaptation ops that the case names, holds a
// control op at a chain's store port, and clocks the events that a timed write is placed against
module lbg_tb_force (
    input logic clk,
    input logic rst_n
);
  import lbg_pkg::*;

  // The store decides an op on adapt_op_ok from the clock after the request arrives until it
  // answers. Holding it low over that span refuses the op the way the store refuses any op its
  // state forbids: ok = 0 in the answer and nothing changed. The force is applied and released
  // on falling edges, away from the store's own clock edge, and released by a reset, after
  // which no answer comes. The first refuse_skip matching ops pass, so a case can pick one
  // compile write by its entry.
  for (genvar chain = 0; chain < NumChains; chain++) begin : g_chain
    logic requested;
    logic answered;
    bit   armed = 1'b0;
    bit   forcing = 1'b0;

    assign requested = lbg_tb.u_dut.g_chain[chain].u_chain.u_store.adapt_store_req.valid
        && lbg_tb.u_dut.g_chain[chain].u_chain.u_store.adapt_store_req.op
        == lbg_tb_force_pkg::refuse_op[chain];
    assign answered = lbg_tb.u_dut.g_chain[chain].u_chain.u_store.store_adapt_rsp.valid;

    always @(negedge clk) begin
      if (forcing && (answered || !rst_n)) begin
        release lbg_tb.u_dut.g_chain[chain].u_chain.u_store.adapt_op_ok;
        forcing = 1'b0;
      end
      if (armed && rst_n) begin
        force lbg_tb.u_dut.g_chain[chain].u_chain.u_store.adapt_op_ok = 1'b0;
        forcing = 1'b1;
      end
      armed = 1'b0;
      if (requested && rst_n && lbg_tb_force_pkg::refuse_skip[chain] != 0) begin
        lbg_tb_force_pkg::refuse_skip[chain]--;
      end else if (requested && rst_n && lbg_tb_force_pkg::refuse_left[chain] != 0) begin
        armed = 1'b1;
        lbg_tb_force_pkg::refuse_left[chain]--;
        lbg_tb_force_pkg::refused[chain]++;
      end
    end
  end

  // A control op waits at the store port while the chain's arbiter sees no op, which is how it
  // waits behind a request of the compiler. The arbiter's op input is forced to no op from the
  // falling edge of the first clock the control offers a matching op, so the arbiter never
  // takes it there, and released hold_clocks falling edges later, so the control's op, or
  // whatever it offers by then, is taken from that clock on. Every op of the chain waits while
  // the force lasts. Ops that pass before the hold are counted when the arbiter takes them. The
  // bound checkers give an expired timer and a disabled chain's cleanup 64 clocks, so a hold
  // stays well under that.
  for (genvar chain = 0; chain < NumChains; chain++) begin : g_hold
    lbg_adapt_ctrl_pkg::lbg_ctrl_op_t op;
    logic offered;
    logic matching;
    logic taken;
    int unsigned remaining = 0;

    assign op = lbg_tb.u_dut.u_adapt.u_ctrl.ctrl_store_op;
    assign offered = op.valid && op.chain == lbg_chain_id_t'(chain);
    assign matching = offered && op.op == lbg_tb_force_pkg::hold_op[chain];
    assign taken = lbg_tb.u_dut.u_adapt.g_store[chain].u_arb.arb_ctrl_taken;

    always @(negedge clk) begin
      if (lbg_tb_force_pkg::holding[chain]) begin
        remaining--;
        if (remaining == 0 || !rst_n) begin
          release lbg_tb.u_dut.u_adapt.g_store[chain].u_arb.ctrl_arb_op;
          lbg_tb_force_pkg::holding[chain] = 1'b0;
          lbg_tb_pkg::lbg_tb_log::info($sformatf(
                                       "store port of chain %0d released, %s offered",
                                       chain,
                                       offered ? op.op.name() : "no op"
                                       ));
        end
      end else if (matching && rst_n && lbg_tb_force_pkg::hold_left[chain] != 0) begin
        if (lbg_tb_force_pkg::hold_skip[chain] != 0) begin
          if (taken) lbg_tb_force_pkg::hold_skip[chain]--;
        end else begin
          force lbg_tb.u_dut.u_adapt.g_store[chain].u_arb.ctrl_arb_op = '0;
          lbg_tb_force_pkg::holding[chain] = 1'b1;
          remaining = lbg_tb_force_pkg::hold_clocks[chain];
          lbg_tb_force_pkg::hold_left[chain]--;
          lbg_tb_force_pkg::held[chain]++;
          lbg_tb_pkg::lbg_tb_log::info($sformatf(
                                       "store port of chain %0d holds op %s for %0d clocks",
                                       chain,
                                       lbg_tb_force_pkg::hold_op[chain].name(),
                                       remaining
                                       ));
        end
      end
    end
  end

  // Every adaptation request at the beam stores logged in verbose runs
  for (genvar chain = 0; chain < NumChains; chain++) begin : g_log
    lbg_store_req_t request;

    assign request = lbg_tb.u_dut.g_chain[chain].u_chain.u_store.adapt_store_req;

    always @(negedge clk) begin
      if (lbg_tb_pkg::lbg_tb_log::verbose && request.valid && request.op != StoreOpRead
          && request.op != StoreOpWrite)
        lbg_tb_pkg::lbg_tb_log::info($sformatf(
                                     "store %0d request %s beam %0d slot %0d",
                                     chain,
                                     request.op.name(),
                                     request.beam,
                                     request.slot
                                     ));
    end
  end

  // Falling edges counted, and the events that a timed write is placed against: the last beat
  // of a capture into the quality monitor, its done pulse, the take of a queue head, a capture
  // release, the accumulator's done pulse and every beat it takes, solver and compiler starts,
  // the compiler's done pulse, the first clock in which the compiler is no longer busy, any
  // answer on a store's adaptation port, a request on the adaptation engine's register window,
  // a change of the chain enables that the engine sees, a window request that reaches a beam
  // store and the start of a preload at a store, and the clocks at which adaptation requests
  // reach the stores
  logic [lbg_tb_force_pkg::EventCount-1:0] happened;
  logic [NumChains-1:0] store_answered;
  logic [NumChains-1:0] window_requested;
  logic [NumChains-1:0] preload_started;
  logic [NumChains-1:0] enable_q = '0;
  logic compiler_busy_q = 1'b0;
  logic apb_completed;
  int unsigned window_last;
  int unsigned window_next;
  lbg_store_req_t store_request[NumChains];

  for (genvar chain = 0; chain < NumChains; chain++) begin : g_answer
    assign store_answered[chain] =
        lbg_tb.u_dut.g_chain[chain].u_chain.u_store.store_adapt_rsp.valid;
    assign store_request[chain] = lbg_tb.u_dut.g_chain[chain].u_chain.u_store.adapt_store_req;
    assign window_requested[chain] = lbg_tb.u_dut.chain_win_req[chain].valid;
    assign preload_started[chain] =
        lbg_tb.u_dut.g_chain[chain].u_chain.u_store.switcher_store_preload_start;
  end

  assign apb_completed = lbg_tb.u_pins.psel && lbg_tb.u_pins.penable && lbg_tb.u_pins.pready;

  always_comb begin
    happened = '0;
    happened[lbg_tb_force_pkg::EventQualityLast] =
        lbg_tb.u_dut.u_adapt.u_quality.model_quality_beat.valid
        && lbg_tb.u_dut.u_adapt.u_quality.model_quality_beat.last;
    happened[lbg_tb_force_pkg::EventQuality] = lbg_tb.u_dut.u_adapt.u_quality.quality_adapt_done;
    happened[lbg_tb_force_pkg::EventTake] = lbg_tb.u_dut.u_adapt.adapt_capture_head_ready;
    happened[lbg_tb_force_pkg::EventRelease] = |lbg_tb.u_dut.u_adapt.adapt_capture_release;
    happened[lbg_tb_force_pkg::EventAccum] = lbg_tb.u_dut.u_adapt.u_accum.accum_adapt_done;
    happened[lbg_tb_force_pkg::EventAccumTake] =
        lbg_tb.u_dut.u_adapt.u_accum.adapt_accum_xe.valid
        && lbg_tb.u_dut.u_adapt.u_accum.accum_adapt_xe_ready;
    happened[lbg_tb_force_pkg::EventSolve] = lbg_tb.u_dut.u_adapt.u_solver.adapt_solver_start;
    happened[lbg_tb_force_pkg::EventCompile] = lbg_tb.u_dut.u_adapt.u_compiler.adapt_compiler_start;
    happened[lbg_tb_force_pkg::EventCompileDone] =
        lbg_tb.u_dut.u_adapt.u_compiler.compiler_adapt_done;
    happened[lbg_tb_force_pkg::EventCompileIdle] =
        !lbg_tb.u_dut.u_adapt.u_compiler.compiler_adapt_busy && compiler_busy_q;
    happened[lbg_tb_force_pkg::EventAnswer] = |store_answered;
    happened[lbg_tb_force_pkg::EventRequest] = lbg_tb.u_dut.u_adapt.regs_adapt_win_req.valid;
    happened[lbg_tb_force_pkg::EventEnable] =
        lbg_tb.u_dut.u_adapt.regs_adapt_chain_enable != enable_q;
    happened[lbg_tb_force_pkg::EventWindow] = |window_requested;
    happened[lbg_tb_force_pkg::EventPreload] = |preload_started;
  end

  always @(negedge clk) begin
    lbg_tb_force_pkg::clock++;
    for (int k = 0; k < lbg_tb_force_pkg::EventCount; k++) begin
      if (happened[k] === 1'b1 && rst_n) begin
        lbg_tb_force_pkg::event_clock[k] = lbg_tb_force_pkg::clock;
        lbg_tb_force_pkg::event_history[k][lbg_tb_force_pkg::event_count[k]
            % lbg_tb_force_pkg::EventHistory] = lbg_tb_force_pkg::clock;
        lbg_tb_force_pkg::event_count[k]++;
      end
    end
    enable_q = lbg_tb.u_dut.u_adapt.regs_adapt_chain_enable;
    compiler_busy_q = lbg_tb.u_dut.u_adapt.u_compiler.compiler_adapt_busy === 1'b1;

    // adaptation requests counted by op, with their arrival clocks on the same count as the
    // events
    for (int chain = 0; chain < NumChains; chain++) begin
      if (store_request[chain].valid === 1'b1 && rst_n) begin
        automatic int unsigned op = int'(store_request[chain].op);
        automatic int unsigned seen = lbg_tb_force_pkg::store_ops[chain][op];
        if (seen < lbg_tb_force_pkg::OpHistory)
          lbg_tb_force_pkg::op_arrival_clock[chain][op][seen] = lbg_tb_force_pkg::clock;
        lbg_tb_force_pkg::store_ops[chain][op]++;
      end
    end

    // window requests at the stores after the hold of a disabled chain, and the completing
    // cycle of the APB access that each one belongs to
    for (int chain = 0; chain < NumChains; chain++) begin
      window_last = (lbg_tb_force_pkg::window_count[chain] + lbg_tb_force_pkg::WindowHistory - 1)
          % lbg_tb_force_pkg::WindowHistory;
      if (apb_completed === 1'b1 && lbg_tb_force_pkg::window_count[chain] != 0
          && lbg_tb_force_pkg::window_request[chain][window_last].done == 0)
        lbg_tb_force_pkg::window_request[chain][window_last].done = lbg_tb_force_pkg::clock;
      if (window_requested[chain] === 1'b1 && rst_n) begin
        window_next = lbg_tb_force_pkg::window_count[chain] % lbg_tb_force_pkg::WindowHistory;
        lbg_tb_force_pkg::window_request[chain][window_next] = '{
            addr: lbg_tb.u_dut.chain_win_req[chain].addr,
            write: lbg_tb.u_dut.chain_win_req[chain].write,
            arrival: lbg_tb_force_pkg::clock,
            done: 0
        };
        lbg_tb_force_pkg::window_count[chain]++;
      end
    end
  end

endmodule

bind lbg_tb lbg_tb_force u_force (
    .clk  (clk),
    .rst_n(u_pins.rst_n)
);
