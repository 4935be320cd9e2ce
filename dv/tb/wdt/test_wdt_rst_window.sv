// Test wdt_rst_window: each reset alone, asserted between clock edges at random points of the
// crossing accesses of wdt_random's traffic, with a timing model of the asynchronous assertion.
// Always-on resets come at random times (as in wdt_aon_reset); the testbench checks that no
// input of the register interface that comes from the crossings changes except on a clk_core
// edge. Core resets come in the cycle of a crossing access's acceptance or of its hand-over to
// the request handshake (the next edge): at a random time between edges, or inside the setup
// window of the accepting or the hand-over edge. A reset inside a setup window is modelled by
// asserting it 1 ps after the edge (every flop took the value its inputs had before the reset)
// and then giving each bit of the request handshake's source flops that the edge loaded its
// new or its old value at random, as a flop whose input changed inside its setup window may
// take either. Checks (with the environment's): every access is answered exactly once, within
// its bound, with the model's value or, around an always-on reset, with err and code 7; the
// always-on side performs only words of accesses that were made, each once, and an access
// withdrawn by a core reset before its hand-over edge is never performed.
class test_wdt_rst_window extends test_wdt_aon_reset;

  int unsigned n_core_resets = 0;
  int unsigned n_torn = 0;  // core resets modelled inside a setup window
  int unsigned n_torn_handover = 0;  // ... of the hand-over edge

  function new(wdt_env env_w, int unsigned n);
    super.new(env_w, n);
    name = "wdt_rst_window";
  endfunction

  // A core reset in the cycle of the crossing access t's acceptance or hand-over; called
  // 100 ps before the accepting edge.
  task core_window(wdt_cross_txn t);
    longint unsigned period = env_w.aon_clk.core_period_ps;
    longint unsigned handover = t.handover_ps;
    longint unsigned accept_edge = handover - period;
    bit at_handover = ($urandom_range(1) == 1);
    longint unsigned e = at_handover ? handover : accept_edge;
    int unsigned hold = 2 + $urandom_range(3);
    longint unsigned now = longint'($time);
    longint unsigned d;
    if (now + 60 > e) return;
    n_core_resets++;
    if ($urandom_range(2) != 0) begin
      // Inside the setup window of edge e
      bit                                 req_old;
      bit [idscp_wdt_pkg::WdtAonReqW-1:0] data_old;
      bit [idscp_wdt_pkg::WdtAonReqW-1:0] keep;
      d = e - 50 - now;
      #(d * 1ps);
      req_old  = vif.src_req;
      data_old = vif.src_data;
      #51ps;
      if (at_handover) t.maybe = 1'b1;
      vif.rst_core_n = 1'b0;
      for (int i = 0; i < int'(idscp_wdt_pkg::WdtAonReqW); i++) keep[i] = 1'($urandom_range(1));
      vif.tear_req  = ($urandom_range(1) == 1) ? vif.src_req : req_old;
      vif.tear_data = (vif.src_data & keep) | (data_old & ~keep);
      vif.tear_go   = 1'b1;
      #1ps;
      vif.tear_go = 1'b0;
      n_torn++;
      if (at_handover) n_torn_handover++;
    end else begin
      // Between edges: 100 ps to 2,400 ps after the accepting edge or the hand-over edge
      d = e + 100 + longint'($urandom_range(2300)) - now;
      #(d * 1ps);
      vif.rst_core_n = 1'b0;
    end
    repeat (hold) @(negedge vif.clk_core_i);
    vif.rst_core_n = 1'b1;
  endtask

  // Every 30 to 230 core cycles one reset: an always-on reset 0 to 24 cycles into a crossing
  // access, or a core reset at the next crossing access's acceptance.
  task resets();
    while (!stop_disturb) begin
      wdt_cross_txn t;
      wait_core(30 + $urandom_range(200));
      if (stop_disturb) break;
      if ($urandom_range(1) == 0) begin
        int unsigned guard = 0;
        while (!stop_disturb && guard < 2000 &&
               !(env_w.reg_drv.out_txn() != null && !env_w.reg_drv.out_txn().exp_local)) begin
          wait_core(1);
          guard++;
        end
        if (stop_disturb) break;
        wait_core($urandom_range(24));
        disturb();
      end else begin
        do begin
          @(env_w.reg_drv.accepted);
          t = env_w.reg_drv.out_txn();
        end while (!stop_disturb && (t == null || t.exp_local));
        if (stop_disturb) break;
        core_window(t);
      end
    end
  endtask

  virtual task run();
    bit [31:0] v;
    quiet_setup();
    fork
      resets();
    join_none
    traffic(40);
    stop_disturb = 1'b1;
    while (vif.rst_aon_n !== 1'b1 || vif.rst_core_n !== 1'b1) wait_core(1);
    wait_aon(10);
    quiet_setup();
    rd(OffTimeout, v);
    void'(check(v == 32'd60, $sformatf("TIMEOUT %0d after the last reset", v)));
    idscp_dv_report::info(name, $sformatf(
                          {
                            "%0d always-on resets, %0d core resets (%0d in a setup window, ",
                            "%0d of them at the hand-over edge); %0d crossing answered, ",
                            "%0d unavailable (code 7), %0d withdrawn, %0d performed unanswered, ",
                            "%0d performed in all"
                          },
                          n_pulses,
                          n_core_resets,
                          n_torn,
                          n_torn_handover,
                          env_w.reg_drv.n_cross,
                          env_w.reg_drv.n_no_answer,
                          env_w.reg_drv.n_withdrawn_cross,
                          env_w.reg_drv.n_dropped,
                          env_w.n_performed
                          ));
    void'(check(n_pulses >= 5, $sformatf("only %0d always-on resets", n_pulses)));
    void'(check(
        n_torn >= 5 && n_torn_handover >= 2,
        $sformatf(
            "only %0d core resets in a setup window (%0d at the hand-over edge)",
            n_torn,
            n_torn_handover)
    ));
    void'(check(
        env_w.reg_drv.n_withdrawn_cross > 0 && env_w.reg_drv.n_no_answer > 0,
        "no crossing access withdrawn by a core reset or answered as unavailable"
    ));
  endtask

endclass
