// Test tcm_place, from the TCM subsystem page ("Arbitration": the grant in the holder's place,
// bounds): cmp_d's next presentation needs grants to cmp_if, as a replayed load whose code is in
// the ITCM needs its instructions fetched again through cmp_if. cmp_d presents an ITCM read in
// one cycle; granted or not, it presents again (the same access after a denial) only after K
// (+k) grants of cmp_if fetches (the first presented in the next cycle, each presented in every
// cycle until granted, the next in the cycle after) and D (+d) cycles after the last of them.
// cmp_if requests only for those fetches. A fixed requester requests the ITCM in every cycle
// (+fixed): sub reads, ctrl_if fetches, ctrl_d single-word reads, or ctrl_d byte writes and sub
// reads (rmw); +scrub=I runs the scrubber at interval I (urgent). L = +lim, +accesses (6).
// Checked, E the ITCM's write-back busy cycles of the wait (none here): a fetch waits at most
// W = L + R' + 4 + E (R' cmp_d's holding and the scrubber's, 4 + E each), and while cmp_d holds
// at most 2 + E denied cycles (3 + E for a holding's first fetch); so P <= K (W + 1) + D, and
// each cmp_d access is granted within (L + 2 + E) P + R cycles of its first denied presentation,
// R = 8 + 2 E, checked in every cycle of the wait (the bound monitor checks it with the measured
// P when P <= TcmRsvTimeout, and must have); no holding of cmp_d times out (as holder its
// presentations are at most K (4 + E) + D apart); the fixed group loses at most two non-busy
// cycles in a row, so counted over the run it is granted in at least a third of the non-busy
// cycles; every access completes; cmp_if is granted in cmp_d's place.
// The streaming fixed request of port p for the variant: a byte write (a read-modify-write) of
// ctrl_d in the rmw variant, a single-word read of ctrl_d otherwise, a full read of the others.
function automatic idscp_tcm_req_t place_fixed_req(int p, bit rmw_var);
  bit [31:0] a = pick_itcm();
  if (p == 0 && rmw_var) begin
    return mk_req(p, a, 1'b1, 8'(1 << $urandom_range(7)), {$urandom, $urandom}, AmoNone);
  end
  if (p == 0) return mk_req(p, a, 1'b0, a[2] ? 8'hF0 : 8'h0F, '0, AmoNone);
  return mk_req(p, a, 1'b0, 8'hFF, '0, AmoNone);
endfunction

task automatic test_tcm_place();
  string fixed;
  int unsigned lim;
  int unsigned k;
  int unsigned d;
  int unsigned ivl;
  int unsigned accesses;
  bit fstream[3];  // the fixed ports that request the ITCM in every cycle
  bit rmw_var;
  int unsigned w_bound;
  int unsigned p_bound;
  int unsigned p_hold;
  int unsigned bound_c;
  int unsigned cap;
  // cmp_d's loop: it presents in cycle next_pres, then fetches_left fetches, then D cycles.
  longint unsigned next_pres;
  int unsigned fetches_left = 0;
  bit fetch_on = 1'b0;  // a fetch waits for its grant
  longint unsigned fetch_start = 0;
  int unsigned fetch_wait_max = 0;
  int unsigned fetch_hold_denied = 0;  // denied cycles of the current fetch in cmp_d's holding
  int unsigned fetch_hold_max = 0;
  int unsigned fetch_e = 0;
  int fetch_holding = -1;  // the holding in which the current fetch was first met, -1 none
  bit fetch_first = 1'b0;  // the current fetch is the first of that holding
  int holding = 0;  // cmp_d's holdings seen, numbered from 1
  int first_fetch_of = 0;  // the last holding whose first fetch has been met
  bit held_before = 1'b0;
  // cmp_d's access and its wait.
  idscp_tcm_req_t acc_req;
  bit waiting = 1'b0;
  longint unsigned first_den = 0;
  int unsigned n_grant = 0;
  int unsigned n_wait = 0;
  int unsigned n_pres = 0;
  int unsigned wait_max = 0;
  bit failed = 1'b0;
  bit fetch_failed = 1'b0;
  // Grants counted over the run.
  int unsigned place_gnts = 0;
  int unsigned cmp_if_gnts = 0;
  int unsigned fixed_gnts = 0;
  int unsigned fixed_reqs = 0;
  int unsigned fixed_free_run = 0;
  int unsigned fixed_free_max = 0;
  int unsigned guard = 0;
  int unsigned timeouts0;
  int unsigned checked0;
  int unsigned g0[5];
  int unsigned sh0;
  if (!$value$plusargs("fixed=%s", fixed)) fixed = "sub";
  if (!$value$plusargs("lim=%d", lim)) lim = 4;
  if (!$value$plusargs("k=%d", k)) k = 1;
  if (!$value$plusargs("d=%d", d)) d = 3;
  if (!$value$plusargs("scrub=%d", ivl)) ivl = 0;
  if (!$value$plusargs("accesses=%d", accesses)) accesses = 6;
  rmw_var = (fixed == "rmw");
  fstream[0] = (fixed == "ctrl_d") || rmw_var;
  fstream[1] = (fixed == "ctrl_if");
  fstream[2] = (fixed == "sub") || rmw_var;
  void'(tb_check(
      fixed == "sub" || fixed == "ctrl_if" || fixed == "ctrl_d" || rmw_var,
      {
        "unknown fixed requester ", fixed
      }
  ));
  void'(tb_check(lim >= 1 && lim <= 255 && k >= 1 && d >= 1, "tcm_place: bad parameters"));
  // The page's bounds for this loop (E = 0: no word holds an injected error).
  w_bound = lim + 8 + ((ivl != 0) ? 4 : 0);
  p_bound = k * (w_bound + 1) + d;
  p_hold = k * 4 + d;
  bound_c = (lim + 2) * p_bound + 8;
  cap = accesses * (bound_c + p_bound) + 400;
  init_windows();
  scrub_exact = 1'b1;
  scrub_interval_next = 16'(ivl);
  scrub_en_next = (ivl != 0);
  starve_limit_next = 8'(lim);
  repeat (2) @(posedge clk);
  #2;
  idscp_dv_report::info("tb_tcm", $sformatf(
                        {
                          "tcm_place: fixed %s, L %0d, K %0d, D %0d, scrubber interval %0d: ",
                          "W %0d, P %0d (as holder %0d), bound (L + 2) P + R = %0d"
                        },
                        fixed,
                        lim,
                        k,
                        d,
                        ivl,
                        w_bound,
                        p_bound,
                        p_hold,
                        bound_c
                        ));
  for (int p = 0; p < 5; p++) max_deny_port[p] = 0;
  mon.max_deny_ctrl = 0;
  mon.max_free_deny_ctrl = 0;
  mon.held_max = 0;
  timeouts0 = model.arb.timeouts[0];
  checked0 = mon.w_checked[0][0];
  g0 = grants;
  sh0 = model.arb.holdings[0][tcm_arb_model::RScrub];
  acc_req = mk_req(3, pick_itcm(), 1'b0, 8'hFF, '0, AmoNone);
  next_pres = cyc;
  while (n_grant < accesses && guard < cap && !failed) begin
    longint unsigned c = cyc;  // the cycle about to be driven
    bit pres = (c == next_pres) && !fetch_on && fetches_left == 0;
    // The model's reservation at the start of cycle c (it has followed cycle c - 1).
    bit d_holds = model.arb.holder[0] == tcm_arb_model::RCmpD;
    bit fetch_req = fetch_on;
    bit fixed_part = 1'b0;  // a fixed request takes part (is not held)
    if (d_holds && !held_before) holding++;
    held_before = d_holds;
    dir_q[3].delete();
    if (pres) dir_q[3].push_back(acc_req);
    if (fetch_on && dir_q[4].size() == 0) begin
      dir_q[4].push_back(mk_req(4, pick_itcm(), 1'b0, 8'hFF, '0, AmoNone));
    end
    for (int p = 0; p < 3; p++) begin
      if (!fstream[p]) continue;
      if (dir_q[p].size() == 0) dir_q[p].push_back(place_fixed_req(p, rmw_var));
      if (!model.arb.held(0, p, p == 0 && rmw_var)) fixed_part = 1'b1;
    end
    @(posedge clk);
    #2;
    guard++;
    // The fixed group, which requests in every cycle: its grants in the non-busy cycles and its
    // non-busy cycles lost in a row while it takes part (a read-modify-write held for a compute
    // holder does not take part).
    if (!busy_sure[0].exists(c) && !busy_maybe[0].exists(c)) begin
      bit fixed_gnt = 1'b0;
      for (int p = 0; p < 3; p++) if (fstream[p] && last_acc_cyc[p] == c) fixed_gnt = 1'b1;
      fixed_reqs++;
      if (fixed_gnt) begin
        fixed_gnts++;
        fixed_free_run = 0;
      end else if (!fixed_part) begin
        fixed_free_run = 0;
      end else begin
        fixed_free_run++;
        if (fixed_free_run > fixed_free_max) fixed_free_max = fixed_free_run;
      end
    end
    // cmp_d's presentation.
    if (pres) begin
      n_pres++;
      if (last_acc_cyc[3] == c) begin
        if (waiting) begin
          int unsigned w = 32'(c - first_den);
          if (w > wait_max) wait_max = w;
        end
        waiting = 1'b0;
        n_grant++;
        acc_req = mk_req(3, pick_itcm(), 1'b0, 8'hFF, '0, AmoNone);
      end else if (!waiting) begin
        waiting   = 1'b1;
        first_den = c;
        n_wait++;
      end
      fetches_left = k;
      fetch_on = 1'b1;
      fetch_start = c + 1;
      fetch_hold_denied = 0;
      fetch_e = 0;
      fetch_holding = -1;
    end else if (fetch_req) begin
      // The replay's fetch: the holding it meets first, its denied cycles in cmp_d's holding.
      bit gnt = last_acc_cyc[4] == c;
      if (wb_busy[0].exists(c)) fetch_e++;
      if (d_holds && fetch_holding < 0) begin
        fetch_holding = holding;
        fetch_first = (first_fetch_of != holding);
        first_fetch_of = holding;
      end
      if (gnt) cmp_if_gnts++;
      if (gnt && d_holds) place_gnts++;  // cmp_d does not request while its replay fetches
      if (!gnt && d_holds) begin
        fetch_hold_denied++;
        if (fetch_hold_denied > fetch_hold_max) fetch_hold_max = fetch_hold_denied;
        if (fetch_hold_denied > (fetch_first ? 3 : 2) + fetch_e && !fetch_failed) begin
          void'(tb_check(
              1'b0,
              $sformatf(
                  {
                    "L %0d K %0d D %0d: cmp_if fetch presented in cycle %0d denied %0d cycles ",
                    "while cmp_d holds (holding %0d) by cycle %0d, bound %0d + E (E %0d)"
                  },
                  lim,
                  k,
                  d,
                  fetch_start,
                  fetch_hold_denied,
                  holding,
                  c,
                  fetch_first ? 3 : 2,
                  fetch_e)
          ));
          fetch_failed = 1'b1;
        end
      end
      if (gnt) begin
        int unsigned w = 32'(c - fetch_start);
        if (w > fetch_wait_max) fetch_wait_max = w;
        void'(tb_check(
            w <= w_bound + 4 * fetch_e,
            $sformatf(
                "L %0d K %0d D %0d: cmp_if fetch presented in cycle %0d granted in %0d, W %0d",
                lim,
                k,
                d,
                fetch_start,
                c,
                w_bound + 4 * fetch_e)
        ));
        fetches_left--;
        fetch_hold_denied = 0;
        fetch_e = 0;
        fetch_holding = -1;
        fetch_start = c + 1;
        if (fetches_left == 0) begin
          fetch_on  = 1'b0;
          next_pres = c + 64'(d);
        end
      end
    end
    // cmp_d's bound, also for an access that still waits: its next presentation is at most P
    // cycles away, so a wait past the bound cannot end within it.
    if (waiting) begin
      int unsigned e = 0;
      int unsigned bnd;
      for (longint unsigned t = first_den; t <= c; t++) begin
        if (wb_busy[0].exists(t)) e++;
      end
      bnd = (lim + 2 + e) * (p_bound + 4 * k * e) + 8 + 2 * e;
      if (c - first_den > 64'(bnd)) begin
        void'(tb_check(
            1'b0,
            $sformatf(
                {
                  "L %0d K %0d D %0d: cmp_d access %08h first denied in cycle %0d not granted ",
                  "by cycle %0d, bound (L + 2 + E) P + R = %0d cycles (P %0d)"
                },
                lim,
                k,
                d,
                acc_req.addr,
                first_den,
                c,
                bnd,
                p_bound)
        ));
        failed = 1'b1;
      end
    end
  end
  dir_q[3].delete();
  dir_q[4].delete();
  for (int p = 0; p < 3; p++) if (fstream[p]) dir_q[p].delete();
  drain();
  scrub_en_next = 1'b0;
  repeat (4) @(posedge clk);
  drain();
  scrub_exact = 1'b0;
  void'(tb_check(
      n_grant == accesses,
      $sformatf(
          "L %0d K %0d D %0d: %0d of %0d cmp_d accesses granted in %0d cycles",
          lim,
          k,
          d,
          n_grant,
          accesses,
          guard)
  ));
  // The scenario must have met cmp_d's presentations with the fixed requests and exercised the
  // grant in the holder's place.
  void'(tb_check(n_wait > 0, "tcm_place: no cmp_d access was ever denied"));
  void'(tb_check(place_gnts > 0, "tcm_place: no cmp_if fetch granted in cmp_d's place"));
  if (p_hold <= tcm_arb_model::RsvTimeout) begin
    void'(tb_check(
        model.arb.timeouts[0] == timeouts0,
        $sformatf(
            "L %0d K %0d D %0d: %0d compute holdings of the ITCM timed out",
            lim,
            k,
            d,
            model.arb.timeouts[0] - timeouts0)
    ));
  end
  // The monitor checked each denied access with the measured P when P is within the time-out.
  if (p_bound <= tcm_arb_model::RsvTimeout && !failed) begin
    void'(tb_check(
        mon.w_checked[0][0] - checked0 >= n_wait,
        $sformatf(
            "tcm_place: the bound monitor checked %0d of %0d cmp_d waits",
            mon.w_checked[0][0] - checked0,
            n_wait)
    ));
  end
  void'(tb_check(
      fixed_free_max <= 2,
      $sformatf(
          "L %0d K %0d D %0d: the fixed group lost %0d non-busy cycles in a row",
          lim,
          k,
          d,
          fixed_free_max)
  ));
  void'(tb_check(
      3 * fixed_gnts >= fixed_reqs,
      $sformatf(
          "L %0d K %0d D %0d: the fixed group granted in %0d of %0d non-busy cycles",
          lim,
          k,
          d,
          fixed_gnts,
          fixed_reqs)
  ));
  idscp_dv_report::info("tb_tcm", $sformatf(
                        {
                          "tcm_place %s L %0d K %0d D %0d: %0d cycles, %0d accesses in %0d ",
                          "presentations (%0d denied first), longest wait %0d (bound %0d); ",
                          "holdings of cmp_d %0d; fetch grants %0d (%0d in cmp_d's place), ",
                          "longest fetch wait %0d (W %0d), most denied in a holding %0d; ",
                          "fixed group granted in %0d of %0d non-busy cycles, %0d lost in a ",
                          "row; ctrl_d held %0d, ",
                          "denied %0d (%0d free) in a row; grants ctrl_d %0d ctrl_if %0d sub %0d; ",
                          "holdings of the scrubber %0d"
                        },
                        fixed,
                        lim,
                        k,
                        d,
                        guard,
                        n_grant,
                        n_pres,
                        n_wait,
                        wait_max,
                        bound_c,
                        holding,
                        cmp_if_gnts,
                        place_gnts,
                        fetch_wait_max,
                        w_bound,
                        fetch_hold_max,
                        fixed_gnts,
                        fixed_reqs,
                        fixed_free_max,
                        mon.held_max,
                        mon.max_deny_ctrl,
                        mon.max_free_deny_ctrl,
                        grants[0] - g0[0],
                        grants[1] - g0[1],
                        grants[2] - g0[2],
                        model.arb.holdings[0][tcm_arb_model::RScrub] - sh0
                        ));
endtask
