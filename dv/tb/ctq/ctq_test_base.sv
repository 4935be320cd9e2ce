// Base of the context transfer queue tests: register accesses by any requester through the
// driver (waiting for the checked response), the control core's hand-over steps (CONFIG,
// SRC_ADDR, pushes that retry while the queue is full, STATUS polling) and a software
// destination hart's hand-over handler (acknowledge, pop every word, acknowledge an abort).
class ctq_test_base extends idscp_dv_test;

  ctq_env           env_c;
  virtual tb_ctq_if vif;
  int unsigned      nh;
  int unsigned      ne;
  // Register offsets (doc/registers.rst, "Context transfer queue (0x2000)", and the page's
  // additions)
  localparam bit [11:0] OffConfig = 12'h000;
  localparam bit [11:0] OffData = 12'h004;
  localparam bit [11:0] OffStatus = 12'h008;
  localparam bit [11:0] OffAbort = 12'h00C;
  localparam bit [11:0] OffSrcAddr = 12'h010;
  localparam bit [11:0] OffPop = 12'h100;
  localparam bit [11:0] OffAvail = 12'h104;
  localparam bit [11:0] OffAck = 12'h108;
  // Words each software destination hart received in the current hand-over
  bit [31:0] got       [4] [$];
  bit        sw_aborted[4];
  bit        stop_push          = 1'b0;  // ends push_words at its next retry
  bit        pushing            = 1'b0;

  function new(string name, ctq_env env_c);
    super.new(name);
    this.env_c = env_c;
    this.env   = env_c;
    vif        = env_c.vif;
    nh         = env_c.nh;
    ne         = env_c.ne;
  endfunction

  task wait_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk_i);
  endtask

  task access (idscp_pkg::idscp_src_kind_e kind, bit [1:0] hart, bit [11:0] off, bit we,
               bit [31:0] wdata, output idscp_reg_txn t);
    t = new(kind, hart, 16'(off), we, wdata);
    env_c.reg_agent.access(t);
  endtask

  task ctrl_wr(bit [11:0] off, bit [31:0] wdata, output idscp_reg_txn t);
    access (idscp_pkg::SrcCtrl, 2'd0, off, 1'b1, wdata, t);
  endtask

  task ctrl_rd(bit [11:0] off, output bit [31:0] rdata);
    idscp_reg_txn t;
    access (idscp_pkg::SrcCtrl, 2'd0, off, 1'b0, '0, t);
    rdata = t.rdata;
  endtask

  function bit [31:0] cfg_word(bit [3:0] mask, int unsigned count, bit bcast, bit load, bit src);
    return 32'(mask) | (32'(count & 6'h3F) << 8) | (32'(bcast) << 16) | (32'(load) << 17) |
        (32'(src) << 18);
  endfunction

  // Waits until STATUS.BUSY reads 0 (the control core polls).
  task wait_not_busy(int unsigned max_polls = 2000);
    bit [31:0] s;
    for (int unsigned i = 0; i < max_polls; i++) begin
      ctrl_rd(OffStatus, s);
      if (!s[8]) return;
      wait_cycles($urandom_range(8));
    end
    void'(check(1'b0, "hand-over never completed (STATUS.BUSY stuck)"));
  endtask

  // Starts a hand-over; returns the acceptance cycle of the CONFIG write.
  task start(bit [3:0] mask, int unsigned count, bit bcast, bit load, bit src, bit [31:0] addr,
             output longint unsigned acc);
    idscp_reg_txn t;
    if (src) ctrl_wr(OffSrcAddr, addr, t);
    ctrl_wr(OffConfig, cfg_word(mask, count, bcast, load, src), t);
    acc = t.acc_cycle;
    for (int h = 0; h < 4; h++) begin
      got[h].delete();
      sw_aborted[h] = 1'b0;
    end
  endtask

  // Pushes the words through DATA, retrying a push answered with err while the hand-over is
  // busy (queue full); stops when a push fails with BUSY clear (aborted).
  task push_words(bit [31:0] words[$], input int unsigned gap_max = 2);
    idscp_reg_txn t;
    bit [31:0] s;
    pushing = 1'b1;
    foreach (words[i]) begin
      forever begin
        if (stop_push) break;
        ctrl_wr(OffData, words[i], t);
        if (!t.err) break;
        ctrl_rd(OffStatus, s);
        if (!s[8]) break;
        wait_cycles($urandom_range(3));
      end
      if (stop_push || t.err) break;
      wait_cycles($urandom_range(gap_max));
    end
    pushing = 1'b0;
  endtask

  // Software delivery on hart h: waits for the hand-over interrupt, acknowledges it and pops
  // until it has taken 'want' words (broadcast) or the shared words run out; a pop answered
  // with err is retried after a HART_AVAIL read, and an ABORTED flag ends the handler with an
  // acknowledgement. Gives up after max_wait cycles without the interrupt.
  task sw_handler(int h, int unsigned want, bit shared, int unsigned max_wait = 4000,
                  int unsigned gap_max = 4);
    idscp_reg_txn t;
    int unsigned  waited = 0;
    while (vif.irq[h].handover !== 1'b1) begin
      @(posedge vif.clk_i);
      waited++;
      if (waited > max_wait || !env_c.model.busy) return;
    end
    wait_cycles($urandom_range(3));
    access (idscp_pkg::SrcHart, 2'(h), OffAck + 12'(16 * h), 1'b1, 32'h1, t);
    while (got[h].size() < want) begin
      access (idscp_pkg::SrcHart, 2'(h), OffPop + 12'(16 * h), 1'b0, '0, t);
      if (!t.err) begin
        got[h].push_back(t.rdata);
      end else begin
        access (idscp_pkg::SrcHart, 2'(h), OffAvail + 12'(16 * h), 1'b0, '0, t);
        if (t.rdata[9]) begin
          sw_aborted[h] = 1'b1;
          access (idscp_pkg::SrcHart, 2'(h), OffAck + 12'(16 * h), 1'b1, 32'h1, t);
          return;
        end
        if (!env_c.model.busy) return;
      end
      wait_cycles($urandom_range(gap_max));
    end
  endtask

  // Runs sw_handler on every hart of mask in parallel and returns when all have returned.
  task handlers(bit [3:0] mask, int unsigned want, bit shared, int unsigned max_wait = 4000,
                int unsigned gap_max = 4);
    fork
      begin
        for (int h = 0; h < int'(nh); h++) begin
          if (!mask[h]) continue;
          fork
            automatic int hh = h;
            sw_handler(hh, want, shared, max_wait, gap_max);
          join_none
        end
        wait fork;
      end
    join
  endtask

  function void rand_words(int unsigned n, output bit [31:0] words[$]);
    words.delete();
    for (int unsigned i = 0; i < n; i++) words.push_back($urandom);
  endfunction

  // Context in the TCM responder's buffer at addr: n random words; returns them.
  function void fill_buffer(bit [31:0] addr, int unsigned n, output bit [31:0] words[$]);
    words.delete();
    for (int unsigned i = 0; i < n; i++) begin
      env_c.tcm.buffer[addr+32'(4*i)] = $urandom;
      words.push_back(env_c.tcm.buffer[addr+32'(4*i)]);
    end
  endfunction

  // The registers hart h must hold after a complete register-load hand-over of words.
  function void check_loaded(int h, bit [31:0] words[$], string what);
    int unsigned n = words.size();
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned a = (i < n - 1) ? i + 1 : 32;
      void'(check(
          env_c.harts[h].written[a] && env_c.harts[h].regs[a] == words[i],
          $sformatf(
              "%s: hart %0d register %0d = %08h (written %0b), expected %08h",
              what,
              h,
              a,
              env_c.harts[h].regs[a],
              env_c.harts[h].written[a],
              words[i])
      ));
    end
    void'(check(
        env_c.harts[h].n_writes == n,
        $sformatf(
            "%s: hart %0d got %0d writes, expected %0d", what, h, env_c.harts[h].n_writes, n)
    ));
  endfunction

endclass
