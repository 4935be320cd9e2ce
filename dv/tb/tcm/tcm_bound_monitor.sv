// Waiting bounds of the TCM subsystem page ("Arbitration", "8-byte compute accesses"), checked
// in every bank from the observed requests and grants, apart from the model's grant-by-grant
// comparison; the reservation holder and the requester in a compute holder's place of each
// cycle are the model's. E is the number of the bank's busy cycles from write-backs of corrected
// words during a wait (certain or possible ones), P the longest time between two presentations.
// Checked: the waits of cmp_d and cmp_if (wait_done); the starvation grants, the fixed group's
// turns, the grants in a compute holder's place and ctrl_d's runs of denied cycles
// (bank_cycle); the runs of denied cycles of a block access (pair_cycle).
class tcm_bound_monitor;

  localparam int unsigned RsvTimeout = 64;
  // Back-off of the ITCM bounds: a withdrawal of cmp_if, or a presentation of cmp_d, this many
  // cycles before a wait can still shape it (two holdings of at most TcmRsvTimeout cycles).
  localparam int unsigned Window = 2 * RsvTimeout + 4;

  int unsigned checks = 0;
  longint unsigned cyc;
  bit scrub_on = 1'b0;  // set by the engine while a scrubber may request
  bit relaxed = 1'b0;  // set by the engine while the model cannot predict the banks' busy cycles

  // Waits of cmp_d (0) and cmp_if (1) in each bank.
  bit w_on[3][2];
  longint unsigned w_first[3][2];
  longint unsigned w_last[3][2];
  int unsigned w_gap[3][2];
  bit w_every[3][2];
  int unsigned w_lim[3][2];
  int unsigned w_e[3][2];
  int unsigned w_kind[3][2];  // bit 0: a single-word presentation, bit 1: a block access
  int unsigned w_max[3][2];  // longest wait seen
  int unsigned w_checked[3][2];
  int unsigned w_skipped[3][2];
  // cmp_if's last withdrawal of a refused ITCM request; cmp_d's recent ITCM presentations.
  bit if_withdrew = 1'b0;
  longint unsigned if_withdraw_cyc = 0;
  bit if_denied_last = 1'b0;
  longint unsigned d_itcm_pres[$];
  // Grants per bank and requester (cmp_d, cmp_if, scrubber); starvation grants of a holder and
  // of any kind since the fixed group's last turn in each bank.
  bit g_seen[3][3];
  longint unsigned g_last[3][3];
  int unsigned g_lmin[3][3];
  bit holder_starve_since_turn[3];
  bit starve_since_turn[3];
  int unsigned starve_grants = 0;
  // ctrl_d per bank.
  int unsigned ctrl_run[3];
  int unsigned ctrl_free_run[3];
  bit ctrl_pair_run[3];
  int unsigned ctrl_held_run[3];
  int unsigned ctrl_wb_run[3];  // write-back cycles of the current run
  // ITCM: the requester in a compute holder's place of the cycle before and its non-busy denied
  // cycles in a row.
  int place_last = -1;
  int unsigned place_run = 0;
  int unsigned place_run_max = 0;
  int unsigned place_cycles = 0;
  int unsigned max_deny_ctrl = 0;
  int unsigned max_free_deny_ctrl = 0;
  int unsigned held_max = 0;
  // Block access.
  int unsigned pair_wait = 0;
  int unsigned pair_lim = 0;
  int unsigned pair_e = 0;
  int unsigned pair_wait_max = 0;
  int unsigned pair_first_wait = 0;
  int unsigned pair_first_e = 0;
  int unsigned pair_first_wait_max = 0;
  int unsigned pair_grants = 0;

  function new();
    clear();
    foreach (w_max[b, r]) begin
      w_max[b][r] = 0;
      w_checked[b][r] = 0;
      w_skipped[b][r] = 0;
    end
  endfunction

  // Forgets all waits (after a reset the arbiters start afresh).
  function void clear();
    foreach (w_on[b, r]) w_on[b][r] = 1'b0;
    foreach (g_seen[b, r]) g_seen[b][r] = 1'b0;
    for (int b = 0; b < 3; b++) begin
      holder_starve_since_turn[b] = 1'b0;
      starve_since_turn[b] = 1'b0;
      ctrl_run[b] = 0;
      ctrl_free_run[b] = 0;
      ctrl_pair_run[b] = 1'b0;
      ctrl_held_run[b] = 0;
      ctrl_wb_run[b] = 0;
    end
    place_last = -1;
    place_run = 0;
    if_withdrew = 1'b0;
    if_denied_last = 1'b0;
    d_itcm_pres.delete();
    pair_wait = 0;
    pair_first_wait = 0;
  endfunction

  function bit chk(bit cond, string msg);
    checks++;
    return idscp_dv_report::check(cond, "tb_tcm", msg);
  endfunction

  // Whether cmp_d presented to the ITCM in [from, cyc] (it may then have held the reservation).
  function bit d_itcm_seen(longint unsigned from);
    foreach (d_itcm_pres[i]) begin
      if (d_itcm_pres[i] >= from) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A granted wait of requester r in bank b: its bound.
  // * cmp_d is granted within (L + 2 + E) P + R cycles of its first denied presentation (L the
  //   largest limit of the wait), R = 4 + E in a DTCM bank and 8 + 2 E in the ITCM; checked when
  //   P is at most TcmRsvTimeout, in the ITCM only while cmp_if withdrew no refused request
  //   (the page's R takes cmp_if as presented in every cycle), in a DTCM bank only when the
  //   wait's presentations were all single-word or all block accesses.
  // * cmp_if, presented in every cycle of its wait, waits at most L + R' + 4 + E cycles, R' the
  //   holdings before it, each at most 4 + E as an obstacle: the scrubber's (when it runs) and
  //   cmp_d's (when it presented to the ITCM around the wait).
  function void wait_done(int b, int r);
    longint unsigned waited = cyc - w_first[b][r];
    longint unsigned from = (w_first[b][r] > 64'(Window)) ? w_first[b][r] - 64'(Window) : 0;
    int unsigned e = w_e[b][r];
    int unsigned p = w_gap[b][r];
    longint unsigned bound;
    bit valid = 1'b1;
    string what;
    if (waited > 64'(w_max[b][r])) w_max[b][r] = 32'(waited);
    if (r == 0) begin
      what = "cmp_d";
      if (p > RsvTimeout) valid = 1'b0;
      if (b == 0 && if_withdrew && if_withdraw_cyc >= from) valid = 1'b0;
      if (b != 0 && w_kind[b][r] == 3) valid = 1'b0;
      bound = (64'(w_lim[b][r]) + 64'd2 + 64'(e)) * 64'(p) +
          ((b == 0) ? 64'(8 + 2 * e) : 64'(4 + e));
    end else begin
      what = "cmp_if";
      if (!w_every[b][r]) valid = 1'b0;
      bound = 64'(w_lim[b][r]) + 64'(4 + e);
      if (scrub_on) bound += 64'(4 + e);
      if (d_itcm_seen(from)) bound += 64'(4 + e);
    end
    if (relaxed) valid = 1'b0;
    if (!valid) begin
      w_skipped[b][r]++;
      return;
    end
    w_checked[b][r]++;
    void'(chk(
        waited <= bound,
        $sformatf(
            {
              "cycle %0d bank %0d: %s granted %0d cycles after its first denied presentation ",
              "(cycle %0d), bound %0d (L %0d, P %0d, E %0d)"
            },
            cyc,
            b,
            what,
            waited,
            w_first[b][r],
            bound,
            w_lim[b][r],
            p,
            e)
    ));
  endfunction

  // * A starvation grant (a compute or scrubber grant over a fixed request that is not held)
  //   goes to the holder or to a requester in a compute holder's place (ITCM: the other compute
  //   requester of the ITCM's compute holder, or cmp_if after a cycle in which cmp_d held a DTCM
  //   bank's reservation, while the ITCM's compute holder does not request). Such a requester
  //   that requests is denied in at most one non-busy cycle in a row. A holder's starvation
  //   grant comes at least L + 1 cycles after the requester's previous grant (L the smallest
  //   limit since). The fixed group has had its turn (a fixed grant in a contested cycle, or a
  //   turn forfeited by a free bank without a fixed request in a block-access cycle) since the
  //   bank's previous starvation grant of a holder (the holder turn), and, before a starvation
  //   grant in the holder's place, since the previous starvation grant of either kind (the
  //   place turn).
  // * ctrl_d, in cycles its request is not held by the read-modify-write hold, loses at most one
  //   non-busy cycle in a row in a DTCM bank (three in a run that met a block access) and two in
  //   the ITCM, and waits at most three cycles in a row in a DTCM bank (five with a block access)
  //   and four in the ITCM, plus the write-back cycles of the run there, at most six. Runs of
  //   held cycles are measured (held_max) for the tests.
  // One cycle of bank b. req: ports requesting the bank; held: those held by the
  // read-modify-write hold; block: cmp_d's request is a block access; sreq: the scrubber's
  // request; granted: port, 5 (scrubber) or -1; busy: the bank is certainly busy; busy_x: it may
  // be; wb: the cycle is (or may be) a write-back's; lim: the limit L presented in the cycle;
  // holder: the port (5 the scrubber) holding the bank's reservation in the cycle, or -1; place:
  // the port in a compute holder's place that requests while the ITCM's compute holder does not,
  // or -1.
  function void bank_cycle(int b, bit req[5], bit held[5], bit block, bit sreq, int granted,
                           bit busy, bit busy_x, bit wb, int unsigned lim, int holder, int place);
    bit fixed_req = (req[0] && !held[0]) || req[1] || (req[2] && !held[2]);
    bit contested = req[3] || req[4] || sreq;
    bit as_holder = granted >= 3 && granted == holder;
    bit in_place = place >= 3 && granted == place;
    bit free_cycle = granted >= 0 || (!busy && !busy_x);
    // Compute waits.
    for (int r = 0; r < 2; r++) begin
      int p = 3 + r;
      if (w_on[b][r]) begin
        if (lim > w_lim[b][r]) w_lim[b][r] = lim;
        if (wb) w_e[b][r]++;
      end
      if (!req[p]) continue;
      if (w_on[b][r]) begin
        longint unsigned gap = cyc - w_last[b][r];
        if (gap > 64'(w_gap[b][r])) w_gap[b][r] = int'(gap);
        if (gap != 1) w_every[b][r] = 1'b0;
        w_last[b][r] = cyc;
        w_kind[b][r] |= block ? 2 : 1;
      end
      if (granted == p) begin
        if (w_on[b][r]) wait_done(b, r);
        w_on[b][r] = 1'b0;
      end else if (!w_on[b][r]) begin
        w_on[b][r] = 1'b1;
        w_first[b][r] = cyc;
        w_last[b][r] = cyc;
        w_gap[b][r] = 1;
        w_every[b][r] = 1'b1;
        w_lim[b][r] = lim;
        w_e[b][r] = wb ? 1 : 0;
        w_kind[b][r] = block ? 2 : 1;
      end
    end
    if (b == 0) begin
      if (if_denied_last && !req[4]) begin
        if_withdrew = 1'b1;
        if_withdraw_cyc = cyc;
      end
      if_denied_last = req[4] && granted != 4;
      if (req[3]) d_itcm_pres.push_back(cyc);
      while (d_itcm_pres.size() > 0 && d_itcm_pres[0] + 4 * Window < cyc) begin
        void'(d_itcm_pres.pop_front());
      end
    end
    // ITCM: a requester in a compute holder's place, in the cycles it requests there in a row,
    // loses at most one non-busy cycle in a row (one that pays a turn).
    if (b == 0) begin
      if (place < 0 || granted == place || place != place_last) place_run = 0;
      if (place >= 0) place_cycles++;
      if (place >= 0 && granted != place && free_cycle) begin
        place_run++;
        if (place_run > place_run_max) place_run_max = place_run;
        if (!relaxed) begin
          void'(chk(
              place_run <= 1,
              $sformatf(
                  {
                    "cycle %0d ITCM: port %0d, in a compute holder's place (holder %0d), denied ",
                    "%0d non-busy cycles in a row, granted %0d"
                  },
                  cyc,
                  place,
                  holder,
                  place_run,
                  granted)
          ));
        end
      end
      place_last = place;
    end
    // The fixed group's turns and the starvation grants.
    if ((granted >= 0 && granted <= 2 && contested) || (block && !fixed_req && !busy && !busy_x))
    begin
      holder_starve_since_turn[b] = 1'b0;
      starve_since_turn[b] = 1'b0;
    end
    if (granted >= 3) begin
      int r = granted - 3;
      if (fixed_req) begin
        starve_grants++;
        if (!relaxed) begin
          void'(chk(
              as_holder || in_place,
              $sformatf(
                  {
                    "cycle %0d bank %0d: port %0d granted over a fixed request, neither the ",
                    "holder (%0d) nor in its place"
                  },
                  cyc,
                  b,
                  granted,
                  holder)
          ));
        end
        if (r < 2 && as_holder && g_seen[b][r] && !relaxed) begin
          void'(chk(
              cyc - g_last[b][r] >= 64'(g_lmin[b][r] + 1),
              $sformatf(
                  {
                    "cycle %0d bank %0d: starvation grant to port %0d %0d cycles after its ",
                    "last grant, limit %0d"
                  },
                  cyc,
                  b,
                  granted,
                  cyc - g_last[b][r],
                  g_lmin[b][r])
          ));
        end
        if (!relaxed && in_place) begin
          void'(chk(
              !starve_since_turn[b],
              $sformatf(
                  {
                    "cycle %0d bank %0d: starvation grant to %0d in the holder's place without ",
                    "a fixed-group turn since the last starvation grant"
                  },
                  cyc,
                  b,
                  granted)
          ));
        end else if (!relaxed) begin
          void'(chk(
              !holder_starve_since_turn[b],
              $sformatf(
                  {
                    "cycle %0d bank %0d: starvation grant to holder %0d without a fixed-group ",
                    "turn since the last starvation grant of a holder"
                  },
                  cyc,
                  b,
                  granted)
          ));
        end
        if (!in_place) holder_starve_since_turn[b] = 1'b1;
        starve_since_turn[b] = 1'b1;
      end
      g_seen[b][r] = 1'b1;
      g_last[b][r] = cyc;
      g_lmin[b][r] = 255;
    end
    // The limit presented in this cycle applies from the next one.
    for (int r = 0; r < 3; r++) begin
      if (g_seen[b][r] && g_last[b][r] != cyc && lim < g_lmin[b][r]) g_lmin[b][r] = lim;
    end
    // ctrl_d.
    if (req[0] && granted != 0 && held[0]) begin
      ctrl_held_run[b]++;
      if (ctrl_held_run[b] > held_max) held_max = ctrl_held_run[b];
      ctrl_run[b] = 0;
      ctrl_free_run[b] = 0;
      ctrl_pair_run[b] = 1'b0;
    end else if (req[0] && granted != 0) begin
      ctrl_held_run[b] = 0;
      ctrl_run[b]++;
      if (block) ctrl_pair_run[b] = 1'b1;
      if (wb) ctrl_wb_run[b]++;
      if (free_cycle) ctrl_free_run[b]++;
      if (ctrl_run[b] > max_deny_ctrl) max_deny_ctrl = ctrl_run[b];
      if (ctrl_free_run[b] > max_free_deny_ctrl) max_free_deny_ctrl = ctrl_free_run[b];
      if (!relaxed) begin
        // Non-busy cycles lost in a row and cycles waited in a row; in the ITCM the write-backs
        // of the words read by the two compute grants may land between them.
        int unsigned free_max = (b == 0) ? 2 : (ctrl_pair_run[b] ? 3 : 1);
        int unsigned run_max = (b == 0) ? ((ctrl_wb_run[b] >= 2) ? 6 : 4 + ctrl_wb_run[b]) :
            (ctrl_pair_run[b] ? 5 : 3);
        void'(chk(
            ctrl_free_run[b] <= free_max && ctrl_run[b] <= run_max,
            $sformatf(
                "cycle %0d bank %0d: ctrl_d denied %0d cycles in a row, %0d free, bound %0d",
                cyc,
                b,
                ctrl_run[b],
                ctrl_free_run[b],
                run_max)
        ));
      end
    end else begin
      ctrl_held_run[b] = 0;
      ctrl_run[b] = 0;
      ctrl_free_run[b] = 0;
      ctrl_pair_run[b] = 1'b0;
      ctrl_wb_run[b] = 0;
    end
  endfunction

  // A block access presented in every cycle is denied at most L + 4 + E cycles in a row
  // (L + 8 + E while a scrubber runs: its holdings), and at most 2 + E cycles in a row while the
  // pair order holds (both banks held by cmp_d, no turn owed).
  // A cycle in which cmp_d presents a block access: granted, whether a DTCM bank was (or may
  // have been) a write-back's, the model's pair order (and whether it is unsure), the limit.
  function void pair_cycle(bit granted, bit wb, bit first, bit first_x, int unsigned lim);
    int unsigned bound;
    if (granted) begin
      pair_grants++;
      pair_wait = 0;
      pair_first_wait = 0;
      return;
    end
    if (pair_wait == 0) begin
      pair_lim = lim;
      pair_e   = 0;
    end
    pair_wait++;
    if (lim > pair_lim) pair_lim = lim;
    if (wb) pair_e++;
    if (pair_wait > pair_wait_max) pair_wait_max = pair_wait;
    bound = pair_lim + 4 + pair_e + (scrub_on ? 4 : 0);
    if (!relaxed) begin
      void'(chk(
          pair_wait <= bound,
          $sformatf(
              "cycle %0d: block access denied %0d cycles in a row, bound %0d (L %0d, E %0d)",
              cyc,
              pair_wait,
              bound,
              pair_lim,
              pair_e)
      ));
    end
    if (!first || first_x || relaxed) begin
      pair_first_wait = 0;
      return;
    end
    if (pair_first_wait == 0) pair_first_e = 0;
    pair_first_wait++;
    if (wb) pair_first_e++;
    if (pair_first_wait > pair_first_wait_max) pair_first_wait_max = pair_first_wait;
    void'(chk(
        pair_first_wait <= 2 + pair_first_e,
        $sformatf(
            "cycle %0d: block access denied %0d cycles in a row under the pair order (E %0d)",
            cyc,
            pair_first_wait,
            pair_first_e)
    ));
  endfunction

  // A cycle without a block access ends the block access's run.
  function void no_pair_cycle();
    pair_wait = 0;
    pair_first_wait = 0;
  endfunction

endclass
