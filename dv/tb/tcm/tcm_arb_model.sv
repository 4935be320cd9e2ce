// Reference model of the arbitration of the TCM subsystem's banks, written from the TCM
// subsystem page ("Arbitration", "8-byte compute accesses", "Background scrubber"): per bank the
// fixed group in priority order, a starvation count per compute requester, the reservation
// (candidates, round-robin handover after the last holder, release on the holder's grant, on
// TcmRsvTimeout cycles in a row without a request of a compute holder, or on the scrubber's
// withdrawal), the grant in a compute holder's place (ITCM: for the ITCM's compute holder, and
// for cmp_d holding a DTCM bank's reservation in the cycle before), the fixed group's two owed
// turns (holder turn and place turn), the read-modify-write hold of fixed partial writes and
// AMOs while a compute requester holds, the ITCM compute round-robin, the scrubber's request
// timer and bounded wait, and the two-bank rule of a compute 8-byte block access.
// winner() and pair_winners() give a cycle's expected grants from the model's registers and the
// cycle's requests; update() then advances one bank's registers with the grant the design made,
// so that the model follows the design through cycles whose outcome it cannot know (a bank that
// may be busy), while every cycle whose outcome it knows is checked; end_cycle(), after the
// updates of all banks, moves the registers that one bank reads from another.
// Banks: 0 ITCM, 1 DTCM bank 0, 2 DTCM bank 1.
class tcm_arb_model;

  // Port indices (idscp_tcm_pkg) and the index of a scrubber grant.
  localparam int PCtrlD = 0;
  localparam int PCtrlIf = 1;
  localparam int PSub = 2;
  localparam int PCmpD = 3;
  localparam int PCmpIf = 4;
  localparam int PScrub = 5;
  // Reservation requesters, in their round-robin order: the compute requesters, then the
  // scrubber (a DTCM bank has no cmp_if).
  localparam int RNone = -1;
  localparam int RCmpD = 0;
  localparam int RCmpIf = 1;
  localparam int RScrub = 2;
  // Constants of the specification: the scrubber's wait bound, the reservation's time-out and
  // the saturation of a starvation count.
  localparam int unsigned ScrubMaxWait = 16;
  localparam int unsigned RsvTimeout = 64;
  localparam int unsigned CountMax = 255;

  // Registers of each bank.
  int unsigned count[3][2];  // starvation count of cmp_d (0) and cmp_if (1)
  int holder[3];  // holder of the reservation (RNone, RCmpD, RCmpIf, RScrub)
  int last_holder[3];  // round-robin position: the last requester given the reservation
  int unsigned idle[3];  // cycles in a row in which a compute holder did not request
  bit holder_turn[3];  // the fixed group is owed the holder turn
  bit holder_turn_x[3];  // it may have been forfeited in a cycle whose busy state was unsure
  bit place_turn[3];  // the fixed group is owed the place turn (ITCM only)
  // cmp_d held a DTCM bank's reservation in the cycle before (a register of that bank, read by
  // the ITCM); dtcm_held_now collects the DTCM banks' holders of the current cycle for it.
  bit dtcm_held_q;
  bit dtcm_held_now[2];
  int rr_last;  // ITCM compute group: last granted compute port
  // The scrubber of each bank: the cycles left until its next request after a grant, and the
  // denied cycles of its current request.
  int unsigned scrub_timer[3];
  int unsigned scrub_wait[3];
  // Statistics for the tests' reports: reservations given per requester, compute time-outs.
  int unsigned holdings[3][3];
  int unsigned timeouts[3];

  function new();
    reset();
    foreach (holdings[b, r]) holdings[b][r] = 0;
    foreach (timeouts[b]) timeouts[b] = 0;
  endfunction

  function void reset();
    foreach (count[b, r]) count[b][r] = 0;
    for (int b = 0; b < 3; b++) begin
      holder[b] = RNone;
      // No holder yet: the round-robin search starts at its first requester, cmp_d.
      last_holder[b] = RScrub;
      idle[b] = 0;
      holder_turn[b] = 1'b0;
      holder_turn_x[b] = 1'b0;
      place_turn[b] = 1'b0;
      scrub_timer[b] = 0;
      scrub_wait[b] = 0;
    end
    dtcm_held_q = 1'b0;
    dtcm_held_now = '{1'b0, 1'b0};
    rr_last = PCmpIf;  // the round-robin arbiter grants index 0 (cmp_d) first after reset
  endfunction

  // The limit L: starve_limit, where 0 counts as 1.
  static function int unsigned limit_of(bit [7:0] starve_limit);
    return (starve_limit == 0) ? 1 : 32'(starve_limit);
  endfunction

  function bit holds_cmp(int b);
    return holder[b] == RCmpD || holder[b] == RCmpIf;
  endfunction

  // The grant index of a reservation requester.
  static function int holder_port(int h);
    case (h)
      RCmpD:   return PCmpD;
      RCmpIf:  return PCmpIf;
      RScrub:  return PScrub;
      default: return -1;
    endcase
  endfunction

  // A fixed request that the read-modify-write hold keeps back in this cycle: a partial write
  // or AMO (rmw: it would make the bank busy two cycles later) of ctrl_d or sub while a compute
  // requester holds the bank's reservation. ctrl_if only fetches.
  function bit held(int b, int port, bit rmw);
    return (port == PCtrlD || port == PSub) && rmw && holds_cmp(b);
  endfunction

  // The fixed request that wins the fixed group (ctrl_d, ctrl_if, sub in that order), leaving
  // out held requests; -1 when there is none.
  function int fixed_first(int b, bit req[5], bit rmw[5]);
    int order[3] = '{PCtrlD, PCtrlIf, PSub};
    foreach (order[i]) begin
      if (req[order[i]] && !held(b, order[i], rmw[order[i]])) return order[i];
    end
    return -1;
  endfunction

  function bit holder_requests(int b, bit req[5], bit sreq);
    case (holder[b])
      RCmpD:   return req[PCmpD];
      RCmpIf:  return req[PCmpIf];
      RScrub:  return sreq;
      default: return 1'b0;
    endcase
  endfunction

  // Whether compute port p of bank b is in a compute holder's place in this cycle (the ITCM
  // only: a DTCM bank has one compute requester): the ITCM's other compute requester holds the
  // ITCM's reservation, or, for cmp_if, cmp_d held a DTCM bank's reservation in the cycle
  // before; never while the ITCM's scrubber holds.
  function bit in_place(int b, int p);
    if (b != 0 || holder[b] == RScrub) return 1'b0;
    if (p == PCmpIf) return holder[b] == RCmpD || dtcm_held_q;
    if (p == PCmpD) return holder[b] == RCmpIf;
    return 1'b0;
  endfunction

  // The requester granted in a compute holder's place if no turn stands against it: a compute
  // port in that place that requests, in a cycle in which the ITCM's compute holder does not
  // request; -1 otherwise. At most one such port requests: cmp_d is in the place only of cmp_if
  // as the ITCM's holder, and then cmp_if, in the place too, is the holder.
  function int place_port(int b, bit req[5]);
    if (b != 0 || (holds_cmp(b) && holder_requests(b, req, 1'b0))) return -1;
    if (req[PCmpIf] && in_place(b, PCmpIf)) return PCmpIf;
    if (req[PCmpD] && in_place(b, PCmpD)) return PCmpD;
    return -1;
  endfunction

  // The registered term "compute first" of a DTCM bank: cmp_d holds and the holder turn (the
  // bank's only turn) is not owed; and the pair order, the AND of both banks' terms.
  function bit cmp_first(int b);
    return holder[b] == RCmpD && !holder_turn[b];
  endfunction

  function bit pair_first();
    return cmp_first(1) && cmp_first(2);
  endfunction

  // Expected grant of one bank in a cycle without a block access: req are the ports requesting
  // the bank, rmw which of them are read-modify-writes, sreq the scrubber's request, busy a
  // pending write or the fill using the RAM. Returns a port, PScrub or -1.
  function int winner(int b, bit req[5], bit rmw[5], bit sreq, bit busy);
    int fixed = fixed_first(b, req, rmw);
    int place = place_port(b, req);
    bit holder_req = holder[b] != RNone && holder_requests(b, req, sreq);
    if (busy) return -1;
    // 1. The holder, if it requests, unless the holder turn is owed and a fixed request is
    // present.
    if (holder_req && !(holder_turn[b] && fixed >= 0)) return holder_port(holder[b]);
    // 2. In a compute holder's place, before the fixed group and the rest of the compute
    // group, unless a turn (either) is owed and a fixed request is present.
    if (place >= 0 && !((holder_turn[b] || place_turn[b]) && fixed >= 0)) return place;
    // 3. The fixed group.
    if (fixed >= 0) return fixed;
    // 4. The compute group, round-robin in the ITCM.
    if (req[PCmpD] && req[PCmpIf]) return (rr_last == PCmpD) ? PCmpIf : PCmpD;
    if (req[PCmpD]) return PCmpD;
    if (req[PCmpIf]) return PCmpIf;
    // 5. The scrubber.
    if (sreq) return PScrub;
    return -1;
  endfunction

  // Expected grants of both DTCM banks in a cycle in which cmp_d presents a block access
  // (specification "8-byte compute accesses"); returns whether the block access is granted.
  // win[k] is the grant of DTCM bank k (model bank k + 1).
  function bit pair_winners(bit req1[5], bit rmw1[5], bit sreq1, bit busy1, bit req2[5],
                            bit rmw2[5], bit sreq2, bit busy2, output int win[2]);
    int fixed[2];
    bit sreq[2] = '{sreq1, sreq2};
    bit busy[2] = '{busy1, busy2};
    bit first = pair_first();
    bit gnt;
    fixed[0] = fixed_first(1, req1, rmw1);
    fixed[1] = fixed_first(2, req2, rmw2);
    gnt = !busy1 && !busy2 && holder[1] != RScrub && holder[2] != RScrub &&
        (first || (fixed[0] < 0 && fixed[1] < 0));
    for (int k = 0; k < 2; k++) begin
      int b = k + 1;
      // The scrubber as holder, unless the holder turn is owed and a fixed request is present.
      bit scrub_first = holder[b] == RScrub && sreq[k] && !(holder_turn[b] && fixed[k] >= 0);
      if (gnt) win[k] = PCmpD;
      else if (busy[k]) win[k] = -1;
      else if (first) win[k] = -1;  // the fixed group is held back for the block access
      else if (scrub_first) win[k] = PScrub;
      else win[k] = fixed[k];  // the block access beats no fixed request; no scrubber grant
    end
    return gnt;
  endfunction

  // Advances the registers of bank b at the end of a cycle. req, rmw, sreq: the cycle's
  // requests; granted: the grant made (port, PScrub or -1); pair: the compute request is a
  // block access; busy: 0 free, 1 busy, 2 unsure; starve_limit, scrub_en, scrub_interval: the
  // configuration presented in the cycle (the registers decided at the end of the cycle use it).
  function void update(int b, bit req[5], bit rmw[5], bit sreq, int granted, bit pair, int busy,
                       bit [7:0] starve_limit, bit scrub_en, bit [15:0] scrub_interval);
    int fixed = fixed_first(b, req, rmw);
    bit cmp_req = req[PCmpD] || req[PCmpIf];
    bit fixed_gnt = granted == PCtrlD || granted == PCtrlIf || granted == PSub;
    bit other_gnt = granted == PCmpD || granted == PCmpIf || granted == PScrub;
    // A grant of the holder (decided from the holder before this cycle's update); in the ITCM a
    // compute grant over a fixed request that is not the holder's is one in a compute holder's
    // place.
    bit holder_gnt = holder[b] != RNone && granted == holder_port(holder[b]);
    bit place_gnt = b == 0 && (granted == PCmpD || granted == PCmpIf) && !holder_gnt;
    bit free;
    bit scrub_cand;
    int unsigned lim = limit_of(starve_limit);
    int unsigned ivl = (scrub_interval == 0) ? 1 : 32'(scrub_interval);
    int order[$];
    if (b != 0) dtcm_held_now[b-1] = holder[b] == RCmpD;
    if (granted >= 0) busy = 0;
    // The turns: the holder turn owed by a grant of the holder that beats a fixed request, the
    // place turn by a grant in the holder's place that beats one; both paid by a fixed grant in
    // a cycle where a compute or scrubber request competes; the holder turn forfeited by a bank
    // that a block access requests while it is free and has no fixed request.
    if (place_gnt && fixed >= 0) begin
      place_turn[b] = 1'b1;
    end else if (other_gnt && fixed >= 0) begin
      holder_turn[b]   = 1'b1;
      holder_turn_x[b] = 1'b0;
    end else if (fixed_gnt && (cmp_req || sreq)) begin
      holder_turn[b]   = 1'b0;
      holder_turn_x[b] = 1'b0;
      place_turn[b]    = 1'b0;
    end else if (pair && fixed < 0 && busy == 0) begin
      holder_turn[b]   = 1'b0;
      holder_turn_x[b] = 1'b0;
    end else if (pair && fixed < 0 && busy == 2 && holder_turn[b]) begin
      holder_turn_x[b] = 1'b1;
    end
    // Starvation counts: a denied request counts, a grant clears, no request holds.
    for (int r = 0; r < 2; r++) begin
      int p = (r == 0) ? PCmpD : PCmpIf;
      if (granted == p) count[b][r] = 0;
      else if (req[p] && count[b][r] < CountMax) count[b][r]++;
    end
    if (b == 0 && (granted == PCmpD || granted == PCmpIf)) rr_last = granted;
    // The scrubber's bounded wait: denied cycles of its current request. Its read is urgent in
    // a cycle after ScrubMaxWait denied ones (a register), and it is a candidate for the
    // reservation at the end of an urgent cycle in which it was not granted.
    scrub_cand = sreq && granted != PScrub && scrub_wait[b] >= ScrubMaxWait;
    if (sreq && granted != PScrub) begin
      if (scrub_wait[b] < ScrubMaxWait) scrub_wait[b]++;
    end else begin
      scrub_wait[b] = 0;
    end
    // The reservation: released by the holder's grant, a compute holder's time-out (its count
    // cleared) or the scrubber's withdrawal; a free reservation goes to the first candidate of
    // the next cycle after the last holder in round-robin order. A grant in the holder's place
    // neither releases it nor resets the holder's time-out (the holder did not request).
    free = (holder[b] == RNone);
    if (holder_gnt) begin
      free = 1'b1;
    end else if (holds_cmp(b)) begin
      if (holder_requests(b, req, sreq)) idle[b] = 0;
      else idle[b]++;
      if (idle[b] >= RsvTimeout) begin
        count[b][holder[b]] = 0;
        timeouts[b]++;
        free = 1'b1;
      end
    end else if (holder[b] == RScrub && !sreq) begin
      free = 1'b1;
    end
    if (free) begin
      holder[b] = RNone;
      idle[b]   = 0;
      if (b == 0) order = '{RCmpD, RCmpIf, RScrub};
      else order = '{RCmpD, RScrub};
      for (int i = 1; i <= order.size(); i++) begin
        int pos = 0;
        int r;
        foreach (order[k]) if (order[k] == last_holder[b]) pos = k;
        r = order[(pos+i)%order.size()];
        if ((r == RScrub) ? scrub_cand : (count[b][r] >= lim)) begin
          holder[b] = r;
          last_holder[b] = r;
          holdings[b][r]++;
          break;
        end
      end
    end
    // The scrubber's timer: the next request scrub_interval cycles after a grant (0 acts as 1);
    // cleared while scrub_en is clear, so that the first request after it rises comes at once.
    if (!scrub_en) scrub_timer[b] = 0;
    else if (sreq && granted == PScrub) scrub_timer[b] = ivl - 1;
    else if (scrub_timer[b] > 0) scrub_timer[b]--;
  endfunction

  // The end of a cycle, after update() of every bank: the ITCM's view of the DTCM banks'
  // reservations moves on.
  function void end_cycle();
    dtcm_held_q = dtcm_held_now[0] || dtcm_held_now[1];
  endfunction

  // The scrubber's request in a cycle with this scrub_en (the enable is a register of system
  // control): none while it is clear, at once after it rises, then as the timer allows.
  function bit scrub_request(int b, bit scrub_en);
    return scrub_en && scrub_timer[b] == 0;
  endfunction

endclass
