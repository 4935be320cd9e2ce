// Idaho-SCP reference model: the complex, one control-core model and NumHarts compute-hart
// models over one shared memory image.
//
// The testbench steps the hart whose retirement it has just seen; harts therefore advance in
// the DUT's retirement order. A store by one hart clears the LR reservations of the other
// harts on the same word. Cross-hart visibility of stores follows retirement order, which is
// exact only for programs whose harts do not exchange data through memory while running.
class idscp_model_complex;

  idscp_cfg_pkg::idscp_cfg_t cfg;
  idscp_model_mem            mem;
  idscp_model_ctrl           ctrl;
  idscp_model_cmp            cmp  [];

  function new(int unsigned config_sel);
    cfg = idscp_cfg_pkg::get_cfg(config_sel);
    mem = new(cfg.ItcmBytes, cfg.DtcmBytes);
    ctrl = new(mem);
    ctrl.owner = this;
    cmp = new[cfg.NumHarts];
    foreach (cmp[h]) begin
      cmp[h] = new(h, mem);
      cmp[h].owner = this;
    end
  endfunction

  function void store_seen(idscp_model_hart who, logic [31:0] addr);
    foreach (cmp[h]) begin
      if ((cmp[h] != who) && cmp[h].resv_valid && (cmp[h].resv_addr[31:2] == addr[31:2])) begin
        cmp[h].resv_valid = 1'b0;
      end
    end
  endfunction

endclass
