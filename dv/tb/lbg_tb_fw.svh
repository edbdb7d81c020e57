// Firmware of the closed loop: calibration through APB and the adaptation schedule
class lbg_tb_firmware;
  lbg_apb_master apb;
  lbg_axis_source tx[NumChains];
  lbg_axis_source beam[NumChains];
  lbg_dac_sink dac[NumChains];
  lbg_obs_source obs;
  string case_dir;
  string out_dir;

  function new(lbg_apb_master apb_master, lbg_axis_source tx_sources[NumChains],
               lbg_axis_source beam_sources[NumChains], lbg_dac_sink dac_sinks[NumChains],
               lbg_obs_source obs_source, string case_path, string out_path);
    apb = apb_master;
    tx = tx_sources;
    beam = beam_sources;
    dac = dac_sinks;
    obs = obs_source;
    case_dir = case_path;
    out_dir = out_path;
  endfunction

  // One fw script line, args[0] names the operation
  task run(string where, string args[11]);
    lbg_tb_log::error($sformatf("%s: unknown fw operation %s", where, args[0]));
  endtask
endclass
