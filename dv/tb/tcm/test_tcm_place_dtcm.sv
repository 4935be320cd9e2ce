// Test tcm_place_dtcm, from the TCM subsystem page ("Arbitration": the grant in a compute
// holder's place for a DTCM holding, bounds): cmp_d waits for a DTCM bank while its replay
// fetches through cmp_if from the ITCM. cmp_d presents a DTCM read (+dbank: 0 or 1, a word of
// that bank; block, an 8-byte block read) that the DTCM's fixed group denies in every cycle
// (+dfixed: ctrl_d reads, sub reads or both, rmw ctrl_d byte stores, rmw_sub byte stores and sub
// reads; for a block ctrl_d goes to bank 0, sub to bank 1); granted or not, it presents again only
// after K (+k) grants of cmp_if fetches (each presented in every cycle until granted, the first
// +lag cycles after the presentation, the next in the cycle after a grant) and D (+d) cycles after
// the last. The ITCM's fixed group requests in every cycle (+ifixed: sub reads, ctrl_if fetches,
// or both). L = +lim, +accesses.
// Checked, E and B the busy cycles met (none here): a fetch waits at most W = L + 4 + E (no cmp_d
// request to the ITCM, no write to it), and in cycles in which cmp_d holds a DTCM bank's
// reservation it is denied at most 2 + B cycles (3 + B for a holding's first fetch); so
// P <= K (W + 1) + D + lag - 1, and each cmp_d access is granted within (L + 2 + E) P + 4 + E
// cycles of its first denied presentation, checked in every cycle of the wait (the bound monitor
// checks it with the measured P when P <= TcmRsvTimeout, and must have); no holding of any bank
// times out; the ITCM's fixed group loses at most two non-busy cycles in a row and is granted in
// at least a third of the non-busy cycles; every access completes; cmp_if is granted in cmp_d's
// place with no compute holder of the ITCM, in a cycle after one in which cmp_d held.

// The streaming request of fixed port p to DTCM bank db (0 or 1): a byte store of ctrl_d (rmw) or
// a single-word read.
function automatic idscp_tcm_req_t place_dtcm_req(int p, int unsigned db, bit rmw);
  bit [31:0] a = pick_dtcm(1'b0);
  a[2] = db[0];
  if (rmw) return mk_req(p, a, 1'b1, half_be(a, 1'b1), {$urandom, $urandom}, AmoNone);
  return mk_req(p, a, 1'b0, half_be(a, 1'b0), '0, AmoNone);
endfunction

// cmp_d's DTCM read: a public word of bank db, or a public 8-byte block.
function automatic idscp_tcm_req_t place_dtcm_cmp_req(bit block, int unsigned db);
  bit [31:0] a = pick_dtcm(1'b1);
  if (block) return mk_req(3, a & ~32'h7, 1'b0, 8'hFF, '0, AmoNone);
  a[2] = db[0];
  return mk_req(3, a, 1'b0, half_be(a, 1'b0), '0, AmoNone);
endfunction

task automatic test_tcm_place_dtcm();
  string dbank;
  string dfixed;
  string ifixed;
  int unsigned lim;
  int unsigned k;
  int unsigned d;
  int unsigned accesses;
  int unsigned lag;
  bit block;
  int unsigned db;  // the DTCM bank of a single-word access
  int tb_bank;  // the bound monitor's bank of cmp_d's wait (1 + DTCM bank)
  bit dstream[3];  // the fixed ports that request the DTCM in every cycle
  int unsigned dbank_of[3];  // and the DTCM bank each requests
  bit istream[3];  // the fixed ports that request the ITCM in every cycle
  bit rmw_var;
  int unsigned w_bound;
  int unsigned p_bound;
  int unsigned bound_c;
  int unsigned cap;
  // cmp_d's loop: it presents in cycle next_pres, then fetches_left fetches, then D cycles.
  longint unsigned next_pres;
  int unsigned fetches_left = 0;
  bit fetch_on = 1'b0;  // the replay's fetches are due, the next from cycle fetch_start on
  longint unsigned fetch_start = 0;
  int unsigned fetch_wait_max = 0;
  int unsigned fetch_hold_denied = 0;  // denied cycles of the current fetch in a DTCM holding
  int unsigned fetch_hold_max = 0;
  int unsigned fetch_b = 0;  // ITCM busy cycles the current fetch met
  int fetch_holding = -1;  // the holding in which the current fetch was first met, -1 none
  bit fetch_first = 1'b0;  // the current fetch is the first of that holding
  int holding = 0;  // cmp_d's DTCM holdings seen, numbered from 1
  int first_fetch_of = 0;  // the last holding whose first fetch has been met
  bit held_before = 1'b0;
  // cmp_d's access and its wait.
  idscp_tcm_req_t acc_req;
  bit waiting = 1'b0;
  longint unsigned first_den = 0;
  int unsigned wait_ei = 0;  // ITCM busy cycles of the wait (they lengthen P)
  int unsigned wait_ed = 0;  // write-back cycles of the DTCM bank(s) of the wait
  int unsigned n_grant = 0;
  int unsigned n_wait = 0;
  int unsigned n_pres = 0;
  int unsigned wait_max = 0;
  bit failed = 1'b0;
  bit fetch_failed = 1'b0;
  // Grants counted over the run.
  int unsigned place_gnts = 0;
  int unsigned dtcm_place_gnts = 0;  // with no ITCM holder, after a cycle cmp_d held a DTCM bank
  int unsigned cmp_if_gnts = 0;
  int unsigned fixed_gnts = 0;
  int unsigned fixed_reqs = 0;
  int unsigned fixed_free_run = 0;
  int unsigned fixed_free_max = 0;
  int unsigned guard = 0;
  int unsigned timeouts0[3];
  int unsigned checked0;
  int unsigned g0[5];
  int unsigned holdings0;
  if (!$value$plusargs("dbank=%s", dbank)) dbank = "0";
  if (!$value$plusargs("dfixed=%s", dfixed)) dfixed = "ctrl_d";
  if (!$value$plusargs("ifixed=%s", ifixed)) ifixed = "sub";
  if (!$value$plusargs("lim=%d", lim)) lim = 4;
  if (!$value$plusargs("k=%d", k)) k = 1;
  if (!$value$plusargs("d=%d", d)) d = 3;
  if (!$value$plusargs("accesses=%d", accesses)) accesses = 6;
  if (!$value$plusargs("lag=%d", lag)) lag = 1;
  block = (dbank == "block");
  db = (dbank == "1") ? 1 : 0;
  tb_bank = block ? 1 : 1 + int'(db);
  rmw_var = (dfixed == "rmw") || (dfixed == "rmw_sub");
  dstream[0] = (dfixed == "ctrl_d") || (dfixed == "both") || rmw_var;
  dstream[1] = 1'b0;
  dstream[2] = (dfixed == "sub") || (dfixed == "both") || (dfixed == "rmw_sub");
  dbank_of[0] = block ? 0 : db;
  dbank_of[1] = 0;
  dbank_of[2] = block ? 1 : db;
  istream[0] = 1'b0;
  istream[1] = (ifixed == "ctrl_if") || (ifixed == "both");
  istream[2] = (ifixed == "sub") || (ifixed == "both");
  void'(tb_check(
      (dbank == "0" || dbank == "1" || block) &&
      (dfixed == "ctrl_d" || dfixed == "sub" || dfixed == "both" || rmw_var) &&
      (ifixed == "sub" || ifixed == "ctrl_if" || ifixed == "both") && !(dstream[2] && istream[2]),
      {
        "tcm_place_dtcm: bad variant ", dbank, " ", dfixed, " ", ifixed
      }
  ));
  void'(tb_check(
      lim >= 1 && lim <= 255 && k >= 1 && d >= 1 && lag >= 1, "tcm_place_dtcm: bad parameters"
  ));
  // The page's bounds for this loop (E = B = 0: no word holds an injected error and the ITCM
  // takes no write).
  w_bound = lim + 4;
  p_bound = lag - 1 + k * (w_bound + 1) + d;
  bound_c = (lim + 2) * p_bound + 4;
  cap = accesses * (bound_c + p_bound) + 400;
  init_windows();
  scrub_exact = 1'b1;
  starve_limit_next = 8'(lim);
  repeat (2) @(posedge clk);
  #2;
  idscp_dv_report::info("tb_tcm", $sformatf(
                        {
                          "tcm_place_dtcm: cmp_d to %s, DTCM fixed %s, ITCM fixed %s, L %0d, ",
                          "K %0d, D %0d, lag %0d: W %0d, P %0d, bound (L + 2) P + R = %0d"
                        },
                        dbank,
                        dfixed,
                        ifixed,
                        lim,
                        k,
                        d,
                        lag,
                        w_bound,
                        p_bound,
                        bound_c
                        ));
  for (int p = 0; p < 5; p++) max_deny_port[p] = 0;
  mon.max_deny_ctrl = 0;
  mon.max_free_deny_ctrl = 0;
  mon.held_max = 0;
  mon.place_run_max = 0;
  for (int b = 0; b < 3; b++) timeouts0[b] = model.arb.timeouts[b];
  checked0 = mon.w_checked[tb_bank][0];
  g0 = grants;
  holdings0 = model.arb.holdings[tb_bank][tcm_arb_model::RCmpD];
  acc_req = place_dtcm_cmp_req(block, db);
  next_pres = cyc;
  while (n_grant < accesses && guard < cap && !failed) begin
    longint unsigned c = cyc;  // the cycle about to be driven
    bit pres = (c == next_pres) && !fetch_on && fetches_left == 0;
    // The model's reservations at the start of cycle c (it has followed cycle c - 1).
    bit d_holds = model.arb.holder[1] == tcm_arb_model::RCmpD ||
        model.arb.holder[2] == tcm_arb_model::RCmpD;
    bit fetch_req = fetch_on && c >= fetch_start;
    // cmp_if in the place of cmp_d's DTCM holding of the cycle before, the ITCM unreserved.
    bit dtcm_place = held_before && model.arb.holder[0] == tcm_arb_model::RNone;
    bit ibusy;
    if (d_holds && !held_before) holding++;
    held_before = d_holds;
    dir_q[3].delete();
    if (pres) dir_q[3].push_back(acc_req);
    if (fetch_req && dir_q[4].size() == 0) begin
      dir_q[4].push_back(mk_req(4, pick_itcm(), 1'b0, 8'hFF, '0, AmoNone));
    end
    for (int p = 0; p < 3; p++) begin
      if (dstream[p] && dir_q[p].size() == 0) begin
        dir_q[p].push_back(place_dtcm_req(p, dbank_of[p], p == 0 && rmw_var));
      end
      if (istream[p] && dir_q[p].size() == 0) begin
        dir_q[p].push_back(mk_req(p, pick_itcm(), 1'b0, 8'hFF, '0, AmoNone));
      end
    end
    @(posedge clk);
    #2;
    guard++;
    ibusy = busy_sure[0].exists(c) || busy_maybe[0].exists(c);
    // The ITCM's fixed group, which requests in every cycle: its grants in the non-busy cycles
    // and its non-busy cycles lost in a row.
    if (!ibusy) begin
      bit fixed_gnt = 1'b0;
      for (int p = 0; p < 3; p++) if (istream[p] && last_acc_cyc[p] == c) fixed_gnt = 1'b1;
      fixed_reqs++;
      if (fixed_gnt) begin
        fixed_gnts++;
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
        acc_req = place_dtcm_cmp_req(block, db);
      end else if (!waiting) begin
        waiting   = 1'b1;
        first_den = c;
        wait_ei   = 0;
        wait_ed   = 0;
        n_wait++;
      end
      fetches_left = k;
      fetch_on = 1'b1;
      fetch_start = c + 64'(lag);
      fetch_hold_denied = 0;
      fetch_b = 0;
      fetch_holding = -1;
    end else if (fetch_req) begin
      // The replay's fetch: the DTCM holding it meets first, its denied cycles in that holding.
      bit gnt = last_acc_cyc[4] == c;
      if (ibusy) fetch_b++;
      if (d_holds && fetch_holding < 0) begin
        fetch_holding = holding;
        fetch_first = (first_fetch_of != holding);
        first_fetch_of = holding;
      end
      if (gnt) cmp_if_gnts++;
      if (gnt && d_holds) place_gnts++;
      if (gnt && dtcm_place) dtcm_place_gnts++;
      if (!gnt && d_holds) begin
        fetch_hold_denied++;
        if (fetch_hold_denied > fetch_hold_max) fetch_hold_max = fetch_hold_denied;
        if (fetch_hold_denied > (fetch_first ? 3 : 2) + fetch_b && !fetch_failed) begin
          void'(tb_check(
              1'b0,
              $sformatf(
                  {
                    "L %0d K %0d D %0d: cmp_if fetch presented in cycle %0d denied %0d cycles ",
                    "while cmp_d holds a DTCM bank (holding %0d) by cycle %0d, bound %0d + B ",
                    "(B %0d)"
                  },
                  lim,
                  k,
                  d,
                  fetch_start,
                  fetch_hold_denied,
                  holding,
                  c,
                  fetch_first ? 3 : 2,
                  fetch_b)
          ));
          fetch_failed = 1'b1;
        end
      end
      if (gnt) begin
        int unsigned w = 32'(c - fetch_start);
        if (w > fetch_wait_max) fetch_wait_max = w;
        void'(tb_check(
            w <= w_bound + fetch_b,
            $sformatf(
                "L %0d K %0d D %0d: cmp_if fetch presented in cycle %0d granted in %0d, W %0d",
                lim,
                k,
                d,
                fetch_start,
                c,
                w_bound + fetch_b)
        ));
        fetches_left--;
        fetch_hold_denied = 0;
        fetch_b = 0;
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
      int unsigned bnd;
      if (ibusy) wait_ei++;
      if (wb_busy[1].exists(c) || wb_busy[2].exists(c)) wait_ed++;
      bnd = (lim + 2 + wait_ed) * (p_bound + wait_ei) + 4 + wait_ed;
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
                p_bound + wait_ei)
        ));
        failed = 1'b1;
      end
    end
  end
  for (int p = 0; p < 5; p++) dir_q[p].delete();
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
  // The scenario must have met cmp_d's presentations with the fixed requests, made cmp_d the
  // DTCM bank's holder and exercised the grant in its place.
  void'(tb_check(n_wait > 0, "tcm_place_dtcm: no cmp_d access was ever denied"));
  void'(tb_check(holding > 0, "tcm_place_dtcm: cmp_d never held a DTCM bank's reservation"));
  void'(tb_check(place_gnts > 0, "tcm_place_dtcm: no cmp_if fetch granted in cmp_d's place"));
  void'(tb_check(
      dtcm_place_gnts > 0,
      {
        "tcm_place_dtcm: no cmp_if fetch granted after a cycle of cmp_d's DTCM holding with no ",
        "ITCM holder"
      }
  ));
  for (int b = 0; b < 3; b++) begin
    void'(tb_check(
        model.arb.timeouts[b] == timeouts0[b],
        $sformatf(
            "L %0d K %0d D %0d: %0d compute holdings of bank %0d timed out",
            lim,
            k,
            d,
            model.arb.timeouts[b] - timeouts0[b],
            b)
    ));
  end
  // The monitor checked each denied access with the measured P when P is within the time-out.
  if (p_bound <= tcm_arb_model::RsvTimeout && !failed) begin
    void'(tb_check(
        mon.w_checked[tb_bank][0] - checked0 >= n_wait,
        $sformatf(
            "tcm_place_dtcm: the bound monitor checked %0d of %0d cmp_d waits",
            mon.w_checked[tb_bank][0] - checked0,
            n_wait)
    ));
  end
  void'(tb_check(
      fixed_free_max <= 2,
      $sformatf(
          "L %0d K %0d D %0d: the ITCM's fixed group lost %0d non-busy cycles in a row",
          lim,
          k,
          d,
          fixed_free_max)
  ));
  void'(tb_check(
      3 * fixed_gnts >= fixed_reqs,
      $sformatf(
          "L %0d K %0d D %0d: the ITCM's fixed group granted in %0d of %0d non-busy cycles",
          lim,
          k,
          d,
          fixed_gnts,
          fixed_reqs)
  ));
  idscp_dv_report::info("tb_tcm", $sformatf(
                        {
                          "tcm_place_dtcm %s %s %s L %0d K %0d D %0d: %0d cycles, %0d accesses ",
                          "in %0d presentations (%0d denied first), longest wait %0d (bound ",
                          "%0d); DTCM holdings of cmp_d %0d; fetch grants %0d (%0d in cmp_d's ",
                          "holding, %0d in its place without an ITCM holder), longest fetch ",
                          "wait %0d (W %0d), most denied in a holding %0d, ",
                          "most non-busy cycles lost in a row in the holder's place %0d; ",
                          "ITCM fixed group granted in %0d of %0d non-busy cycles, %0d lost in a ",
                          "row; ctrl_d held %0d, denied %0d (%0d free) in a row; grants ctrl_d ",
                          "%0d ctrl_if %0d sub %0d"
                        },
                        dbank,
                        dfixed,
                        ifixed,
                        lim,
                        k,
                        d,
                        guard,
                        n_grant,
                        n_pres,
                        n_wait,
                        wait_max,
                        bound_c,
                        model.arb.holdings[tb_bank][tcm_arb_model::RCmpD] - holdings0,
                        cmp_if_gnts,
                        place_gnts,
                        dtcm_place_gnts,
                        fetch_wait_max,
                        w_bound,
                        fetch_hold_max,
                        mon.place_run_max,
                        fixed_gnts,
                        fixed_reqs,
                        fixed_free_max,
                        mon.held_max,
                        mon.max_deny_ctrl,
                        mon.max_free_deny_ctrl,
                        grants[0] - g0[0],
                        grants[1] - g0[1],
                        grants[2] - g0[2]
                        ));
endtask
