// Cover point of a chain: a beam switch on the clock of a commit of that beam
module lbg_cover_chain
  import lbg_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          switch_beat,
    input logic          switch_tx_off,
    input lbg_beam_id_t  switch_beam,
    input logic          table_op,
    input lbg_store_op_e table_op_code,
    input lbg_beam_id_t  table_beam
);

  logic commit;

  assign commit = table_op &&
      ((table_op_code == StoreOpMapTrial) || (table_op_code == StoreOpRollback));

  // We take the switch at its decision clock, two clocks after its beat reaches the actuator,
  // and the commit at the clock the store executes the op
  cov_switch_on_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
                  switch_beat && !switch_tx_off && commit && (switch_beam == table_beam));

endmodule
