// Adaptation ops that a case makes the beam stores refuse, shared by the player and lbg_tb_force
package lbg_tb_force_pkg;
  import lbg_pkg::*;

  lbg_store_op_e refuse_op[NumChains];
  int unsigned refuse_skip[NumChains];
  int unsigned refuse_left[NumChains];
  int unsigned refused[NumChains];

  function automatic bit parse_op(string name, output lbg_store_op_e op);
    op = StoreOpMapTrial;
    case (name)
      "maptrial": op = StoreOpMapTrial;
      "write": op = StoreOpWrite;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

endpackage
