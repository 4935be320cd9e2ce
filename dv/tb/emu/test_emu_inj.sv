// Test emu_inj: the injection registers and their handshakes. Every present INJ_CTRL is armed
// with random fields by the control core or the debug module; its output carries the fields
// from the next cycle, the owner pulses inj_done after a random delay, and ARM then reads 0
// with the other fields kept; a write while armed replaces the fields; a write of ARM = 0
// disarms without an inj_done. The model checks every output in every cycle.
class test_emu_inj extends emu_test_base;

  function new(emu_env env_e);
    super.new("emu_inj", env_e);
  endfunction

  virtual task run();
    bit [31:0] v;
    idscp_reg_txn t;
    int unsigned done0[idscp_pkg::NumInj];
    env_e.reg_drv.idle_pct = 0;
    for (int k = 0; k < idscp_pkg::NumInj; k++) done0[k] = env_e.inj_rsp.n_done[k];
    for (int round = 0; round < 3; round++) begin
      for (int k = 0; k < idscp_pkg::NumInj; k++) begin
        bit [31:0] w = (32'($urandom) & 32'h007F_7F02) | 32'h1;
        if (!env_e.model.inj_present(k)) continue;
        access (($urandom_range(1) == 1) ? idscp_pkg::SrcDebug : idscp_pkg::SrcCtrl,
                OffInj + 12'(4 * k), 1'b1, w, t);
        void'(check(!t.err, $sformatf("INJ_CTRL[%0d] write refused", k)));
      end
      wait_cycles(20);
      for (int k = 0; k < idscp_pkg::NumInj; k++) begin
        if (!env_e.model.inj_present(k)) continue;
        rd(OffInj + 12'(4 * k), v);
        void'(check(!v[0], $sformatf("INJ_CTRL[%0d] still armed after inj_done", k)));
        void'(check(
            env_e.inj_rsp.n_done[k] == done0[k] + round + 1,
            $sformatf(
                "INJ_CTRL[%0d]: %0d injections, expected %0d",
                k,
                env_e.inj_rsp.n_done[k],
                done0[k] + round + 1)
        ));
      end
    end
    // Replace while armed, then disarm, with the owner holding off.
    env_e.inj_rsp.enabled = 1'b0;
    wr(OffInj + 12'(4 * idscp_pkg::InjDtcm0), 32'h0005_0301);
    wr(OffInj + 12'(4 * idscp_pkg::InjDtcm0), 32'h0007_0903);
    rd(OffInj + 12'(4 * idscp_pkg::InjDtcm0), v);
    void'(check(v == 32'h0007_0903, $sformatf("replaced INJ_CTRL %08h", v)));
    wr(OffInj + 12'(4 * idscp_pkg::InjDtcm0), 32'h0007_0902);
    rd(OffInj + 12'(4 * idscp_pkg::InjDtcm0), v);
    void'(check(
        v == 32'h0007_0902 && vif.inj[idscp_pkg::InjDtcm0].arm === 1'b0,
        $sformatf(
            "disarmed INJ_CTRL %08h", v)
    ));
    env_e.inj_rsp.enabled = 1'b1;
    wait_cycles(20);
    void'(check(
        env_e.inj_rsp.n_done[idscp_pkg::InjDtcm0] == done0[idscp_pkg::InjDtcm0] + 3,
        "injection done after a disarm"
    ));
  endtask

endclass
