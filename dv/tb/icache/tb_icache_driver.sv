// Front-end driver of tb_icache and the per-response checks. step() runs at every negative
// edge: it checks the response to the request accepted in the previous cycle against
// tb_icache_ref, takes the wakes, checks the invalidation and reset timing and then drives at
// most one request of a hart that may fetch. Directed tests queue addresses per hart (fetch()).

bit drv_run = 1'b0;
bit active[4];
int unsigned issue_pct = 90;
int unsigned spec_issue_pct = 0;  // a request in the cycle of the hart's own hit = 0
int unsigned retry_same_pct = 85;  // after a wake, fetch the missed address again
int unsigned p_itcm = 10;
int unsigned p_bad = 6;
int unsigned p_errline = 0;
int unsigned wake_timeout = 20000;

bit waiting[4];
longint unsigned wait_since[4];
bit cur_valid[4];
bit [31:0] cur_addr[4];
bit dir_mode[4];
bit [31:0] dq[4][$];
bit dir_first[4];  // no response yet for the head of dq
bit dir_first_hit[4];
int unsigned dir_nmiss[4];
bit dir_err[4];
bit dir_done[4];

bit acc_prev = 1'b0;
ic_req_t prev_req;
bit prev_cancel = 1'b0;  // the previous request's hart was cancelled when it was issued
int unsigned cancel_cycles[4];  // cycles the hart's cancel has been high
bit cancel_set[4];  // set by a test: hart_cancel_i from the next step on
int unsigned n_cancelled_rsp = 0;
bit inv_pulse = 1'b0;  // set by a test: pulse inv_req_i in the next step
longint unsigned inv_cycle = 0;
bit inv_seen = 1'b0;
longint unsigned rst_release_cycle = 0;
bit rst_ready_seen = 1'b1;

bit [31:0] hot_lines[$];
bit [31:0] big_lines[$];
bit [31:0] conf_lines[$];
bit [31:0] top_lines[$];
bit [31:0] err_lines[$];
bit [31:0] busy_lines[$];  // set by a test: the random fetches take only these lines

int unsigned n_rsp = 0;
int unsigned n_hit = 0;
int unsigned n_miss = 0;
int unsigned n_fault = 0;
int unsigned n_itcm = 0;
int unsigned n_hum = 0;  // memory hits while another hart's refill was in flight
int unsigned n_spurious_wake = 0;
int unsigned n_spec = 0;

function automatic void drv_init();
  for (int h = 0; h < 4; h++) begin
    cancel_cycles[h]  = 0;
    cancel_set[h]     = 1'b0;
    active[h]         = (h < NumHarts);
    waiting[h]        = 1'b0;
    cur_valid[h]      = 1'b0;
    exp_wake_cycle[h] = 0;
    dir_mode[h]       = 1'b0;
    dir_done[h]       = 1'b0;
  end
  for (int i = 0; i < 32; i++) hot_lines.push_back(32'h8000_0000 + 32'(i * 96));
  for (int i = 0; i < 3 * Sets * Ways; i++) big_lines.push_back(32'h8010_0000 + 32'(i * 32));
  for (int k = 0; k < 4; k++) conf_lines.push_back(32'h8020_0000 + 32'(5 * 32) + 32'(k * WaySpan));
  for (int i = 0; i < 8; i++) top_lines.push_back(32'hFFFF_FF00 + 32'(i * 32));
  for (int i = 0; i < 4; i++) err_lines.push_back(32'h8030_0000 + 32'(i * 64));
  foreach (hot_lines[i]) ref_m.preload_line(hot_lines[i]);
  foreach (big_lines[i]) ref_m.preload_line(big_lines[i]);
  foreach (conf_lines[i]) ref_m.preload_line(conf_lines[i]);
  foreach (top_lines[i]) ref_m.preload_line(top_lines[i]);
  foreach (err_lines[i]) ref_m.preload_line(err_lines[i]);
endfunction

// Answers an AXI4 error on every refill of line (SLVERR or DECERR).
function automatic void set_err_line(bit [31:0] line, bit [1:0] resp);
  ref_m.err_line[line] = resp;
  mem_agent.cfg.add_error(64'(line), 64'(line) + 31, resp, 1'b1, 1'b0);
endfunction

function automatic void clear_err_lines();
  ref_m.err_line.delete();
  mem_agent.cfg.err_ranges.delete();
endfunction

function automatic bit [31:0] gen_addr(int h);
  int unsigned p = $urandom_range(99);
  bit [31:0] w = 32'($urandom_range(3) * 8);
  if (busy_lines.size() > 0) return busy_lines[$urandom_range(busy_lines.size()-1)] + w;
  if (p < p_itcm) return 32'($urandom_range(Cfg.ItcmBytes / 8 - 1) * 8);
  p -= p_itcm;
  if (p < p_bad) begin
    case ($urandom_range(
        6
    ))
      0:       return 32'(Cfg.ItcmBytes) + 32'($urandom_range(1023) * 8);  // past the ITCM size
      1:       return 32'h0010_0000 + 32'($urandom_range(4095) * 8);  // DTCM
      2:       return 32'h0200_0000 + 32'($urandom_range(8191) * 8);  // peripherals
      3:       return 32'h4000_0000 + 32'($urandom_range(65535) * 8);  // device window
      4:       return 32'h0300_0000;  // unmapped
      5:       return 32'h7FFF_FFF8;  // device window end
      default: return 32'h2000_0040;  // unmapped
    endcase
  end
  p -= p_bad;
  if (p < p_errline) return err_lines[$urandom_range(err_lines.size()-1)] + w;
  p = $urandom_range(99);
  if (p < 55) return hot_lines[(h*3+$urandom_range(15))%hot_lines.size()] + w;
  if (p < 80) return big_lines[$urandom_range(big_lines.size()-1)] + w;
  if (p < 95) return conf_lines[$urandom_range(conf_lines.size()-1)] + w;
  return top_lines[$urandom_range(top_lines.size()-1)] + w;
endfunction

// Checks one response against the reference (request r accepted in the previous cycle).
function automatic void check_rsp(ic_req_t r);
  int                            h = int'(r.hart);
  bit                     [31:0] a = r.addr;
  bit                     [31:0] line = {a[31:5], 5'b0};
  tb_icache_ref::region_e        reg_e = ref_m.region(a);
  n_rsp++;
  if (prev_cancel) begin
    // Hart cancel: not served, no wake (unit page, "Hart cancel").
    void'(tb_check(
        !ic_rsp.hit, $sformatf("cancelled hart %0d fetch %08h answered hit %0b", h, a, ic_rsp.hit)
    ));
    n_cancelled_rsp++;
    return;
  end
  case (reg_e)
    tb_icache_ref::RegBad: begin
      void'(tb_check(
          ic_rsp.hit && ic_rsp.err,
          $sformatf(
              "hart %0d fetch %08h outside the ITCM and memory window: hit %0b err %0b",
              h,
              a,
              ic_rsp.hit,
              ic_rsp.err)
      ));
      n_fault++;
    end
    tb_icache_ref::RegItcm: begin
      // The model's answer (tb_icache.sv, "ITCM bypass model"): served when the TCM took the
      // fetch or its hart's entry held the word; a hit = 0 is woken when the model says.
      n_itcm++;
      void'(tb_check(
          m_c1_valid && ic_rsp.hit == m_c1_hit,
          $sformatf(
              "hart %0d ITCM fetch %08h: hit %0b, model %0b (model valid %0b)",
              h,
              a,
              ic_rsp.hit,
              m_c1_hit,
              m_c1_valid)
      ));
      if (ic_rsp.hit && m_c1_hit) begin
        void'(tb_check(
            ic_rsp.err == m_c1_err,
            $sformatf(
                "hart %0d ITCM fetch %08h: err %0b, model %0b", h, a, ic_rsp.err, m_c1_err)
        ));
        if (!ic_rsp.err) begin
          void'(tb_check(
              ic_rsp.rdata == ref_m.read_itcm(
                  a
              ),
              $sformatf(
                  "hart %0d ITCM fetch %08h: rdata %016h, ITCM %016h",
                  h,
                  a,
                  ic_rsp.rdata,
                  ref_m.read_itcm(
                      a
                  ))
          ));
        end
      end
    end
    default: begin
      if (ic_rsp.hit) begin
        if (ref_m.is_err_line(a)) begin
          void'(tb_check(
              ic_rsp.err,
              $sformatf(
                  "hart %0d fetch %08h: refill answered with an AXI4 error, hit without err", h, a)
          ));
          n_fault++;
        end else begin
          void'(tb_check(
              !ic_rsp.err && ic_rsp.rdata == ref_m.read_mem(
                  a
              ),
              $sformatf(
                  "hart %0d fetch %08h: err %0b rdata %016h, memory %016h",
                  h,
                  a,
                  ic_rsp.err,
                  ic_rsp.rdata,
                  ref_m.read_mem(
                      a
                  ))
          ));
          if (any_other_refill(h)) n_hum++;
        end
        if (miss_line[h].exists(line)) miss_line[h].delete(line);
      end else begin
        miss_line[h][line] = 1'b1;
      end
    end
  endcase
  if (ic_rsp.hit) begin
    n_hit++;
    if (cur_valid[h] && cur_addr[h] == a) cur_valid[h] = 1'b0;
  end else begin
    n_miss++;
    waiting[h]    = 1'b1;
    wait_since[h] = cyc;
  end
  if (dir_mode[h] && dq[h].size() > 0 && dq[h][0] == a) begin
    if (dir_first[h]) dir_first_hit[h] = ic_rsp.hit;
    dir_first[h] = 1'b0;
    if (!ic_rsp.hit) dir_nmiss[h]++;
    else begin
      dir_err[h]  = ic_rsp.err;
      dir_done[h] = 1'b1;
      void'(dq[h].pop_front());
    end
  end
endfunction

task automatic drv_reset_state();
  for (int h = 0; h < 4; h++) begin
    waiting[h]        = 1'b0;
    cur_valid[h]      = 1'b0;
    exp_wake_cycle[h] = 0;
    miss_line[h].delete();
    dir_first[h] = 1'b1;
  end
  acc_prev     = 1'b0;
  ic_req_valid = 1'b0;
  inv_req      = 1'b0;
  inv_seen     = 1'b0;
endtask

task automatic step();
  bit rsp_now[4];
  bit woke[4];
  int cand[$];
  @(negedge clk);
  cyc++;
  if (!rst_n) begin
    drv_reset_state();
    rst_release_cycle = cyc + 1;
    rst_ready_seen    = 1'b0;
    return;
  end
  // Response of the request accepted in the previous cycle.
  for (int h = 0; h < 4; h++) begin
    rsp_now[h] = 1'b0;
    woke[h]    = 1'b0;
  end
  if (acc_prev) begin
    void'(tb_check(ic_rsp_valid === 1'b1, "no response one cycle after acceptance"));
    void'(tb_check(
        ic_rsp.hart == prev_req.hart,
        $sformatf(
            "response for hart %0d, request of hart %0d", ic_rsp.hart, prev_req.hart)
    ));
    if (ic_rsp_valid === 1'b1) begin
      rsp_now[prev_req.hart] = 1'b1;
      check_rsp(prev_req);
    end
  end else begin
    void'(tb_check(ic_rsp_valid !== 1'b1, "response without an accepted request"));
  end
  // Cancel: the hart's wait is dropped, no wake comes, and the hart is idle from the second
  // cycle of its cancel on (an orphaned refill does not count).
  for (int h = 0; h < NumHarts; h++) begin
    if (hart_cancel[h] === 1'b1) begin
      void'(tb_check(ic_wake[h] !== 1'b1, $sformatf("hart %0d woken while cancelled", h)));
      if (cancel_cycles[h] >= 2) begin
        void'(tb_check(
            hart_idle[h] === 1'b1,
            $sformatf(
                "hart %0d not idle %0d cycles into its cancel", h, cancel_cycles[h])
        ));
      end
      cancel_cycles[h]++;
      waiting[h]        = 1'b0;
      exp_wake_cycle[h] = 0;
    end else begin
      cancel_cycles[h] = 0;
    end
  end
  // Wakes.
  for (int h = 0; h < NumHarts; h++) begin
    if (hart_cancel[h] === 1'b1) continue;
    if (exp_wake_cycle[h] == cyc) begin
      if (!rsp_now[h]) begin
        void'(tb_check(
            ic_wake[h] === 1'b1,
            $sformatf(
                "hart %0d: no wake in the cycle the model expects after an ITCM hit = 0", h)
        ));
      end
      exp_wake_cycle[h] = 0;
    end
    if (ic_wake[h] === 1'b1) begin
      if (rsp_now[h] && !ic_rsp.hit) begin
        // Belongs to an earlier answer; the new hit = 0 gets its own wake.
      end else if (waiting[h]) begin
        waiting[h] = 1'b0;
        woke[h]    = 1'b1;
      end else begin
        n_spurious_wake++;
      end
    end
    if (waiting[h] && cyc - wait_since[h] > wake_timeout) begin
      void'(tb_check(
          1'b0, $sformatf("hart %0d not woken %0d cycles after hit = 0", h, wake_timeout)
      ));
      waiting[h] = 1'b0;
    end
  end
  // Ready after reset: the walk takes Sets cycles.
  if (!rst_ready_seen) begin
    if (ic_req_ready === 1'b1) rst_ready_seen = 1'b1;
    else if (cyc > rst_release_cycle + Sets + 2) begin
      void'(tb_check(1'b0, "not ready Sets + 2 cycles after reset"));
      rst_ready_seen = 1'b1;
    end
  end
  // Invalidation pulse.
  inv_req = 1'b0;
  if (inv_pulse && !inv_busy && !inv_seen) begin
    inv_req   = 1'b1;
    inv_pulse = 1'b0;
    inv_cycle = cyc;
    inv_seen  = 1'b1;
  end
  // Cancel levels requested by the test, applied with the request of this cycle.
  for (int h = 0; h < NumHarts; h++) hart_cancel[h] = cancel_set[h];
  // Request.
  ic_req_valid = 1'b0;
  acc_prev     = 1'b0;
  if (!drv_run) return;
  for (int h = 0; h < NumHarts; h++) begin
    if (!active[h] || woke[h]) continue;
    if (dir_mode[h] && !cur_valid[h] && dq[h].size() == 0) continue;
    if (!waiting[h]) cand.push_back(h);
    else if (rsp_now[h] && !dir_mode[h] && $urandom_range(99) < spec_issue_pct) cand.push_back(h);
  end
  if (cand.size() > 0 && $urandom_range(99) < issue_pct) begin
    int        h = cand[$urandom_range(cand.size()-1)];
    bit [31:0] a;
    if (waiting[h]) begin
      // The front end's own request in the cycle of its hit = 0: the next sequential word.
      a = prev_req.addr + 32'd8;
      n_spec++;
    end else if (dir_mode[h]) begin
      a            = dq[h][0];
      cur_valid[h] = 1'b1;
      cur_addr[h]  = a;
    end else if (cur_valid[h] && $urandom_range(99) < retry_same_pct) begin
      a = cur_addr[h];
    end else begin
      a            = gen_addr(h);
      cur_valid[h] = 1'b1;
      cur_addr[h]  = a;
    end
    ic_req_valid = 1'b1;
    ic_req.addr  = a;
    ic_req.hart  = HartIdW'(h);
    prev_req     = ic_req;
    prev_cancel  = (hart_cancel[h] === 1'b1);
    acc_prev     = (ic_req_ready === 1'b1);
  end
endtask

// Invalidation timing (sampled at the end of each cycle).
always @(posedge clk) begin
  if (rst_n && inv_seen && cyc >= inv_cycle) begin
    if (cyc <= inv_cycle + Sets) begin
      void'(tb_check(inv_busy === 1'b1,
                     $sformatf("inv_busy_o low %0d cycles after inv_req_i", cyc - inv_cycle)));
    end
    if (cyc >= inv_cycle + 1 && cyc <= inv_cycle + Sets) begin
      void'(tb_check(
          ic_req_ready === 1'b0,
          $sformatf(
              "ready %0d cycles after inv_req_i (walk of %0d sets)", cyc - inv_cycle, Sets)
      ));
    end
    if (cyc == inv_cycle + Sets + 1) begin
      void'(tb_check(
          ic_req_ready === 1'b1 && inv_busy === 1'b0,
          $sformatf(
              "walk not over %0d cycles after inv_req_i: ready %b busy %b",
              Sets + 1,
              ic_req_ready,
              inv_busy)
      ));
      inv_seen = 1'b0;
    end
  end
end

initial begin : engine
  wait (drv_run);
  forever step();
end

// Directed fetch of addr by hart h: waits for the answer with hit = 1 (retrying after wakes).
task automatic fetch(int h, bit [31:0] addr, output bit first_hit, output bit err,
                     output int unsigned nmiss);
  longint unsigned start = cyc;
  dir_mode[h]  = 1'b1;
  dir_first[h] = 1'b1;
  dir_nmiss[h] = 0;
  dir_done[h]  = 1'b0;
  dq[h].push_back(addr);
  while (!dir_done[h] && cyc - start < 50000) @(posedge clk);
  void'(tb_check(dir_done[h], $sformatf("hart %0d fetch %08h never answered", h, addr)));
  first_hit = dir_first_hit[h];
  err       = dir_err[h];
  nmiss     = dir_nmiss[h];
  dq[h].delete();
  cur_valid[h] = 1'b0;
endtask

task automatic wait_cycles(int unsigned n);
  repeat (n) @(posedge clk);
endtask

task automatic do_reset(int unsigned n);
  @(negedge clk);
  rst_n = 1'b0;
  repeat (n) @(negedge clk);
  rst_n = 1'b1;
endtask

// Stops the random traffic and waits until no hart waits and no refill is in flight.
task automatic drain();
  longint unsigned start = cyc;
  bit              busy;
  for (int h = 0; h < 4; h++) begin
    active[h] = 1'b0;
  end
  do begin
    @(posedge clk);
    busy = (mem_agent.driver.outstanding() != 0);
    for (int h = 0; h < NumHarts; h++) busy |= waiting[h] || refill_open[h];
  end while (busy && cyc - start < 50000);
  void'(tb_check(!busy, "traffic did not drain"));
  repeat (4) @(posedge clk);
endtask

function automatic void print_stats();
  idscp_dv_report::info("tb_icache", $sformatf(
                        {
                          "%0d responses: %0d hit, %0d hit = 0, %0d faults, %0d ITCM; %0d ",
                          "memory hits with ",
                          "another hart's refill in flight; %0d front-end same-cycle requests; ",
                          "%0d TCM grants, ",
                          "%0d refusals; %0d ARs; %0d error events; %0d unmatched wakes"
                        },
                        n_rsp,
                        n_hit,
                        n_miss,
                        n_fault,
                        n_itcm,
                        n_hum,
                        n_spec,
                        tcm_grants,
                        tcm_refusals,
                        ar_count.sum(),
                        events_seen,
                        n_spurious_wake
                        ));
endfunction
