// fe_harts: all harts run one shared program from different start pcs with frequent hart
// resets, fetch-enable and sleep changes (each hart's stream must stay exact while the others
// are reset or stopped); then the one-cycle wake of fetch enable: with every other hart
// disabled and the hart idle, the first request of a hart whose hart_fetch_en_i rises in cycle
// t must be in cycle t + 1 at the latest. +pops=<n> (default 30000).
task automatic test_fe_harts();
  int unsigned n;
  if (!$value$plusargs("pops=%d", n)) n = 30000;
  prog[0] = new();
  prog[0].gen(32'h8000_0000, 800, 1'b0, 1);
  for (int h = 1; h < NumHarts; h++) prog[h] = prog[0];
  fe_start();
  toggles_on = 1'b1;
  rst_pm     = 5;
  en_pm      = 10;
  sleep_pm   = 10;
  fencei_pm  = 5;
  trap_pm    = 3;
  run_pops(n);
  // One-cycle wake of fetch enable.
  toggles_on = 1'b0;
  trap_pm    = 0;
  miss_pct   = 0;
  ready_pct  = 100;
  repeat (60) @(posedge clk);
  for (int rep = 0; rep < 3 * NumHarts; rep++) begin
    int h = rep % NumHarts;
    int lat = -1;
    @(negedge clk);
    hart_fetch_en = '0;
    for (int w = 0; w < 400 && (w < 40 || fe_valid != 0); w++) @(posedge clk);
    void'(tb_check(fe_valid == 0, "fetch buffers not drained with fetch disabled"));
    @(negedge clk);
    hart_fetch_en[h] = 1'b1;
    for (int t = 0; t < 2 && lat < 0; t++) begin
      @(posedge clk);
      if (ic_req_valid && int'(ic_req.hart) == h) lat = t;
    end
    void'(tb_check(
        lat >= 0, $sformatf("hart %0d: no fetch request in the cycle after hart_fetch_en_i rose", h)
    ));
    idscp_dv_report::info(
        "fe_harts", $sformatf(
        "hart %0d: first request %0d cycle(s) after the cycle in which fetch enable rose", h, lat));
    repeat (30) @(posedge clk);
  end
  @(negedge clk);
  hart_fetch_en = '1;
  run_pops(2000);
endtask
