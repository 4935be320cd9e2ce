// Register-bus requester driver, standing in for the peripheral crossbar's slot in front of one
// register target (the architecture page, "Register bus"). At most one request is presented
// per cycle and held with its payload until the target takes it, or withdrawn by reset();
// while no request is valid the payload is random. Random idle cycles come before a request
// (idle_pct), unless the access names its cycle (not_before). With interleave the next request
// is picked at random among the requesters that have one waiting, in order per requester.
// Answers come in order, one or more cycles after acceptance: each is checked against the
// expectation the environment gave the access (err, read data outside the don't-care bits,
// the latency window); a response with no access outstanding fails, and so does an access
// still unanswered at the end of its window.
//
// Calls from the environment's cycle engine, once per cycle each: drive() after the clock
// edge that starts the cycle (the answer of the cycle, then the request of the cycle), and
// handshake() after the target's inputs have settled and before the edge that ends the cycle
// (the access that edge accepts, or null; the environment then gives it its expected answer).
class idscp_reg_driver extends idscp_dv_driver #(idscp_reg_txn);

  typedef enum int {
    PlaceFree,  // no placement: presented after the idle cycles
    PlaceNow,   // presented in this cycle
    PlaceWait   // not yet
  } place_e;

  // Latency window not yet known (the model names the answer cycle later): no answer allowed.
  localparam int unsigned LatUnknown = 32'hFFFF_FFFF;

  virtual idscp_reg_if vif;
  idscp_dv_scoreboard sb;
  bit [31:0] base;  // the request's address is base | off
  // Options
  int unsigned idle_pct = 20;
  bit interleave = 1'b0;
  bit always_ready = 1'b0;  // req_ready must be high for every request
  int unsigned max_outstanding = 0;  // accepted, unanswered accesses allowed (0: any)
  int unsigned lat_min = 1;  // latency window given to every accepted access
  int unsigned lat_max = 1;
  // State
  idscp_reg_txn waitq[$];
  idscp_reg_txn cur;  // presented in this cycle
  idscp_reg_txn outq[$];  // accepted, unanswered, oldest first
  // Counters
  int unsigned n_acc = 0;
  int unsigned n_answered = 0;
  int unsigned n_err = 0;  // answers expected with err
  int unsigned n_held = 0;  // cycles a presented request waited for req_ready
  int unsigned n_withdrawn = 0;

  function new(string name, virtual idscp_reg_if vif, idscp_dv_scoreboard sb, bit [31:0] base);
    super.new(name);
    this.vif  = vif;
    this.sb   = sb;
    this.base = base;
  endfunction

  function void add(idscp_reg_txn t);
    waitq.push_back(t);
  endfunction

  function bit idle();
    return (waitq.size() == 0) && (cur == null) && (outq.size() == 0);
  endfunction

  // The oldest accepted access not yet answered, or null.
  function idscp_reg_txn oldest();
    return (outq.size() != 0) ? outq[0] : null;
  endfunction

  function bit [31:0] addr_of(idscp_reg_txn t);
    return base | 32'(t.off);
  endfunction

  // Requesters: the control core, each compute hart, and each other source kind.
  function int unsigned requester(idscp_reg_txn t);
    return (t.kind == idscp_pkg::SrcHart) ? 8 + int'(t.hart) : int'(t.kind);
  endfunction

  // When the access t may be presented in cycle cyc.
  virtual function place_e placement(idscp_reg_txn t, longint unsigned cyc);
    if (t.not_before == 0) return PlaceFree;
    return (t.not_before <= cyc) ? PlaceNow : PlaceWait;
  endfunction

  // The last cycle in which the answer of t may come.
  virtual function int unsigned deadline(idscp_reg_txn t);
    return t.lat_max;
  endfunction

  function void check_latency(idscp_reg_txn t, longint unsigned cyc);
    int unsigned lat = int'(cyc - t.acc_cycle);
    if (t.lat_min == LatUnknown) begin
      void'(sb.check(
          1'b0,
          $sformatf(
              "cycle %0d: %s answered after %0d cycles, before its answer was due",
              cyc,
              t.convert2string(),
              lat)
      ));
    end else if (t.lat_min == t.lat_max) begin
      void'(sb.check(
          lat == t.lat_min,
          $sformatf(
              "cycle %0d: %s answered after %0d cycles, expected %0d",
              cyc,
              t.convert2string(),
              lat,
              t.lat_min)
      ));
    end else begin
      void'(sb.check(
          lat >= t.lat_min && lat <= t.lat_max,
          $sformatf(
              "cycle %0d: %s answered after %0d cycles, expected %0d to %0d",
              cyc,
              t.convert2string(),
              lat,
              t.lat_min,
              t.lat_max)
      ));
    end
  endfunction

  // err and the read data outside the don't-care bits against the expectation.
  function void check_data(idscp_reg_txn t, longint unsigned cyc);
    if (!sb.check(
            t.exp_valid,
            $sformatf(
                "cycle %0d: %s answered with no expected answer", cyc, t.convert2string())
        )) begin
      return;
    end
    void'(sb.check(
        t.err === t.exp_err,
        $sformatf(
            "cycle %0d: %s: err %0b, expected %0b", cyc, t.convert2string(), t.err, t.exp_err)
    ));
    void'(sb.check(
        ((t.rdata ^ t.exp_rdata) & ~t.exp_dc) == 0,
        $sformatf(
            "cycle %0d: %s: rdata %08h, expected %08h (don't care %08h)",
            cyc,
            t.convert2string(),
            t.rdata,
            t.exp_rdata,
            t.exp_dc)
    ));
  endfunction

  // The checks of one answer, with t.err and t.rdata as observed.
  virtual function void check_answer(idscp_reg_txn t, longint unsigned cyc);
    check_latency(t, cyc);
    check_data(t, cyc);
  endfunction

  // The response of cycle cyc: the answer of the oldest outstanding access, or none.
  function void collect(longint unsigned cyc);
    if (vif.rsp_valid === 1'b1) begin
      idscp_reg_txn t;
      if (!sb.check(outq.size() != 0, $sformatf("cycle %0d: response without request", cyc))) begin
        return;
      end
      t           = outq.pop_front();
      t.rsp_cycle = cyc;
      t.err       = vif.rsp.err;
      t.rdata     = vif.rsp.rdata;
      check_answer(t, cyc);
      idscp_dv_report::debug(name, $sformatf(
                             "cycle %0d: %s err %0b rdata %08h after %0d cycles",
                             cyc,
                             t.convert2string(),
                             t.err,
                             t.rdata,
                             cyc - t.acc_cycle
                             ));
      if (t.exp_err) n_err++;
      n_answered++;
      t.done = 1'b1;
    end else begin
      void'(sb.check(vif.rsp_valid === 1'b0, $sformatf("cycle %0d: rsp_valid unknown", cyc)));
      if (outq.size() != 0 && cyc - outq[0].acc_cycle >= longint'(deadline(outq[0]))) begin
        void'(sb.check(
            1'b0,
            $sformatf(
                "cycle %0d: %s not answered within %0d cycles",
                cyc,
                outq[0].convert2string(),
                deadline(
                    outq[0]
                ))
        ));
        outq[0].done = 1'b1;
        void'(outq.pop_front());
      end
    end
  endfunction

  // The next request for cycle cyc, or null.
  function idscp_reg_txn pick(longint unsigned cyc);
    int           cand       [$];
    int           now_i = -1;
    bit           seen       [int unsigned];
    idscp_reg_txn t;
    if (waitq.size() == 0) return null;
    if (!interleave) begin
      case (placement(
          waitq[0], cyc
      ))
        PlaceNow:  return waitq.pop_front();
        PlaceWait: return null;
        default:   return ($urandom_range(99) >= idle_pct) ? waitq.pop_front() : null;
      endcase
    end
    // The first waiting access of each requester
    foreach (waitq[i]) begin
      int unsigned r = requester(waitq[i]);
      place_e      p;
      if (seen.exists(r)) continue;
      seen[r] = 1'b1;
      p = placement(waitq[i], cyc);
      if (p == PlaceNow) begin
        now_i = i;
        break;
      end
      if (p == PlaceFree) cand.push_back(i);
    end
    if (now_i < 0) begin
      if (cand.size() == 0 || $urandom_range(99) < idle_pct) return null;
      now_i = cand[$urandom_range(cand.size()-1)];
    end
    t = waitq[now_i];
    waitq.delete(now_i);
    return t;
  endfunction

  function void present(longint unsigned cyc);
    if (cur != null) n_held++;
    else cur = pick(cyc);
    vif.req_valid = (cur != null);
    if (cur != null) begin
      vif.req = '{
          addr: addr_of(cur),
          we: cur.we,
          be: cur.be,
          wdata: cur.wdata,
          src: '{kind: cur.kind, hart: cur.hart}
      };
    end else begin
      vif.req = '{
          addr: $urandom,
          we: 1'($urandom),
          be: 4'($urandom),
          wdata: $urandom,
          src: '{kind: idscp_pkg::SrcCtrl, hart: 2'($urandom)}
      };
    end
  endfunction

  // After the clock edge that starts cycle cyc.
  virtual function void drive(longint unsigned cyc);
    collect(cyc);
    present(cyc);
  endfunction

  // Before the clock edge that ends cycle cyc: the access that edge accepts, or null.
  virtual function idscp_reg_txn handshake(longint unsigned cyc);
    idscp_reg_txn t = cur;
    if (t == null) return null;
    if (always_ready) begin
      void'(sb.check(vif.req_ready === 1'b1, $sformatf("cycle %0d: req_ready low", cyc)));
    end else if (vif.req_ready !== 1'b1) begin
      return null;
    end
    if (max_outstanding != 0) begin
      void'(sb.check(
          outq.size() < max_outstanding,
          $sformatf(
              "cycle %0d: %s accepted while %0d accesses are unanswered",
              cyc,
              t.convert2string(),
              outq.size())
      ));
    end
    t.acc_cycle = cyc;
    t.lat_min   = lat_min;
    t.lat_max   = lat_max;
    outq.push_back(t);
    cur = null;
    n_acc++;
    return t;
  endfunction

  // The oldest access whose answer cycle is not yet known is answered in cycle cyc + 1, with
  // err and rdata; returns it, or null when no such access is outstanding.
  function idscp_reg_txn answer_next(longint unsigned cyc, bit err, bit [31:0] rdata);
    foreach (outq[i]) begin
      if (outq[i].lat_min != LatUnknown) continue;
      outq[i].lat_min = int'(cyc + 1 - outq[i].acc_cycle);
      outq[i].lat_max = outq[i].lat_min;
      outq[i].expect_answer(err, rdata);
      return outq[i];
    end
    return null;
  endfunction

  // Reset of the target: the outstanding answers are dropped and the presented request is
  // withdrawn.
  virtual function void reset();
    foreach (outq[i]) outq[i].done = 1'b1;
    outq.delete();
    if (cur != null) begin
      cur.done      = 1'b1;
      cur.withdrawn = 1'b1;
      cur           = null;
      n_withdrawn++;
    end
    vif.req_valid = 1'b0;
  endfunction

endclass
