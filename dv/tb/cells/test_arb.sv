// Test arb: the round-robin arbiter (N = 5) against a model of its specified rotation (the
// lowest requesting index above the last advanced grant wins, else the lowest requesting
// index; index 0 first after reset), under random requests and advance; one-hot and
// grant-only-to-requester checks; fairness with all requesting (every index granted once per
// N advanced grants). The fixed-priority arbiter (N = 6): the lowest requesting index.
task automatic test_arb(input int unsigned cycles);
  int last = -1;  // last advanced grant; -1: none since reset
  int unsigned wins[5];
  for (int unsigned c = 0; c < cycles; c++) begin
    int exp = -1;
    bit fair_phase = (c >= cycles / 2) && (c < cycles / 2 + 500);
    @(negedge clk);
    rr_req     = fair_phase ? 5'h1F : 5'($urandom);
    rr_advance = fair_phase ? 1'b1 : ($urandom_range(3) != 0);
    fx_req     = 6'($urandom) & 6'($urandom);
    #1;
    for (int k = 1; k <= 5; k++) begin
      int i = (last + k) % 5;
      if (last < 0) i = k - 1;
      if (rr_req[i]) begin
        exp = i;
        break;
      end
    end
    void'(tb_check(
        rr_gnt == ((exp < 0) ? 5'h0 : 5'(1 << exp)),
        $sformatf(
            "rr cycle %0d: req %05b last %0d gnt %05b, model index %0d",
            c,
            rr_req,
            last,
            rr_gnt,
            exp)
    ));
    void'(tb_check($onehot0(rr_gnt) && ((rr_gnt & ~rr_req) == 0), "rr grant not one-hot"));
    if (exp >= 0) void'(tb_check(int'(rr_gnt_idx) == exp, "rr gnt_idx_o wrong"));
    void'(tb_check(
        fx_gnt == (fx_req & -fx_req), $sformatf("fixed: req %06b gnt %06b", fx_req, fx_gnt)
    ));
    if (fx_req != 0) begin
      void'(tb_check(fx_gnt[fx_gnt_idx] && $onehot(fx_gnt), "fixed gnt_idx_o wrong"));
    end
    @(posedge clk);
    if (rr_advance && exp >= 0) begin
      last = exp;
      if (fair_phase) wins[exp]++;
    end
  end
  foreach (wins[i]) begin
    void'(tb_check(wins[i] == 100, $sformatf("rr fairness: index %0d won %0d of 500", i, wins[i])));
  end
endtask
