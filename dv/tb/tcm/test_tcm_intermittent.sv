// Test tcm_intermittent, written from the TCM subsystem page ("Arbitration", "8-byte compute
// accesses", "Background scrubber"): cmp_d presented intermittently, as the load-store unit
// presents a refused access once per replay loop: one cycle every P cycles (+period=P), in
// cycles c with c mod P = F (F random per seed), withdrawn after a refusal and presented again
// P cycles later, a new access after each grant. For starve_limit L = 1 to +lmax (8), six
// accesses each; the engine checks every grant against the model and the page's bounds.
// Scenarios (+scen):
// * itcm: ITCM reads of cmp_d; cmp_if presents ITCM reads in every cycle (a new one after each
//   grant); ctrl_if fetches in the cycles c with c mod 4 < 3 (none in the fourth); F mod 4 < 3,
//   so that with P a multiple of 4 each presentation of cmp_d meets a fetch. +scrub=I turns on
//   the scrubber at interval I, chosen so that its urgent reads (I + ScrubMaxWait cycles apart)
//   recur with a multiple of P. Checked: ctrl_if, the only fixed requester, is never denied
//   three cycles in a row (the fixed group's bound in the ITCM); a scrubber read waits at most
//   ScrubMaxWait + 1 denied cycles (it is a candidate from the end of its urgent cycle), the
//   holdings before it (4 for cmp_if, 2 P + 2 for cmp_d) and one cycle of its own holding (the
//   turn): 2 P + 24.
// * dtcm: single-word reads of cmp_d in DTCM bank K (random per seed); ctrl_d presents a byte
//   store (a read-modify-write) to bank K in the cycles c with c mod P = F - 2 and keeps it
//   until accepted, so that its pending write lands in cmp_d's presentation cycle; with
//   +stream, ctrl_d presents byte stores to bank K in every cycle from such a cycle on (two in
//   every four cycles are taken; P a multiple of 4 keeps the phase).
// * block: the same with 8-byte block reads of cmp_d, ctrl_d's stores to DTCM bank 0;
//   block2: and sub's byte stores to DTCM bank 1 in the same phase.
// Checked for every cmp_d access: it is granted within (L + 2) P + R cycles of its first
// denied presentation (R = 8 + 2 E in the ITCM, 4 + E in a DTCM bank, E the bank's write-back
// cycles in the wait; none here), also while it still waits; every access completes. In the
// DTCM scenarios, for ctrl_d (and sub): a store waits while cmp_d holds the reservation for at
// most that holding, 2 P + 2 + E cycles, then at most three cycles in a row (five where a block
// access waits), so each store is accepted within 2 P + 2 + E + 3 (+ 2) cycles; the engine
// checks ctrl_d's bounds outside the hold in every cycle.
// A new access of cmp_d: an ITCM read, an 8-byte block read, or a word read of DTCM bank kb, in
// the public part of the DTCM from base.
function automatic idscp_tcm_req_t intermittent_req(bit itcm, bit block, int kb, bit [31:0] base);
  bit [31:0] a = base + 32'($urandom_range(31) * 8);
  if (itcm) return mk_req(3, pick_itcm(), 1'b0, 8'hFF, '0, AmoNone);
  if (block) return mk_req(3, a, 1'b0, 8'hFF, '0, AmoNone);
  return mk_req(3, a + 32'(kb * 4), 1'b0, (kb == 1) ? 8'hF0 : 8'h0F, '0, AmoNone);
endfunction

task automatic test_tcm_intermittent(input int unsigned cycles);
  localparam int unsigned Accesses = 6;
  string scen;
  int unsigned per;
  int unsigned ivl;
  int unsigned lmax;
  bit stream;
  bit itcm;
  bit block;
  bit two;
  int kb;  // DTCM bank of the single-word scenario (model bank kb + 1)
  int mb;  // model bank of cmp_d's presentations (the first DTCM bank for a block access)
  int unsigned phi;
  int unsigned st_phase;
  bit [31:0] base_d;
  int unsigned total_grants = 0;
  int unsigned total_denied = 0;
  string note;
  if (!$value$plusargs("scen=%s", scen)) scen = "itcm";
  if (!$value$plusargs("period=%d", per)) per = 8;
  if (!$value$plusargs("scrub=%d", ivl)) ivl = 0;
  if (!$value$plusargs("lmax=%d", lmax)) lmax = 8;
  stream = $test$plusargs("stream");
  itcm = (scen == "itcm");
  block = (scen == "block") || (scen == "block2");
  two = (scen == "block2");
  void'(tb_check(itcm || block || scen == "dtcm", {"unknown scenario ", scen}));
  void'(tb_check(per >= 1 && per <= tcm_arb_model::RsvTimeout, $sformatf("period %0d", per)));
  kb = $urandom_range(1);
  mb = itcm ? 0 : (block ? 1 : kb + 1);
  // The phase: in the ITCM a cycle of ctrl_if's fetches (c mod 4 < 3).
  do phi = $urandom_range(per - 1); while (itcm && per % 4 == 0 && phi % 4 == 3);
  st_phase = (phi + 2 * per - 2) % per;
  base_d   = priv_end + 32'h400;
  init_windows();
  scrub_exact = 1'b1;
  scrub_interval_next = 16'(ivl);
  scrub_en_next = (ivl != 0);
  note = "";
  if (stream) note = ", streaming stores";
  if (scen == "dtcm") note = {note, $sformatf(", DTCM bank %0d", kb)};
  idscp_dv_report::info(
      "tb_tcm", $sformatf(
      "tcm_intermittent %s: P %0d, phase %0d, scrubber interval %0d%s", scen, per, phi, ivl, note));
  for (int unsigned lim = 1; lim <= lmax; lim++) begin
    int unsigned bound_c = (lim + 2) * per + (itcm ? 8 : 4);
    int unsigned bound_s = 2 * per + 2 + (block ? 5 : 3);
    int unsigned cap = Accesses * (bound_c + per) + 8 * per + 400;
    string tag = $sformatf("L %0d P %0d: ", lim, per);
    cmp_wait_t cw = '{default: '0};  // cmp_d's access and its wait
    int unsigned st_wait_max = 0;
    int unsigned e_max = 0;
    bit failed = 1'b0;
    bit started = 1'b0;  // the stores' stream has begun
    bit st_on[3] = '{1'b0, 1'b0, 1'b0};  // a store of ctrl_d (0) or sub (2) waits
    longint unsigned st_start[3];
    idscp_tcm_req_t acc_req;
    int unsigned guard = 0;
    int unsigned h0[3] = model.arb.holdings[mb];
    starve_limit_next = 8'(lim);
    repeat (2) @(posedge clk);
    #2;
    clear_run_maxima();
    for (int b = 0; b < 3; b++) scrub_run_max[b] = 0;
    acc_req = intermittent_req(itcm, block, kb, base_d);
    while (cw.n_grant < Accesses && guard < cap && !failed) begin
      longint unsigned c = cyc;  // the cycle about to be driven
      int unsigned cm = 32'(c % 64'(per));
      bit pres = (cm == phi);
      // cmp_d: presented in its cycle only; a refused access is withdrawn.
      dir_q[3].delete();
      if (pres) dir_q[3].push_back(acc_req);
      if (itcm) begin
        if (dir_q[4].size() == 0)
          dir_q[4].push_back(mk_req(4, pick_itcm(), 1'b0, 8'hFF, '0, AmoNone));
        if (c % 4 == 3) dir_q[1].delete();
        else if (dir_q[1].size() == 0)
          dir_q[1].push_back(mk_req(1, pick_itcm(), 1'b0, 8'hFF, '0, AmoNone));
      end else begin
        // Byte stores of ctrl_d (bank kb, bank 0 for a block access) and, for block2, of sub
        // (bank 1): presented in the phase cycle and kept until accepted; streamed from the
        // first phase cycle on with +stream.
        for (int p = 0; p <= 2; p += 2) begin
          bit [31:0] a;
          bit hi;
          if (p == 2 && !two) continue;
          hi = block ? (p == 2) : (kb == 1);
          if (dir_q[p].size() != 0) continue;
          if (cm == st_phase) started = 1'b1;
          if (!(stream ? started : cm == st_phase)) continue;
          a = base_d + 32'h100 + 32'($urandom_range(31) * 8) + (hi ? 32'd4 : 32'd0);
          dir_q[p].push_back(
              mk_req(
              p, a, 1'b1, 8'(1 << $urandom_range(3)) << (hi ? 4 : 0), {$urandom, $urandom}, AmoNone
              ));
          st_on[p] = 1'b1;
          st_start[p] = c;
        end
      end
      @(posedge clk);
      #2;
      guard++;
      // The outcome of cycle c.
      if (pres && cmp_wait_pres(cw, c)) acc_req = intermittent_req(itcm, block, kb, base_d);
      // The bound, also for an access that still waits: its remaining presentations are P
      // apart, so a wait past the bound cannot end within it.
      if (cw.waiting) begin
        int unsigned e = wb_cycles(mb, block ? 2 : -1, cw.first_den, c);
        int unsigned bnd = bound_c + (itcm ? 2 * e : e);
        if (e > e_max) e_max = e;
        if (cmp_wait_over(cw, c, bnd, acc_req.addr, tag, "(L + 2) P + R", 1'b0, 0)) failed = 1'b1;
      end
      // The stores' waits.
      for (int p = 0; p <= 2; p += 2) begin
        if (!st_on[p]) continue;
        if (last_acc_cyc[p] == c) begin
          int unsigned w = 32'(c - st_start[p]);
          st_on[p] = 1'b0;
          if (w > st_wait_max) st_wait_max = w;
          void'(tb_check(
              w <= bound_s,
              $sformatf(
                  "L %0d P %0d: port %0d store presented in cycle %0d accepted in %0d, bound %0d",
                  lim,
                  per,
                  p,
                  st_start[p],
                  c,
                  bound_s)
          ));
        end else if (c - st_start[p] > 64'(bound_s) && !failed) begin
          void'(tb_check(
              1'b0,
              $sformatf(
                  "L %0d P %0d: port %0d store presented in cycle %0d still waits in cycle %0d",
                  lim,
                  per,
                  p,
                  st_start[p],
                  c)
          ));
          failed = 1'b1;
        end
      end
    end
    dir_q[3].delete();
    dir_q[1].delete();
    dir_q[4].delete();
    drain();
    total_grants += cw.n_grant;
    total_denied += cw.n_wait;
    check_cmp_granted(tag, cw, Accesses, guard);
    if (itcm) begin
      void'(tb_check(
          max_deny_port[1] <= 2,
          $sformatf(
              "L %0d P %0d: ctrl_if denied %0d cycles in a row", lim, per, max_deny_port[1])
      ));
      if (ivl != 0) begin
        void'(tb_check(
            scrub_run_max[0] <= 2 * per + 24,
            $sformatf(
                "L %0d P %0d: a scrubber read denied %0d cycles, bound %0d",
                lim,
                per,
                scrub_run_max[0],
                2 * per + 24)
        ));
      end
    end else begin
      void'(tb_check(
          mon.held_max <= 2 * per + 2 + e_max,
          $sformatf(
              "L %0d P %0d: a ctrl_d store held %0d cycles, bound 2 P + 2 + E = %0d",
              lim,
              per,
              mon.held_max,
              2 * per + 2 + e_max)
      ));
    end
    idscp_dv_report::info("tb_tcm", $sformatf(
                          {
                            "tcm_intermittent %s L %0d P %0d: %0d accesses (%0d denied ",
                            "first), longest wait %0d (bound %0d); cmp_if longest denial %0d; ",
                            "ctrl_if %0d; scrubber %0d; store wait %0d (bound %0d), ctrl_d ",
                            "held %0d, denied %0d (%0d free) in a row; holdings cmp_d %0d ",
                            "cmp_if %0d scrubber %0d"
                          },
                          scen,
                          lim,
                          per,
                          cw.n_grant,
                          cw.n_wait,
                          cw.wait_max,
                          bound_c,
                          max_deny_port[4],
                          max_deny_port[1],
                          scrub_run_max[mb],
                          st_wait_max,
                          bound_s,
                          mon.held_max,
                          mon.max_deny_ctrl,
                          mon.max_free_deny_ctrl,
                          model.arb.holdings[mb][0] - h0[0],
                          model.arb.holdings[mb][1] - h0[1],
                          model.arb.holdings[mb][2] - h0[2]
                          ));
  end
  scrub_en_next = 1'b0;
  repeat (4) @(posedge clk);
  drain();
  scrub_exact = 1'b0;
  // The scenario must have met cmp_d's presentations with other requests.
  void'(tb_check(total_denied > 0, "no cmp_d access was ever denied"));
  idscp_dv_report::info("tb_tcm", $sformatf(
                        "tcm_intermittent %s: %0d accesses, %0d denied at first presentation",
                        scen,
                        total_grants,
                        total_denied
                        ));
endtask
