// Capture slot: buffers written only while filling, port and collect register never shared
module lbg_capture_slot_chk
  import lbg_capture_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input lbg_capture_state_e state_q,
    input logic               trigger,
    input logic               tap_valid,
    input logic               complete,
    input logic               tx_ram_write,
    input logic               tx_ram_read,
    input logic               tx_read_pending_q,
    input logic               ref_take,
    input logic               obs_ram_write,
    input logic               obs_ram_read,
    input logic               obs_read_pending_q,
    input logic               obs_take,
    input logic               ref_done_q,
    input logic               obs_done_q,
    input logic               dac_trigger,
    input logic               dac_wait_q,
    input logic               dac_active_q,
    input logic               busy
);

  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  write_only_filling :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      (tx_ram_write || obs_ram_write) |-> state_q == CapFilling);

  port_not_shared :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      !(tx_ram_write && tx_ram_read) && !(obs_ram_write && obs_ram_read));

  read_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      (tx_ram_read || obs_ram_read) |-> state_q == CapIdle || state_q == CapComplete);

  collect_not_shared :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      !(tx_read_pending_q && ref_take) && !(obs_read_pending_q && obs_take));

  // The early compare flop stays in step with the tap beat at the slot
  trigger_armed :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      trigger |-> state_q == CapArmed && tap_valid);

  complete_full :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      complete |-> ref_done_q && obs_done_q);

  // The DAC window opens while the slot fills, and it is over before the observation is
  dac_trigger_filling :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      dac_trigger |-> state_q == CapFilling);

  obs_after_dac :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      obs_take && busy |-> !dac_wait_q || dac_trigger);

  dac_done_first :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      state_q == CapFilling && ref_done_q && obs_done_q |-> !dac_wait_q && !dac_active_q);

  complete_held :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      state_q == CapComplete |-> !ref_take && !obs_take);

endmodule

bind lbg_capture_slot lbg_capture_slot_chk u_capture_slot_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .state_q           (state_q),
    .trigger           (trigger),
    .tap_valid         (tap.valid),
    .complete          (complete),
    .tx_ram_write      (tx_ram_write),
    .tx_ram_read       (tx_ram_read),
    .tx_read_pending_q (tx_read_pending_q),
    .ref_take          (ref_take),
    .obs_ram_write     (obs_ram_write),
    .obs_ram_read      (obs_ram_read),
    .obs_read_pending_q(obs_read_pending_q),
    .obs_take          (obs_take),
    .ref_done_q        (ref_done_q),
    .obs_done_q        (obs_done_q),
    .dac_trigger       (dac_trigger),
    .dac_wait_q        (dac_wait_q),
    .dac_active_q      (dac_active_q),
    .busy              (busy)
);
