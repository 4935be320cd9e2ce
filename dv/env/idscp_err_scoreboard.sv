// Error-event scoreboard: every idscp_err_event_t the design raises must match an entry of the
// expected-error list (or a source allowed to report freely, such as the scrubber), and every
// expected entry must be seen by its deadline. The testbench calls observe() in each cycle
// with a valid event and tick() once per cycle.
class idscp_err_scoreboard extends idscp_dv_scoreboard;

  idscp_err_expect expected   [                         $];
  bit              allowed_src[idscp_pkg::idscp_err_src_e];
  idscp_err_cov    cov;
  longint unsigned cycle                                    = 0;
  int unsigned     seen                                     = 0;

  function new(string name);
    super.new(name);
    cov = new();
  endfunction

  function idscp_err_expect expect_event(idscp_pkg::idscp_err_src_e src,
                                         idscp_pkg::idscp_err_sev_e sev, bit [39:0] addr,
                                         int unsigned within_cycles, string what = "");
    idscp_err_expect e = new();
    e.src      = src;
    e.sev      = sev;
    e.addr     = addr;
    e.deadline = cycle + 64'(within_cycles);
    e.what     = what;
    expected.push_back(e);
    return e;
  endfunction

  function void allow(idscp_pkg::idscp_err_src_e src);
    allowed_src[src] = 1'b1;
  endfunction

  function void observe(idscp_pkg::idscp_err_event_t ev);
    if (!ev.valid) return;
    seen++;
    cov.sample(ev);
    foreach (expected[i]) begin
      if (!expected[i].matched && expected[i].match_event(ev)) begin
        expected[i].matched = 1'b1;
        void'(check(1'b1, ""));
        return;
      end
    end
    if (allowed_src.exists(ev.src)) return;
    void'(check(
        1'b0,
        $sformatf(
            "unexpected error event %s sev=%s addr=%0h syndrome=%0h req=%0d/%0d",
            ev.src.name(),
            ev.sev.name(),
            ev.addr,
            ev.syndrome,
            ev.requester.kind,
            ev.requester.hart)
    ));
  endfunction

  // Advances the cycle count and reports expectations past their deadline.
  function void tick();
    cycle++;
    for (int i = expected.size() - 1; i >= 0; i--) begin
      if (expected[i].matched) begin
        expected.delete(i);
      end else if (expected[i].deadline < cycle) begin
        if (!expected[i].optional) begin
          void'(check(1'b0, {"expected error event not seen: ", expected[i].convert2string()}));
        end
        expected.delete(i);
      end
    end
  endfunction

  // Number of expectations still open.
  function int unsigned pending();
    int unsigned n = 0;
    foreach (expected[i]) if (!expected[i].matched && !expected[i].optional) n++;
    return n;
  endfunction

  virtual function void final_check();
    foreach (expected[i]) begin
      if (!expected[i].matched && !expected[i].optional) begin
        void'(check(1'b0, {"expected error event not seen: ", expected[i].convert2string()}));
      end
    end
  endfunction

endclass
