// Test intc_claim_empty: a claim with nothing pending returns 0 (VALID = 0, ID = 0) without
// err, in every context; so does a claim of a source pending but not enabled for the
// context, and a second claim after another context took the source both were enabled for.
class test_intc_claim_empty extends intc_test_base;

  function new(intc_env env_i);
    super.new("intc_claim_empty", env_i);
  endfunction

  virtual task run();
    bit [31:0] v;
    int unsigned s = ns - 2;
    for (int unsigned c = 0; c < nc; c++) begin
      claim(c, v);
      void'(check(v == 0, $sformatf("empty claim of context %0d returned %08h", c, v)));
    end
    set_prio(s, 5);
    enable(0, 64'd1 << s);
    enable(1, 64'd1 << s);
    raise(s);
    wait_meip(0, 1'b1, "shared source");
    wait_meip(1, 1'b1, "shared source");
    if (nc > 2) begin
      claim(2, v);
      void'(check(v == 0, $sformatf("claim of a source not enabled returned %08h", v)));
    end
    claim(1, v);
    void'(check(v == (32'h8000_0000 | 32'(s)), $sformatf("first claim returned %08h", v)));
    claim(0, v);
    void'(check(v == 0, $sformatf("second claim of the same source returned %08h", v)));
    wait_cycles(6);
    void'(check(vif.irq[0].meip === 1'b0, "meip of context 0 high with the source in service"));
    ack(s);
    complete(1, s);
    claim(0, v);
    void'(check(v == 0, $sformatf("claim after the level fell returned %08h", v)));
  endtask

endclass
