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
task automatic test_tcm_place();
  string fixed;
  int unsigned lim;
  int unsigned k;
  int unsigned d;
  int unsigned ivl;
  int unsigned accesses;
  bit fstream[3];  // the fixed ports that request the ITCM in every cycle
  bit dstream[3] = '{1'b0, 1'b0, 1'b0};  // none requests the DTCM
  int unsigned dbank_of[3] = '{0, 0, 0};
  bit rmw_var;
  int unsigned w_bound;
  int unsigned p_bound;
  int unsigned p_hold;
  int unsigned bound_c;
  int unsigned cap;
  place_loop_t pl;  // cmp_d's loop, its fetches and the fixed group
  cmp_wait_t cw = '{default: '0};  // cmp_d's access and its wait
  idscp_tcm_req_t acc_req;
  bit failed = 1'b0;
  int unsigned guard = 0;
  int unsigned timeouts0;
  int unsigned checked0;
  int unsigned sh0;
  if (!$value$plusargs("fixed=%s", fixed)) fixed = "sub";
  if (!$value$plusargs("scrub=%d", ivl)) ivl = 0;
  place_args(lim, k, d, accesses);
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
  place_begin(lim, ivl);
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
  timeouts0 = model.arb.timeouts[0];
  checked0 = mon.w_checked[0][0];
  sh0 = model.arb.holdings[0][tcm_arb_model::RScrub];
  acc_req = mk_req(3, pick_itcm(), 1'b0, 8'hFF, '0, AmoNone);
  // W grows by 4 cycles for each write-back cycle of the ITCM (E) that a fetch meets.
  pl = place_loop_new(lim, k, d, 1, w_bound, 4, "", "E");
  while (cw.n_grant < accesses && guard < cap && !failed) begin
    longint unsigned c = cyc;  // the cycle about to be driven
    // The model's reservation at the start of cycle c (it has followed cycle c - 1).
    bit d_holds = model.arb.holder[0] == tcm_arb_model::RCmpD;
    bit pres;
    bit fixed_part;
    pres = place_drive(pl, c, d_holds, acc_req);
    fixed_part = place_stream(fstream, dstream, dbank_of, rmw_var);
    @(posedge clk);
    #2;
    guard++;
    // The fixed group, which requests in every cycle (a read-modify-write held for a compute
    // holder does not take part).
    place_fixed(pl, c, busy_sure[0].exists(c) || busy_maybe[0].exists(c), fstream, fixed_part);
    if (pres) begin
      if (cmp_wait_pres(cw, c)) acc_req = mk_req(3, pick_itcm(), 1'b0, 8'hFF, '0, AmoNone);
      place_replay(pl, c);
    end else if (place_fetch_due(pl, c)) begin
      // cmp_d does not request while its replay fetches.
      void'(place_fetch(pl, c, d_holds, wb_busy[0].exists(c)));
    end
    // cmp_d's bound: its next presentation is at most P cycles away, so a wait past the bound
    // cannot end within it (failed ends the loop).
    if (cw.waiting) begin
      int unsigned e = wb_cycles(0, -1, cw.first_den, c);
      failed =
          place_wait_over(pl, cw, c, acc_req.addr, lim, e, p_bound + 4 * k * e, 8 + 2 * e, p_bound);
    end
  end
  place_finish("tcm_place", pl, cw, accesses, guard, 1'b1, 1'b0);
  if (p_hold <= tcm_arb_model::RsvTimeout) place_check_timeouts(pl, 0, timeouts0, "the ITCM");
  place_check_monitor("tcm_place", 0, checked0, cw, p_bound, failed);
  place_check_fixed(pl, "the fixed group");
  idscp_dv_report::info("tb_tcm", {
                        $sformatf("tcm_place %s %s", fixed, pl.tag),
                        cmp_wait_text(cw, guard, bound_c),
                        $sformatf(
                            "holdings of cmp_d %0d; fetch grants %0d (%0d in cmp_d's place), ",
                            pl.holding,
                            pl.cmp_if_gnts,
                            pl.place_gnts
                        ),
                        place_fetch_text(pl),
                        "; fixed group ",
                        place_fixed_text(pl),
                        $sformatf(
                            "; holdings of the scrubber %0d",
                            model.arb.holdings[0][tcm_arb_model::RScrub] - sh0
                        )
                        });
endtask
