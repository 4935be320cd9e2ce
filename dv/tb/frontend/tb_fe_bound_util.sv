// Set-up shared by the bound tests of tb_frontend (fe_rate, fe_accuracy, fe_straddle): a
// deterministic cache and pipeline model (bound_setup), a reset of the front end that starts
// the harts of a mask at the first instruction of their programs (bound_start), and the
// clearing of the window counters (bound_clear).
task automatic bound_setup();
  miss_pct       = 0;
  ready_pct      = 100;
  stale_wake_pct = 0;
  pop_pct        = 100;
  resolve_delay  = 0;
  trap_pm        = 0;
  toggles_on     = 1'b0;
endtask

// Resets the front end and starts the harts in mask at the first instruction of their
// program; the others stay disabled (their program is never fetched).
task automatic bound_start(bit [3:0] mask);
  pipe_run = 1'b0;
  @(negedge clk);
  rst_n = 1'b0;
  for (int h = 0; h < NumHarts; h++) begin
    hart_rst[h]      = 1'b1;
    hart_fetch_en[h] = mask[h];
    hart_sleep[h]    = 1'b0;
    hart_boot_pc[h]  = prog[h].starts[0];
    redirect_hart(h, hart_boot_pc[h]);
    cstack[h].delete();
    ras_model_clear(h);
    rst_left[h]    = 0;
    en_left[h]     = 0;
    sleep_left[h]  = 0;
    idle_cycles[h] = 0;
    lat_pending[h] = 1'b0;
  end
  repeat (3) @(negedge clk);
  rst_n = 1'b1;
  repeat (2) @(negedge clk);
  pipe_hart_mask = mask;
  hart_rst       = '0;
  pipe_run       = 1'b1;
endtask

function automatic void bound_clear();
  for (int h = 0; h < 4; h++) n_bubble[h] = 0;
  n_empty     = 0;
  acc_ctrl    = 0;
  acc_mispred = 0;
endfunction

