// Shared parts of the tests of cmp_d's waits, from the TCM subsystem page ("Arbitration": the
// grant in the holder's place, bounds): tcm_intermittent (cmp_d presents once every P cycles),
// and tcm_place and tcm_place_dtcm (cmp_d presents again only after its replay's fetches through
// cmp_if). cmp_wait_t follows cmp_d's access from its first denied presentation to its grant and
// checks the access's bound in every cycle of the wait; place_loop_t follows the replay's
// fetches and the ITCM's fixed group, which requests in every cycle, and checks the fetches'
// bounds. Functions and tasks of the testbench module, included ahead of the tests.

// cmp_d's access and its wait.
typedef struct {
  bit              waiting;    // the access has been denied and is not yet granted
  longint unsigned first_den;  // the cycle of its first denied presentation
  int unsigned     n_pres;     // presentations
  int unsigned     n_grant;    // accesses granted
  int unsigned     n_wait;     // accesses denied at their first presentation
  int unsigned     wait_max;   // the longest wait from a first denial to the grant
} cmp_wait_t;

// cmp_d's replay loop: cmp_d presents in cycle next_pres; then its replay fetches K times
// through cmp_if (the first fetch presented from lag cycles after the presentation on, each in
// every cycle until granted, the next from the cycle after a grant on); D cycles after the last
// grant cmp_d presents again. W (w_bound) bounds a fetch's wait with no busy cycle, and each
// busy cycle that the fetch meets lengthens it by busy_w cycles.
typedef struct {
  string           tag;             // the start of the messages, "L <lim> K <k> D <d>: "
  int unsigned     k;
  int unsigned     d;
  int unsigned     lag;
  int unsigned     w_bound;
  int unsigned     busy_w;
  string           hold_what;       // what cmp_d holds, in the messages (empty for the ITCM)
  string           busy_name;       // the name of the busy cycles in the messages
  int unsigned     g0[5];           // the ports' grants before the loop
  // The replay.
  longint unsigned next_pres;
  int unsigned     fetches_left;
  bit              fetch_on;        // the replay's fetches are due, the next from fetch_start on
  longint unsigned fetch_start;
  int unsigned     fetch_busy;      // busy cycles the current fetch met
  int unsigned     hold_denied;     // denied cycles of the current fetch while cmp_d holds
  int              fetch_holding;   // the holding in which the current fetch was met, -1 none
  bit              fetch_first;     // the current fetch is the first of that holding
  bit              fetch_failed;
  int              holding;         // cmp_d's holdings seen, numbered from 1
  int              first_fetch_of;  // the last holding whose first fetch has been met
  bit              held_before;     // cmp_d held in the cycle before
  int unsigned     fetch_wait_max;
  int unsigned     hold_max;
  int unsigned     cmp_if_gnts;
  int unsigned     place_gnts;      // fetches granted while cmp_d holds
  // The ITCM's fixed group in the ITCM's non-busy cycles.
  int unsigned     fixed_gnts;
  int unsigned     fixed_reqs;
  int unsigned     fixed_free_run;  // non-busy cycles lost in a row while the group takes part
  int unsigned     fixed_free_max;
} place_loop_t;

// Clears the longest runs that a test reports: each port's denied cycles, and the bound
// monitor's ctrl_d hold and ctrl_d denials.
function automatic void clear_run_maxima();
  for (int p = 0; p < 5; p++) max_deny_port[p] = 0;
  mon.max_deny_ctrl = 0;
  mon.max_free_deny_ctrl = 0;
  mon.held_max = 0;
endfunction

// The outcome of cycle c for cmp_d's access presented in it: 1 for a grant (the caller makes the
// next access), 0 for a denial (the access waits from its first denied presentation on).
function automatic bit cmp_wait_pres(inout cmp_wait_t cw, input longint unsigned c);
  cw.n_pres++;
  if (last_acc_cyc[3] != c) begin
    if (!cw.waiting) begin
      cw.waiting   = 1'b1;
      cw.first_den = c;
      cw.n_wait++;
    end
    return 1'b0;
  end
  if (cw.waiting) begin
    int unsigned w = 32'(c - cw.first_den);
    if (w > cw.wait_max) cw.wait_max = w;
  end
  cw.waiting = 1'b0;
  cw.n_grant++;
  return 1'b1;
endfunction

// cmp_d's bound in cycle c, also for an access that still waits: the waiting access (address
// addr) fails when more than bnd cycles have passed since its first denied presentation. The
// message starts with tag and names the bound's formula, and P where with_p is set. Returns 1
// for a failure.
function automatic bit cmp_wait_over(cmp_wait_t cw, longint unsigned c, int unsigned bnd,
                                     bit [31:0] addr, string tag, string formula, bit with_p,
                                     int unsigned p);
  string p_text = "";
  if (!cw.waiting || c - cw.first_den <= 64'(bnd)) return 1'b0;
  if (with_p) p_text = $sformatf(" (P %0d)", p);
  void'(tb_check(
      1'b0,
      {
        tag,
        $sformatf(
            {
              "cmp_d access %08h first denied in cycle %0d not granted by cycle %0d, ",
              "bound %s = %0d cycles%s"
            },
            addr,
            cw.first_den,
            c,
            formula,
            bnd,
            p_text
        )
      }
  ));
  return 1'b1;
endfunction

// The cycles from first to last in which bank b, or bank b2 where b2 is not negative, was busy
// with a write-back of a corrected word (E of the bounds).
function automatic int unsigned wb_cycles(int b, int b2, longint unsigned first,
                                          longint unsigned last);
  int unsigned e = 0;
  for (longint unsigned t = first; t <= last; t++) begin
    if (wb_busy[b].exists(t)) e++;
    else if (b2 >= 0) begin
      if (wb_busy[b2].exists(t)) e++;
    end
  end
  return e;
endfunction

// Every one of the run's accesses of cmp_d was granted within its cycles.
function automatic void check_cmp_granted(string tag, cmp_wait_t cw, int unsigned accesses,
                                          int unsigned cycles);
  void'(tb_check(
      cw.n_grant == accesses,
      {
        tag,
        $sformatf("%0d of %0d cmp_d accesses granted in %0d cycles", cw.n_grant, accesses, cycles)
      }
  ));
endfunction

// The summary of cmp_d's accesses for a test's closing message.
function automatic string cmp_wait_text(cmp_wait_t cw, int unsigned cycles, int unsigned bnd);
  return $sformatf(
      {
        "%0d cycles, %0d accesses in %0d presentations (%0d denied first), longest wait %0d ",
        "(bound %0d); "
      },
      cycles,
      cw.n_grant,
      cw.n_pres,
      cw.n_wait,
      cw.wait_max,
      bnd
  );
endfunction

// The streaming request of fixed port p to the ITCM: a byte write (a read-modify-write) of
// ctrl_d where rmw, a single-word read of ctrl_d otherwise, a full read of the others.
function automatic idscp_tcm_req_t place_itcm_req(int p, bit rmw);
  bit [31:0] a = pick_itcm();
  if (p == 0 && rmw) begin
    return mk_req(p, a, 1'b1, 8'(1 << $urandom_range(7)), {$urandom, $urandom}, AmoNone);
  end
  if (p == 0) return mk_req(p, a, 1'b0, a[2] ? 8'hF0 : 8'h0F, '0, AmoNone);
  return mk_req(p, a, 1'b0, 8'hFF, '0, AmoNone);
endfunction

// The streaming request of fixed port p to DTCM bank db (0 or 1): a byte store (a
// read-modify-write) where rmw, a single-word read otherwise.
function automatic idscp_tcm_req_t place_dtcm_req(int p, int unsigned db, bit rmw);
  bit [31:0] a = pick_dtcm(1'b0);
  a[2] = db[0];
  if (rmw) return mk_req(p, a, 1'b1, half_be(a, 1'b1), {$urandom, $urandom}, AmoNone);
  return mk_req(p, a, 1'b0, half_be(a, 1'b0), '0, AmoNone);
endfunction

// Keeps a request of each streaming fixed port waiting: to the ITCM where itcm[p], to DTCM bank
// dbank[p] where dtcm[p]; rmw: ctrl_d's requests are byte writes. Returns whether a streaming
// ITCM request takes part in the ITCM's arbitration in the coming cycle (a read-modify-write
// held back for a compute holder does not).
function automatic bit place_stream(bit itcm[3], bit dtcm[3], int unsigned dbank[3], bit rmw);
  bit part = 1'b0;
  for (int p = 0; p < 3; p++) begin
    bit p_rmw = (p == 0) && rmw;
    if (dir_q[p].size() == 0) begin
      if (dtcm[p]) dir_q[p].push_back(place_dtcm_req(p, dbank[p], p_rmw));
      else if (itcm[p]) dir_q[p].push_back(place_itcm_req(p, p_rmw));
    end
    if (itcm[p] && !model.arb.held(0, p, p_rmw)) part = 1'b1;
  end
  return part;
endfunction

// The replay loop's plusargs: L (+lim), K (+k), D (+d) and the number of cmp_d's accesses.
function automatic void place_args(output int unsigned lim, output int unsigned k,
                                   output int unsigned d, output int unsigned accesses);
  if (!$value$plusargs("lim=%d", lim)) lim = 4;
  if (!$value$plusargs("k=%d", k)) k = 1;
  if (!$value$plusargs("d=%d", d)) d = 3;
  if (!$value$plusargs("accesses=%d", accesses)) accesses = 6;
endfunction

// Writes the traffic windows, sets the starve limit L and the scrubber interval (0: off), waits
// for the settings to apply and clears the longest runs.
task automatic place_begin(int unsigned lim, int unsigned ivl);
  init_windows();
  scrub_exact = 1'b1;
  scrub_interval_next = 16'(ivl);
  scrub_en_next = (ivl != 0);
  starve_limit_next = 8'(lim);
  repeat (2) @(posedge clk);
  #2;
  clear_run_maxima();
endtask

// Withdraws the streams and lets the accepted requests complete; stop_scrub: then the scrubber
// stops and its last reads complete.
task automatic place_end(bit stop_scrub);
  for (int p = 0; p < 5; p++) dir_q[p].delete();
  drain();
  if (stop_scrub) begin
    scrub_en_next = 1'b0;
    repeat (4) @(posedge clk);
    drain();
  end
  scrub_exact = 1'b0;
endtask

// A replay loop whose first presentation is in the coming cycle.
function automatic place_loop_t place_loop_new(
    int unsigned lim, int unsigned k, int unsigned d, int unsigned lag, int unsigned w_bound,
    int unsigned busy_w, string hold_what, string busy_name);
  place_loop_t pl;
  pl.tag = $sformatf("L %0d K %0d D %0d: ", lim, k, d);
  pl.k = k;
  pl.d = d;
  pl.lag = lag;
  pl.w_bound = w_bound;
  pl.busy_w = busy_w;
  pl.hold_what = hold_what;
  pl.busy_name = busy_name;
  pl.g0 = grants;
  pl.next_pres = cyc;
  pl.fetches_left = 0;
  pl.fetch_on = 1'b0;
  pl.fetch_start = 0;
  pl.fetch_busy = 0;
  pl.hold_denied = 0;
  pl.fetch_holding = -1;
  pl.fetch_first = 1'b0;
  pl.fetch_failed = 1'b0;
  pl.holding = 0;
  pl.first_fetch_of = 0;
  pl.held_before = 1'b0;
  pl.fetch_wait_max = 0;
  pl.hold_max = 0;
  pl.cmp_if_gnts = 0;
  pl.place_gnts = 0;
  pl.fixed_gnts = 0;
  pl.fixed_reqs = 0;
  pl.fixed_free_run = 0;
  pl.fixed_free_max = 0;
  return pl;
endfunction

// A fetch of the replay is due in cycle c.
function automatic bit place_fetch_due(place_loop_t pl, longint unsigned c);
  return pl.fetch_on && c >= pl.fetch_start;
endfunction

// Drives cmp_d and cmp_if for cycle c: cmp_d's access acc in its presentation cycle (withdrawn in
// the others), a cmp_if fetch while one is due. d_holds: cmp_d holds the reservation it waits
// for at the start of cycle c. Returns whether cmp_d presents.
function automatic bit place_drive(inout place_loop_t pl, input longint unsigned c, bit d_holds,
                                   idscp_tcm_req_t acc);
  bit pres = (c == pl.next_pres) && !pl.fetch_on && pl.fetches_left == 0;
  if (d_holds && !pl.held_before) pl.holding++;
  pl.held_before = d_holds;
  dir_q[3].delete();
  if (pres) dir_q[3].push_back(acc);
  if (place_fetch_due(pl, c) && dir_q[4].size() == 0) begin
    dir_q[4].push_back(mk_req(4, pick_itcm(), 1'b0, 8'hFF, '0, AmoNone));
  end
  return pres;
endfunction

// cmp_d's bound in the replay loop, (L + 2 + E) P + R, in cycle c for its waiting access (address
// addr), with L lim, E e, P p and R r; the message gives P as p_shown. Returns 1 for a failure.
function automatic bit place_wait_over(place_loop_t pl, cmp_wait_t cw, longint unsigned c,
                                       bit [31:0] addr, int unsigned lim, int unsigned e,
                                       int unsigned p, int unsigned r, int unsigned p_shown);
  return
      cmp_wait_over(cw, c, (lim + 2 + e) * p + r, addr, pl.tag, "(L + 2 + E) P + R", 1'b1, p_shown);
endfunction

// cmp_d presented in cycle c: the replay's fetches follow.
function automatic void place_replay(inout place_loop_t pl, input longint unsigned c);
  pl.fetches_left = pl.k;
  pl.fetch_on = 1'b1;
  pl.fetch_start = c + 64'(pl.lag);
  pl.hold_denied = 0;
  pl.fetch_busy = 0;
  pl.fetch_holding = -1;
endfunction

// The outcome of cycle c for the replay's fetch (busy: a busy cycle for it; d_holds as for
// place_drive): the holding it meets first, its denied cycles while cmp_d holds (at most 2 plus
// its busy cycles, 3 plus them for a holding's first fetch, reported once a run) and its wait
// when granted (at most W). Returns whether it was granted.
function automatic bit place_fetch(inout place_loop_t pl, input longint unsigned c, bit d_holds,
                                   bit busy);
  bit gnt = last_acc_cyc[4] == c;
  if (busy) pl.fetch_busy++;
  if (d_holds && pl.fetch_holding < 0) begin
    pl.fetch_holding = pl.holding;
    pl.fetch_first = (pl.first_fetch_of != pl.holding);
    pl.first_fetch_of = pl.holding;
  end
  if (gnt) pl.cmp_if_gnts++;
  if (gnt && d_holds) pl.place_gnts++;
  if (!gnt && d_holds) begin
    pl.hold_denied++;
    if (pl.hold_denied > pl.hold_max) pl.hold_max = pl.hold_denied;
    if (pl.hold_denied > (pl.fetch_first ? 3 : 2) + pl.fetch_busy && !pl.fetch_failed) begin
      void'(tb_check(
          1'b0,
          {
            pl.tag,
            $sformatf(
                {
                  "cmp_if fetch presented in cycle %0d denied %0d cycles while cmp_d holds%s ",
                  "(holding %0d) by cycle %0d, bound %0d + %s (%s %0d)"
                },
                pl.fetch_start,
                pl.hold_denied,
                pl.hold_what,
                pl.holding,
                c,
                pl.fetch_first ? 3 : 2,
                pl.busy_name,
                pl.busy_name,
                pl.fetch_busy
            )
          }
      ));
      pl.fetch_failed = 1'b1;
    end
  end
  if (gnt) begin
    int unsigned w = 32'(c - pl.fetch_start);
    int unsigned w_max = pl.w_bound + pl.busy_w * pl.fetch_busy;
    if (w > pl.fetch_wait_max) pl.fetch_wait_max = w;
    void'(tb_check(
        w <= w_max,
        {
          pl.tag,
          $sformatf(
              "cmp_if fetch presented in cycle %0d granted in %0d, W %0d", pl.fetch_start, c, w_max
          )
        }
    ));
    pl.fetches_left--;
    pl.hold_denied = 0;
    pl.fetch_busy = 0;
    pl.fetch_holding = -1;
    pl.fetch_start = c + 1;
    if (pl.fetches_left == 0) begin
      pl.fetch_on  = 1'b0;
      pl.next_pres = c + 64'(pl.d);
    end
  end
  return gnt;
endfunction

// The ITCM's fixed group in cycle c, counted in the non-busy cycles only (busy: the ITCM is or
// may be busy): granted where a port of stream was, else a cycle lost while the group takes part
// (part, as place_stream returned for the cycle).
function automatic void place_fixed(inout place_loop_t pl, input longint unsigned c, bit busy,
                                    bit stream[3], bit part);
  bit gnt = 1'b0;
  if (busy) return;
  for (int p = 0; p < 3; p++) if (stream[p] && last_acc_cyc[p] == c) gnt = 1'b1;
  pl.fixed_reqs++;
  if (gnt) begin
    pl.fixed_gnts++;
    pl.fixed_free_run = 0;
  end else if (!part) begin
    pl.fixed_free_run = 0;
  end else begin
    pl.fixed_free_run++;
    if (pl.fixed_free_run > pl.fixed_free_max) pl.fixed_free_max = pl.fixed_free_run;
  end
endfunction

// Ends a run of test (a name) as place_end does, then checks it: every access of cmp_d granted
// within the run's cycles; the scenario met cmp_d's presentations with the fixed requests, made
// cmp_d the holder (checked where in_dtcm: a DTCM bank's) and granted cmp_if in cmp_d's place.
task automatic place_finish(string test, place_loop_t pl, cmp_wait_t cw, int unsigned accesses,
                            int unsigned cycles, bit stop_scrub, bit in_dtcm);
  place_end(stop_scrub);
  check_cmp_granted(pl.tag, cw, accesses, cycles);
  void'(tb_check(cw.n_wait > 0, {test, ": no cmp_d access was ever denied"}));
  if (in_dtcm) begin
    void'(tb_check(pl.holding > 0, {test, ": cmp_d never held a DTCM bank's reservation"}));
  end
  void'(tb_check(pl.place_gnts > 0, {test, ": no cmp_if fetch granted in cmp_d's place"}));
endtask

// No compute holding of bank b (named where) timed out since the count t0.
function automatic void place_check_timeouts(place_loop_t pl, int b, int unsigned t0, string where);
  void'(tb_check(
      model.arb.timeouts[b] == t0,
      {
        pl.tag, $sformatf("%0d compute holdings of %s timed out", model.arb.timeouts[b] - t0, where)
      }
  ));
endfunction

// The bound monitor checked each denied access of cmp_d in its bank mb (since the count
// checked0) with the measured P, where P (p_bound) is within the time-out and no access
// failed its bound.
function automatic void place_check_monitor(string test, int mb, int unsigned checked0,
                                            cmp_wait_t cw, int unsigned p_bound, bit failed);
  if (p_bound > tcm_arb_model::RsvTimeout || failed) return;
  void'(tb_check(
      mon.w_checked[mb][0] - checked0 >= cw.n_wait,
      $sformatf(
          "%s: the bound monitor checked %0d of %0d cmp_d waits",
          test,
          mon.w_checked[mb][0] - checked0,
          cw.n_wait)
  ));
endfunction

// The ITCM's fixed group (named group) lost at most two non-busy cycles in a row, and so was
// granted in at least a third of them.
function automatic void place_check_fixed(place_loop_t pl, string group);
  void'(tb_check(
      pl.fixed_free_max <= 2,
      {
        pl.tag, $sformatf("%s lost %0d non-busy cycles in a row", group, pl.fixed_free_max)
      }
  ));
  void'(tb_check(
      3 * pl.fixed_gnts >= pl.fixed_reqs,
      {
        pl.tag,
        $sformatf("%s granted in %0d of %0d non-busy cycles", group, pl.fixed_gnts, pl.fixed_reqs)
      }
  ));
endfunction

// The summary of the replay's fetches for a test's closing message.
function automatic string place_fetch_text(place_loop_t pl);
  return $sformatf(
      "longest fetch wait %0d (W %0d), most denied in a holding %0d",
      pl.fetch_wait_max,
      pl.w_bound,
      pl.hold_max
  );
endfunction

// The summary of the ITCM's fixed group and the fixed ports for a test's closing message.
function automatic string place_fixed_text(place_loop_t pl);
  return $sformatf(
      {
        "granted in %0d of %0d non-busy cycles, %0d lost in a row; ctrl_d held %0d, denied %0d ",
        "(%0d free) in a row; grants ctrl_d %0d ctrl_if %0d sub %0d"
      },
      pl.fixed_gnts,
      pl.fixed_reqs,
      pl.fixed_free_max,
      mon.held_max,
      mon.max_deny_ctrl,
      mon.max_free_deny_ctrl,
      grants[0] - pl.g0[0],
      grants[1] - pl.g0[1],
      grants[2] - pl.g0[2]
  );
endfunction
