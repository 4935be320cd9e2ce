// Debug-port responder standing in for one compute hart behind the debug module's context
// channel: while halt_req is high it halts after a random delay (the request falling first
// cancels the halt); while halted it acknowledges each reg_req after a random delay (a
// one-cycle reg_ack, the request of the acknowledging cycle is not taken again), records the
// written registers and the pc (abstract register 32), and resumes after a random delay while
// resume_req is high, at the recorded pc. Held in reset (hart_rst) it is neither halted nor
// running and acknowledges nothing. It checks the channel rules: halt_req and resume_req never
// together, reg_req only while halted and with stable fields until reg_ack, step always 0.
class ctq_hart_model extends idscp_dv_driver #(idscp_dv_transaction);

  virtual tb_ctq_if                 vif;
  int                               h;
  idscp_dv_scoreboard               sb;
  // Delays in cycles (inclusive ranges)
  int unsigned                      halt_min              = 1;
  int unsigned                      halt_max              = 12;
  int unsigned                      ack_min               = 1;
  int unsigned                      ack_max               = 4;
  int unsigned                      res_min               = 1;
  int unsigned                      res_max               = 4;
  // State
  bit                               halted                = 1'b0;
  bit                               running               = 1'b1;
  int                               halt_cnt              = -1;
  int                               ack_cnt               = -1;
  int                               res_cnt               = -1;
  idscp_pkg::idscp_dbg_req_t        held_req;
  bit                        [31:0] regs            [33];
  bit                               written         [33];
  int unsigned                      n_writes              = 0;
  int unsigned                      n_resumes             = 0;
  int unsigned                      n_halts               = 0;
  bit                        [31:0] pc                    = 32'h8000_0000;
  longint unsigned                  resume_cycle;
  longint unsigned                  halt_cycle;
  longint unsigned                  first_req_cycle;

  function new(string name, virtual tb_ctq_if vif, int h, idscp_dv_scoreboard sb);
    super.new(name);
    this.vif = vif;
    this.h   = h;
    this.sb  = sb;
    clear_log();
  endfunction

  function void clear_log();
    foreach (regs[i]) begin
      regs[i] = '0;
      written[i] = 1'b0;
    end
    n_writes = 0;
  endfunction

  function int unsigned pick(int unsigned lo, int unsigned hi);
    return $urandom_range(hi, lo);
  endfunction

  // At the falling edge, after the reset driver: the response of this cycle.
  function void drive(longint unsigned cyc);
    idscp_pkg::idscp_dbg_req_t q = vif.dbg_req[h];
    idscp_pkg::idscp_dbg_rsp_t r = '0;
    if (vif.hart_rst[h]) begin
      halted = 1'b0;
      running = 1'b0;
      halt_cnt = -1;
      ack_cnt = -1;
      res_cnt = -1;
      vif.dbg_rsp[h] = r;
      return;
    end
    void'(sb.check(
        !(q.halt_req && q.resume_req),
        $sformatf(
            "cycle %0d hart %0d: halt_req and resume_req together", cyc, h)
    ));
    void'(sb.check(!q.step, $sformatf("cycle %0d hart %0d: step set", cyc, h)));
    void'(sb.check(
        !q.reg_req || halted, $sformatf("cycle %0d hart %0d: reg_req while not halted", cyc, h)
    ));
    if (!halted) begin
      running = 1'b1;
      if (q.halt_req) begin
        if (halt_cnt < 0) halt_cnt = pick(halt_min, halt_max);
        else halt_cnt--;
        if (halt_cnt == 0) begin
          halted   = 1'b1;
          running  = 1'b0;
          halt_cnt = -1;
          n_halts++;
          halt_cycle = cyc;
        end
      end else begin
        halt_cnt = -1;
      end
    end else if (q.reg_req) begin
      if (ack_cnt < 0) begin
        ack_cnt  = pick(ack_min, ack_max);
        held_req = q;
        if (n_writes == 0) first_req_cycle = cyc;
      end else begin
        ack_cnt--;
        void'(sb.check(
            q.reg_we == held_req.reg_we && q.reg_addr == held_req.reg_addr &&
                       q.reg_wdata == held_req.reg_wdata,
            $sformatf(
                "cycle %0d hart %0d: reg_req fields changed before reg_ack", cyc, h)
        ));
      end
      if (ack_cnt == 0) begin
        r.reg_ack = 1'b1;
        ack_cnt   = -1;
        void'(sb.check(
            q.reg_we && q.reg_addr >= 1 && q.reg_addr <= 32,
            $sformatf(
                "cycle %0d hart %0d: register access we=%0b addr=%0d", cyc, h, q.reg_we, q.reg_addr)
        ));
        if (q.reg_addr <= 32) begin
          regs[q.reg_addr] = q.reg_wdata;
          written[q.reg_addr] = 1'b1;
        end
        n_writes++;
      end
    end else if (q.resume_req) begin
      if (res_cnt < 0) res_cnt = pick(res_min, res_max);
      else res_cnt--;
      if (res_cnt == 0) begin
        halted  = 1'b0;
        running = 1'b1;
        res_cnt = -1;
        n_resumes++;
        resume_cycle = cyc;
        if (written[32]) pc = regs[32];
      end
    end else begin
      ack_cnt = -1;
      res_cnt = -1;
    end
    r.halted = halted;
    r.running = running;
    r.reg_rdata = 32'($urandom);
    vif.dbg_rsp[h] = r;
  endfunction

endclass
