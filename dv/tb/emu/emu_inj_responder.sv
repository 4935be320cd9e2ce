// Array owners of the injection registers: for each INJ_CTRL output k, while arm is high the
// owner performs the injection on its next write, which comes after a random delay, and
// pulses inj_done for one cycle; it then waits for arm to fall before it takes a new arm. It
// records the fields it injected with.
class emu_inj_responder extends idscp_dv_driver #(idscp_dv_transaction);

  virtual tb_emu_if          vif;
  int unsigned               delay_max                     = 12;
  int                        left     [idscp_pkg::NumInj];
  bit                        wait_low [idscp_pkg::NumInj];
  int unsigned               n_done   [idscp_pkg::NumInj];
  idscp_pkg::idscp_err_inj_t last     [idscp_pkg::NumInj];
  bit                        enabled                       = 1'b1;

  function new(string name, virtual tb_emu_if vif);
    super.new(name);
    this.vif = vif;
    foreach (left[k]) begin
      left[k] = -1;
      wait_low[k] = 1'b0;
      n_done[k] = 0;
    end
  endfunction

  function void drive();
    for (int k = 0; k < idscp_pkg::NumInj; k++) begin
      bit arm = (vif.inj[k].arm === 1'b1);
      vif.inj_done[k] = 1'b0;
      if (!arm) begin
        wait_low[k] = 1'b0;
        left[k] = -1;
        continue;
      end
      if (wait_low[k] || !enabled) continue;
      if (left[k] < 0) left[k] = $urandom_range(delay_max, 1);
      else left[k]--;
      if (left[k] == 0) begin
        vif.inj_done[k] = 1'b1;
        last[k] = vif.inj[k];
        n_done[k]++;
        wait_low[k] = 1'b1;
        left[k] = -1;
      end
    end
  endfunction

endclass
