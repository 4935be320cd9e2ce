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
  place_loop_t pl;  // cmp_d's loop, its fetches and the ITCM's fixed group
  cmp_wait_t cw = '{default: '0};  // cmp_d's access and its wait
  idscp_tcm_req_t acc_req;
  int unsigned wait_ei = 0;  // ITCM busy cycles of the wait (they lengthen P)
  int unsigned wait_ed = 0;  // write-back cycles of the DTCM bank(s) of the wait
  bit failed = 1'b0;
  int unsigned dtcm_place_gnts = 0;  // with no ITCM holder, after a cycle cmp_d held a DTCM bank
  int unsigned guard = 0;
  int unsigned timeouts0[3];
  int unsigned checked0;
  int unsigned holdings0;
  if (!$value$plusargs("dbank=%s", dbank)) dbank = "0";
  if (!$value$plusargs("dfixed=%s", dfixed)) dfixed = "ctrl_d";
  if (!$value$plusargs("ifixed=%s", ifixed)) ifixed = "sub";
  if (!$value$plusargs("lag=%d", lag)) lag = 1;
  place_args(lim, k, d, accesses);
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
  place_begin(lim, 0);  // the scrubber stays off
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
  mon.place_run_max = 0;
  for (int b = 0; b < 3; b++) timeouts0[b] = model.arb.timeouts[b];
  checked0 = mon.w_checked[tb_bank][0];
  holdings0 = model.arb.holdings[tb_bank][tcm_arb_model::RCmpD];
  acc_req = place_dtcm_cmp_req(block, db);
  // W grows by one cycle for each busy cycle of the ITCM (B) that a fetch meets.
  pl = place_loop_new(lim, k, d, lag, w_bound, 1, " a DTCM bank", "B");
  while (cw.n_grant < accesses && guard < cap && !failed) begin
    longint unsigned c = cyc;  // the cycle about to be driven
    // The model's reservations at the start of cycle c (it has followed cycle c - 1).
    bit d_holds = model.arb.holder[1] == tcm_arb_model::RCmpD ||
        model.arb.holder[2] == tcm_arb_model::RCmpD;
    // cmp_if in the place of cmp_d's DTCM holding of the cycle before, the ITCM unreserved.
    bit dtcm_place = pl.held_before && model.arb.holder[0] == tcm_arb_model::RNone;
    bit pres;
    bit ibusy;
    pres = place_drive(pl, c, d_holds, acc_req);
    void'(place_stream(istream, dstream, dbank_of, rmw_var));
    @(posedge clk);
    #2;
    guard++;
    ibusy = busy_sure[0].exists(c) || busy_maybe[0].exists(c);
    // The ITCM's fixed group, which requests in every cycle and takes part in every cycle.
    place_fixed(pl, c, ibusy, istream, 1'b1);
    if (pres) begin
      if (cmp_wait_pres(cw, c)) begin
        acc_req = place_dtcm_cmp_req(block, db);
      end else if (cw.first_den == c) begin
        // A new wait.
        wait_ei = 0;
        wait_ed = 0;
      end
      place_replay(pl, c);
    end else if (place_fetch_due(pl, c)) begin
      // The replay's fetch: the DTCM holding it meets first, its denied cycles in that holding.
      if (place_fetch(pl, c, d_holds, ibusy) && dtcm_place) dtcm_place_gnts++;
    end
    // cmp_d's bound: its next presentation is at most P cycles away, so a wait past the bound
    // cannot end within it (failed ends the loop).
    if (cw.waiting) begin
      if (ibusy) wait_ei++;
      if (wb_busy[1].exists(c) || wb_busy[2].exists(c)) wait_ed++;
      failed = place_wait_over(pl, cw, c, acc_req.addr, lim, wait_ed, p_bound + wait_ei,
                               4 + wait_ed, p_bound + wait_ei);
    end
  end
  place_finish("tcm_place_dtcm", pl, cw, accesses, guard, 1'b0, 1'b1);
  // And granted cmp_if in the place of cmp_d's DTCM holding with no ITCM holder.
  void'(tb_check(
      dtcm_place_gnts > 0,
      {
        "tcm_place_dtcm: no cmp_if fetch granted after a cycle of cmp_d's DTCM holding with no ",
        "ITCM holder"
      }
  ));
  for (int b = 0; b < 3; b++) place_check_timeouts(pl, b, timeouts0[b], $sformatf("bank %0d", b));
  place_check_monitor("tcm_place_dtcm", tb_bank, checked0, cw, p_bound, failed);
  place_check_fixed(pl, "the ITCM's fixed group");
  idscp_dv_report::info("tb_tcm", {
                        $sformatf("tcm_place_dtcm %s %s %s %s", dbank, dfixed, ifixed, pl.tag),
                        cmp_wait_text(cw, guard, bound_c),
                        $sformatf(
                            {
                              "DTCM holdings of cmp_d %0d; fetch grants %0d (%0d in cmp_d's ",
                              "holding, %0d in its place without an ITCM holder), "
                            },
                            model.arb.holdings[tb_bank][tcm_arb_model::RCmpD] - holdings0,
                            pl.cmp_if_gnts,
                            pl.place_gnts,
                            dtcm_place_gnts
                        ),
                        place_fetch_text(pl),
                        $sformatf(
                            ", most non-busy cycles lost in a row in the holder's place %0d; ",
                            mon.place_run_max
                        ),
                        "ITCM fixed group ",
                        place_fixed_text(pl)
                        });
endtask
