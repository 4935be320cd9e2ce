// Reference model of the context transfer queue, written from its specification
// (doc/units/ctq.rst and the register table "Context transfer queue (0x2000)"). It is stepped
// once per cycle with the inputs of that cycle (register request, source-reader acceptance and
// response, the harts' debug responses, hart resets, injection) and keeps the architectural
// state as registers: every access and event of a cycle reads the state at its start and the
// updates take effect at its end. It predicts the response of every register access, the
// hand-over interrupt of every hart in every cycle, the register loaders' debug requests in
// every cycle, the source reader's addresses and the pushes of its responses, injection
// completion and the voter event an injection causes. Where the page leaves a transition cycle
// open (BUSY falling, HELD of a hart whose last request is completing after an abort), the
// affected status bits are don't-care in that cycle only.
class ctq_model extends idscp_dv_scoreboard;

  typedef enum int {
    LdIdle,
    LdHalt,
    LdWrite,
    LdResume,
    LdHeld,
    LdCancel,
    LdRelease
  } ld_state_e;

  // Inputs of one cycle, sampled after they settled.
  typedef struct {
    bit                        reg_valid;
    idscp_pkg::idscp_reg_req_t reg_req;
    bit                        src_acc;
    bit [31:0]                 src_addr;
    bit                        src_rsp_valid;
    idscp_pkg::idscp_tcm_rsp_t src_rsp;
    bit                        halted[4];
    bit                        reg_ack[4];
    bit                        hart_rst[4];
    idscp_pkg::idscp_err_inj_t inj;
  } cyc_in_t;

  // Expected response of one register access and its don't-care bits.
  typedef struct {
    bit        err;
    bit [31:0] rdata;
    bit [31:0] dc;
  } rsp_t;

  localparam bit [31:0] CfgMask = 32'h0007_3F0F;
  localparam int unsigned MaxWords = 32;

  int unsigned nh;
  int unsigned ne;
  bit [3:0] present;
  longint unsigned cycle = 0;

  // Registers
  bit [31:0] cfg_q;
  bit [31:0] src_addr_q;
  bit busy;
  bit busy_dc;
  bit [3:0] dest;
  int unsigned count;
  bit bcast;
  bit load;
  bit srcm;
  int unsigned pushed;
  int unsigned cons[4];
  int unsigned scons;
  bit [31:0] qdata[16];
  bit [3:0] qmask[16];
  int unsigned wr;
  int unsigned fr;
  int unsigned level;
  int unsigned rdp[4];
  int unsigned sp;
  bit [3:0] pending;
  bit [3:0] fired;
  bit [3:0] aborted;
  bit [3:0] popped;
  bit vote_err;
  longint unsigned vote_dc_until = 0;
  bit src_err;
  bit [3:0] held;
  bit [3:0] held_dc;
  bit [3:0] held_set;
  bit prev_rst[4];
  // Source reader
  bit rdr_on;
  int unsigned issued;
  bit [31:0] fl_addr[$];  // reads in flight (accepted, response next cycle)
  bit fl_live[$];
  // Register loaders: state and the request registers presented to the hart.
  ld_state_e ld[4];
  bit lreq[4];
  bit [5:0] laddr[4];
  bit [31:0] lwdata[4];
  int unsigned lacks[4];
  bit lpend[4];  // abort seen while a request was in flight
  bit lstart[4];  // a new load waits for a release to complete
  bit inj_done_due = 1'b0;  // inj_done expected in the next cycle
  bit inj_block = 1'b0;  // no injection until inj_i.arm was low for a cycle
  // Expectations of the current cycle (set by step) and for the voter event.
  bit exp_inj_done;
  bit exp_vote_event;
  // Statistics
  int unsigned n_push = 0;
  int unsigned n_pop = 0;
  int unsigned n_pop_err = 0;
  int unsigned n_abort = 0;
  int unsigned n_start = 0;
  int unsigned n_done = 0;
  int unsigned n_ld_words = 0;
  int unsigned n_held = 0;
  int unsigned n_src_fail = 0;
  int unsigned n_inj = 0;
  int unsigned n_acc_err = 0;

  function new(string name, int unsigned nh, int unsigned ne);
    super.new(name);
    this.nh = nh;
    this.ne = ne;
    present = 4'((1 << nh) - 1);
    reset();
  endfunction

  function void reset();
    cfg_q = '0;
    src_addr_q = '0;
    busy = 1'b0;
    busy_dc = 1'b0;
    dest = '0;
    count = 0;
    bcast = 1'b0;
    load = 1'b0;
    srcm = 1'b0;
    clear_queue();
    pending = '0;
    fired = '0;
    aborted = '0;
    popped = '0;
    vote_err = 1'b0;
    src_err = 1'b0;
    held = '0;
    held_dc = '0;
    rdr_on = 1'b0;
    issued = 0;
    fl_addr.delete();
    fl_live.delete();
    for (int h = 0; h < 4; h++) begin
      prev_rst[h] = 1'b0;
      ld[h] = LdIdle;
      lreq[h] = 1'b0;
      laddr[h] = '0;
      lwdata[h] = '0;
      lacks[h] = 0;
      lpend[h] = 1'b0;
      lstart[h] = 1'b0;
    end
    inj_done_due = 1'b0;
    inj_block = 1'b0;
  endfunction

  function void clear_queue();
    wr = 0;
    fr = 0;
    level = 0;
    sp = 0;
    pushed = 0;
    scons = 0;
    for (int i = 0; i < 16; i++) qmask[i] = '0;
    for (int h = 0; h < 4; h++) begin
      rdp[h]  = 0;
      cons[h] = 0;
    end
  endfunction

  function int unsigned inc(int unsigned p);
    return (p == ne - 1) ? 0 : p + 1;
  endfunction

  // Words hart h can read now (pushed and not yet read by it), for HART_AVAIL and pops.
  function int unsigned avail(int h);
    if (!busy || !dest[h] || aborted[h]) return 0;
    return bcast ? pushed - cons[h] : pushed - scons;
  endfunction

  function bit [31:0] status_value();
    return 32'(level) | (32'(busy) << 8) | (32'(pending) << 12) | (32'(vote_err) << 16) |
        (32'(src_err) << 17) | (32'(held) << 20);
  endfunction

  function bit [31:0] status_dc();
    bit [31:0] dc = '0;
    if (busy_dc) dc[8] = 1'b1;
    // VOTE_ERR follows the observed event (note_vote_event); HELD is exact.
    return dc;
  endfunction

  // Voter event seen on err_o: STATUS.VOTE_ERR is set.
  function void note_vote_event();
    vote_err = 1'b1;
  endfunction

  // ------------------------------------------------------------------------------------------
  // One cycle. Returns the expected response of the register access of this cycle.
  // ------------------------------------------------------------------------------------------
  function rsp_t step(cyc_in_t in);
    rsp_t r;
    // Side effects decided this cycle, applied below in a fixed order.
    bit do_cfg = 1'b0;
    bit [31:0] cfg_new = '0;
    bit do_push = 1'b0;
    bit [31:0] push_word = '0;
    bit do_abort = 1'b0;
    bit src_fail = 1'b0;
    int pop_h = -1;
    int ack_h = -1;
    bit rise[4];
    bit [3:0] pend_set = '0;
    bit [3:0] pending_s = pending;  // PENDING at the start of the cycle (before an ACK)
    bit [3:0] held_n;
    bit done = 1'b0;
    bit was_dest;
    bit free_adv;
    int unsigned level_s = level;
    int unsigned pushed_s = pushed;
    ld_state_e pre_ld[4];
    bit pre_req[4];
    int unsigned pre_acks[4];
    r.err = 1'b0;
    r.rdata = '0;
    r.dc = '0;
    exp_vote_event = 1'b0;
    held_set = '0;
    held_n = held;
    // Injection completion of last cycle's push is due in this cycle.
    exp_inj_done = inj_done_due;
    inj_done_due = 1'b0;
    if (!in.inj.arm) inj_block = 1'b0;
    for (int h = 0; h < 4; h++) begin
      rise[h] = (h < int'(nh)) && in.hart_rst[h] && !prev_rst[h];
      prev_rst[h] = in.hart_rst[h];
    end

    // Decisions on the registered state: interrupt sets and completion.
    if (busy && !load) begin
      int unsigned need = (count < ne) ? count : ne;
      for (int h = 0; h < int'(nh); h++) begin
        if (!dest[h] || fired[h] || in.hart_rst[h]) continue;
        if ((bcast ? pushed - cons[h] : pushed - scons) >= need || pushed == count) begin
          pend_set[h] = 1'b1;
        end
      end
    end
    if (busy) begin
      done = 1'b1;
      for (int h = 0; h < int'(nh); h++) begin
        if (!dest[h]) continue;
        if (load) begin
          if (ld[h] != LdIdle) done = 1'b0;
        end else if (bcast && cons[h] != count) begin
          done = 1'b0;
        end
      end
      if (!load && !bcast && dest != 0 && scons != count) done = 1'b0;
    end

    // Register access
    if (in.reg_valid)
      r = reg_access(in.reg_req, do_cfg, cfg_new, do_push, push_word, do_abort, pop_h, ack_h);
    if (in.reg_valid && r.err) n_acc_err++;

    // Source reader: the response of the read accepted last cycle, and this cycle's read.
    if (in.src_rsp_valid) begin
      void'(check(fl_addr.size() > 0, $sformatf("cycle %0d: TCM response without a read", cycle)));
      if (fl_addr.size() > 0) begin
        bit [31:0] a = fl_addr.pop_front();
        bit live = fl_live.pop_front();
        if (live && busy && rdr_on) begin
          if (in.src_rsp.err || in.src_rsp.poison) begin
            src_fail = 1'b1;
          end else begin
            void'(check(!do_push, "reader push and DATA push in one cycle"));
            do_push   = 1'b1;
            push_word = a[2] ? in.src_rsp.rdata[63:32] : in.src_rsp.rdata[31:0];
          end
        end
      end
    end
    if (in.src_acc) begin
      void'(check(
          busy && rdr_on && issued < count,
          $sformatf(
              "cycle %0d: source read %08h accepted while the reader is idle %0s",
              cycle,
              in.src_addr,
              busy ? "(all words read)" : "(no hand-over)")
      ));
      void'(check(
          in.src_addr == src_addr_q + 32'(4 * issued),
          $sformatf(
              "cycle %0d: source read %0d at %08h, expected %08h",
              cycle,
              issued,
              in.src_addr,
              src_addr_q + 32'(4 * issued))
      ));
      issued++;
      fl_addr.push_back(in.src_addr);
      fl_live.push_back(1'b1);
    end

    // Free pointer: over the oldest entry once its (registered) reader mask is zero.
    free_adv = (level_s > 0) && (qmask[fr] == '0);

    // Pops by software (register window)
    if (pop_h >= 0) begin
      n_pop++;
      popped[pop_h] = 1'b1;
      if (bcast) begin
        qmask[rdp[pop_h]][pop_h] = 1'b0;
        rdp[pop_h] = inc(rdp[pop_h]);
        cons[pop_h]++;
      end else begin
        qmask[sp] = '0;
        sp = inc(sp);
        scons++;
      end
    end

    // Register loaders
    for (int h = 0; h < 4; h++) begin
      pre_ld[h]   = ld[h];
      pre_req[h]  = lreq[h];
      pre_acks[h] = lacks[h];
    end
    for (int h = 0; h < int'(nh); h++) begin
      step_loader(h, in.halted[h], in.reg_ack[h], in.hart_rst[h], pushed_s);
    end

    // Push (DATA or source reader) with injection into copy A
    if (do_push) begin
      if (!check(level_s < ne, $sformatf("cycle %0d: push into a full queue", cycle))) begin
        do_push = 1'b0;
      end else if (!check(pushed_s < count, $sformatf("cycle %0d: push past COUNT", cycle))) begin
        do_push = 1'b0;
      end
    end
    if (do_push) begin
      qdata[wr] = push_word;
      qmask[wr] = bcast ? dest : 4'b0001;
      if (in.inj.arm && !inj_block) begin
        inj_done_due = 1'b1;
        inj_block = 1'b1;
        n_inj++;
        exp_vote_event = (in.inj.bit_a < 32) || (in.inj.double_err && in.inj.bit_b < 32);
      end
      wr = inc(wr);
      level++;
      pushed++;
      n_push++;
    end
    if (free_adv) begin
      fr = inc(fr);
      level--;
    end

    // Acknowledge (a set of the same cycle wins), interrupt sets, resets.
    if (ack_h >= 0) begin
      pending[ack_h] = 1'b0;
      aborted[ack_h] = 1'b0;
    end
    pending |= pend_set;
    fired |= pend_set;
    for (int h = 0; h < int'(nh); h++) begin
      if (in.hart_rst[h]) pending[h] = 1'b0;
      if (!rise[h]) continue;
      // A rising reset removes the hart from a busy hand-over and releases its loader.
      was_dest = busy && dest[h];
      if (was_dest) begin
        dest[h] = 1'b0;
        if (bcast) for (int i = 0; i < 16; i++) qmask[i][h] = 1'b0;
      end
      if ((was_dest && load) || lpend[h] || ld[h] inside {LdHeld, LdCancel, LdRelease}) begin
        ld[h] = LdIdle;
        lreq[h] = 1'b0;
        lpend[h] = 1'b0;
        lstart[h] = 1'b0;
      end
      held_n[h]   = 1'b0;
      held_set[h] = 1'b0;
    end

    // Abort (register write or failed source read) at the end of this cycle.
    if (src_fail) begin
      src_err = 1'b1;
      n_src_fail++;
    end
    if ((do_abort || src_fail) && busy) begin
      n_abort++;
      for (int h = 0; h < int'(nh); h++) begin
        if (!dest[h]) continue;
        if (load) begin
          abort_loader(h, pre_ld[h], pre_req[h], pre_acks[h], in.halted[h], in.reg_ack[h],
                       in.hart_rst[h], held_n);
        end else if (popped[h] || pending_s[h] || pend_set[h]) begin
          aborted[h] = 1'b1;
        end
      end
      end_handover();
      pending = '0;
      done = 1'b0;
    end else if (done) begin
      // Completion: BUSY falls and the queue is emptied.
      n_done++;
      end_handover();
    end

    // CONFIG write: stored and started when legal (checked in reg_access).
    if (do_cfg) begin
      bit [3:0] m = cfg_new[3:0] & present;
      n_start++;
      cfg_q = cfg_new & CfgMask;
      busy  = 1'b1;
      dest  = m;
      count = 32'(cfg_new[13:8]);
      load  = cfg_new[17];
      bcast = cfg_new[16] || cfg_new[17];
      srcm  = cfg_new[18];
      clear_queue();
      fired  = '0;
      popped = '0;
      rdr_on = srcm;
      issued = 0;
      for (int h = 0; h < int'(nh); h++) begin
        if (!(load && m[h])) continue;
        if (ld[h] inside {LdCancel, LdRelease}) begin
          lstart[h] = 1'b1;
        end else begin
          ld[h]   = LdHalt;
          lreq[h] = 1'b0;
        end
        lacks[h] = 0;
        lpend[h] = 1'b0;
        held_n[h] = 1'b0;
        held_set[h] = 1'b0;
        held_dc[h] = 1'b0;
      end
    end
    held = held_n | held_set;
    cycle++;
    return r;
  endfunction

  function void end_handover();
    clear_queue();
    for (int i = 0; i < fl_live.size(); i++) fl_live[i] = 1'b0;
    rdr_on = 1'b0;
    busy   = 1'b0;
  endfunction

  // One loader's cycle (normal operation; abort and reset are applied afterwards).
  function void step_loader(int h, bit halted, bit ack, bit in_rst, int unsigned pushed_s);
    case (ld[h])
      LdHalt: begin
        if (halted) begin
          ld[h] = LdWrite;
          present_word(h, pushed_s);
        end
      end
      LdWrite: begin
        if (lreq[h] && ack) begin
          lreq[h] = 1'b0;
          lacks[h]++;
          n_ld_words++;
          if (lpend[h]) begin
            lpend[h] = 1'b0;
            ld[h] = LdHeld;
            held_set[h] = 1'b1;
            held_dc[h] = 1'b0;
            n_held++;
          end else begin
            qmask[rdp[h]][h] = 1'b0;
            rdp[h] = inc(rdp[h]);
            cons[h]++;
            if (lacks[h] == count) ld[h] = LdResume;
            else if (halted) present_word(h, pushed_s);
          end
        end else if (!lreq[h] && !lpend[h]) begin
          if (!halted) ld[h] = LdHalt;
          else present_word(h, pushed_s);
        end
      end
      LdResume: begin
        if (!halted) ld[h] = LdIdle;
      end
      LdCancel: begin
        if (halted) ld[h] = LdRelease;
      end
      LdRelease: begin
        if (!halted) begin
          if (lstart[h]) begin
            lstart[h] = 1'b0;
            ld[h] = LdHalt;
          end else begin
            ld[h] = LdIdle;
          end
        end
      end
      default: ;
    endcase
  endfunction

  // Presents the hart's next word from the next cycle on, if it was pushed before this cycle.
  function void present_word(int h, int unsigned pushed_s);
    if (cons[h] >= pushed_s) return;
    lreq[h]   = 1'b1;
    laddr[h]  = (lacks[h] < count - 1) ? 6'(lacks[h] + 1) : 6'd32;
    lwdata[h] = qdata[rdp[h]];
  endfunction

  // Abort seen by the loader of destination hart h, from its state at the start of the cycle
  // (pre_*) and this cycle's inputs; overrides the result of this cycle's step.
  function void abort_loader(int h, ld_state_e pre_ld, bit pre_req, int unsigned pre_acks,
                             bit halted, bit ack, bit in_rst, inout bit [3:0] held_n);
    int unsigned acks_now = pre_acks + ((pre_req && ack) ? 1 : 0);
    case (pre_ld)
      LdHalt: begin
        // Held in reset: halt_req dropped at once; halted now: released (resumed at its own
        // pc); still halting: halt_req kept until halted, then released.
        lreq[h] = 1'b0;
        if (in_rst) ld[h] = LdIdle;
        else if (halted) ld[h] = LdRelease;
        else ld[h] = LdCancel;
      end
      LdWrite: begin
        if (pre_req && !ack) begin
          // The request in flight completes (held until reg_ack), then the hart is held.
          ld[h]      = LdWrite;
          lreq[h]    = 1'b1;
          lpend[h]   = 1'b1;
          held_dc[h] = 1'b1;
        end else if (acks_now == 0) begin
          ld[h]   = halted ? LdRelease : LdCancel;
          lreq[h] = 1'b0;
        end else begin
          ld[h] = LdHeld;
          lreq[h] = 1'b0;
          held_n[h] = 1'b1;
          n_held++;
        end
      end
      default: ;
    endcase
  endfunction

  // ------------------------------------------------------------------------------------------
  // Register access decode: the response and the side effects of this cycle's access.
  // ------------------------------------------------------------------------------------------
  function rsp_t reg_access(idscp_pkg::idscp_reg_req_t q, output bit do_cfg,
                            output bit [31:0] cfg_new, output bit do_push,
                            output bit [31:0] push_word, output bit do_abort, output int pop_h,
                            output int ack_h);
    rsp_t r;
    bit [11:0] off = q.addr[11:0];
    bit ctrl = (q.src.kind == idscp_pkg::SrcCtrl);
    bit rdr = ctrl || (q.src.kind == idscp_pkg::SrcAxiSub) || (q.src.kind == idscp_pkg::SrcDebug);
    bit [31:0] be_bits = {{8{q.be[3]}}, {8{q.be[2]}}, {8{q.be[1]}}, {8{q.be[0]}}};
    do_cfg = 1'b0;
    cfg_new = '0;
    do_push = 1'b0;
    push_word = '0;
    do_abort = 1'b0;
    pop_h = -1;
    ack_h = -1;
    r.err = 1'b0;
    r.rdata = '0;
    r.dc = '0;
    if (off >= 12'h100 && off < 12'h140) begin
      int w = int'(off[5:4]);
      bit own = (q.src.kind == idscp_pkg::SrcHart) && (int'(q.src.hart) == w);
      case (off[3:0])
        4'h0: begin
          if (w >= int'(nh)) return r;
          if (!own || q.we) begin
            r.err = 1'b1;
            return r;
          end
          if (avail(w) == 0 || load) begin
            r.err = 1'b1;
            n_pop_err++;
            return r;
          end
          r.rdata = bcast ? qdata[rdp[w]] : qdata[sp];
          pop_h   = w;
        end
        4'h4: begin
          if (w >= int'(nh)) return r;
          if (q.we || !(own || rdr)) begin
            r.err = 1'b1;
            return r;
          end
          r.rdata = 32'(avail(w)) | (32'(pending[w]) << 8) | (32'(aborted[w]) << 9);
        end
        4'h8: begin
          if (w >= int'(nh)) return r;
          if (!own) begin
            r.err = 1'b1;
            return r;
          end
          if (q.we && q.be[0] && q.wdata[0]) ack_h = w;
        end
        default: r.err = 1'b1;
      endcase
      return r;
    end
    case (off)
      12'h000: begin
        if (q.we ? !ctrl : !rdr) begin
          r.err = 1'b1;
        end else if (q.we) begin
          if (!busy) begin
            bit [3:0] m;
            int unsigned c;
            cfg_new = idscp_pkg::reg_write_masked(cfg_q, q.wdata, be_bits, CfgMask);
            m = cfg_new[3:0] & present;
            c = 32'(cfg_new[13:8]);
            if (m != 0 && c >= 1 && c <= MaxWords && !(cfg_new[17] && !cfg_new[16] && $countones(
                    m
                ) > 1)) begin
              do_cfg = 1'b1;
            end else begin
              r.err = 1'b1;
            end
          end
        end else begin
          r.rdata = cfg_q;
        end
      end
      12'h004: begin
        if (!ctrl) begin
          r.err = 1'b1;
        end else if (q.we) begin
          if (!busy || srcm || pushed >= count || level >= ne) begin
            r.err = 1'b1;
          end else begin
            do_push   = 1'b1;
            push_word = q.wdata;
          end
        end
      end
      12'h008: begin
        if (!rdr) begin
          r.err = 1'b1;
        end else if (q.we) begin
          if (q.be[2] && q.wdata[16]) vote_err = 1'b0;
          if (q.be[2] && q.wdata[17]) src_err = 1'b0;
        end else begin
          r.rdata = status_value();
          r.dc = status_dc();
        end
      end
      12'h00C: begin
        if (!ctrl) r.err = 1'b1;
        else if (q.we && q.be[0] && q.wdata[0]) do_abort = 1'b1;
      end
      12'h010: begin
        if (q.we ? !ctrl : !rdr) begin
          r.err = 1'b1;
        end else if (q.we) begin
          src_addr_q = idscp_pkg::reg_write_masked(src_addr_q, q.wdata, be_bits, 32'hFFFF_FFFC);
        end else begin
          r.rdata = src_addr_q;
        end
      end
      default: r.err = 1'b1;
    endcase
    return r;
  endfunction

endclass
