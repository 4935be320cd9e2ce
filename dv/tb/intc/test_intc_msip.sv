// Test intc_msip: the MSIP bit of each context is written by every requester kind that may
// (any hart may interrupt another) and drives only that context's msip; it reads back; bits
// other than bit 0 read zero; a write without byte 0 changes nothing.
class test_intc_msip extends intc_test_base;

  function new(intc_env env_i);
    super.new("intc_msip", env_i);
  endfunction

  virtual task run();
    idscp_reg_txn t;
    bit [31:0] v;
    for (int unsigned c = 0; c < nc; c++) begin
      // Set by a compute hart other than the context's own, or by the control core
      access (idscp_pkg::SrcHart, 2'((c + 1) % nh), tmr_off(c, 2), 1'b1, 32'hFFFF_FFFF, t);
      void'(check(!t.err, "MSIP write by a hart refused"));
      wait_cycles(2);
      for (int unsigned d = 0; d < nc; d++) begin
        void'(check(
            vif.irq[d].msip === (d == c),
            $sformatf(
                "MSIP of context %0d set: msip of context %0d is %0b", c, d, vif.irq[d].msip)
        ));
      end
      access (idscp_pkg::SrcAxiSub, 2'd0, tmr_off(c, 2), 1'b0, '0, t);
      void'(check(!t.err && t.rdata == 32'h1, $sformatf("MSIP reads %08h", t.rdata)));
      access (idscp_pkg::SrcDebug, 2'd0, tmr_off(c, 2), 1'b1, 32'h0, t, 4'hE);
      wait_cycles(2);
      void'(check(vif.irq[c].msip === 1'b1, "MSIP write without byte 0 cleared it"));
      access (idscp_pkg::SrcCtrl, 2'd0, tmr_off(c, 2), 1'b1, 32'h0, t);
      wait_cycles(2);
      void'(check(vif.irq[c].msip === 1'b0, "MSIP clear"));
    end
  endtask

endclass
