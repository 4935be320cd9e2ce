// Directed test lsu_scrub, written from doc/units/lsu.rst ("Background scrubber"). Per round,
// hart 0 loads a line LD near the end of a page, then LT, the last line of another page (no
// prefetch), in a different set; then no hart touches them. One bit of LT's tag entry ({parity, valid, tag}) and one
// bit of one SECDED code of LD's line (word k, code bit b) are inverted in the RAMs. With the
// scrubber off nothing is reported for one sweep time. Then it is on: each upset must be
// reported within one sweep (4 * Sets reads at most max(INTERVAL, 2) cycles apart on an idle
// port, plus the repeated read after an error) as one event with requester SrcScrub, hart 0:
// tag: ErrSrcDcacheTag, SevCorrectable, address {stored tag, set, 0} (the stored tag carries an
// inverted tag bit), syndrome the way mask; data: ErrSrcDcacheData, SevCorrectable, the byte
// address of word k, syndrome the SECDED syndrome of the code with bit b inverted (from the
// independent code model). Both lines were invalidated: the next load of each reads the line
// from memory again (one more AXI4 read of it) and returns the memory's value (lsu_model).
// lsu_scrub_traffic: lsu_random with the scrubber at its fastest rate (INTERVAL 0): every load
// checked against the model, any event no upset explains fails the test (error scoreboard),
// and the scrubber must have read the arrays.
localparam int unsigned Ways = Cfg.DcacheWays;
localparam int unsigned Sets = Cfg.DcacheBytes / (Cfg.DcacheWays * Cfg.LineBytes);
localparam int unsigned ScrTagW = 32 - $clog2(Sets) - 5;

int unsigned scr_reads = 0;

always @(posedge clk) begin
  if (rst_n && u_dut.u_mem.u_dcache.scr_gnt) scr_reads++;
end

// The tag entry {parity, valid, tag} of a set and way, and one SECDED code of its line.
function automatic bit [ScrTagW+1:0] scr_tag_entry(int w, int unsigned set);
  if (w == 0) return u_dut.u_mem.u_dcache.gen_way[0].u_way.u_tag_ram.u_ram.mem_q[set];
  return u_dut.u_mem.u_dcache.gen_way[Ways-1].u_way.u_tag_ram.u_ram.mem_q[set];
endfunction

function automatic bit [38:0] scr_code(int w, int unsigned set, int unsigned k);
  if (w == 0) return u_dut.u_mem.u_dcache.gen_way[0].u_way.u_data_ram.mem_q[set][k*39+:39];
  return u_dut.u_mem.u_dcache.gen_way[Ways-1].u_way.u_data_ram.mem_q[set][k*39+:39];
endfunction

// Inverts bit b of the tag entry (data = 0) or of the line word (data = 1) at a falling edge.
task automatic scr_flip(bit data, int w, int unsigned set, int unsigned b);
  @(negedge clk);
  if (w == 0) begin
    if (data) begin
      u_dut.u_mem.u_dcache.gen_way[0].u_way.u_data_ram.mem_q[set][b] =
          ~u_dut.u_mem.u_dcache.gen_way[0].u_way.u_data_ram.mem_q[set][b];
    end else begin
      u_dut.u_mem.u_dcache.gen_way[0].u_way.u_tag_ram.u_ram.mem_q[set][b] =
          ~u_dut.u_mem.u_dcache.gen_way[0].u_way.u_tag_ram.u_ram.mem_q[set][b];
    end
  end else begin
    if (data) begin
      u_dut.u_mem.u_dcache.gen_way[Ways-1].u_way.u_data_ram.mem_q[set][b] =
          ~u_dut.u_mem.u_dcache.gen_way[Ways-1].u_way.u_data_ram.mem_q[set][b];
    end else begin
      u_dut.u_mem.u_dcache.gen_way[Ways-1].u_way.u_tag_ram.u_ram.mem_q[set][b] =
          ~u_dut.u_mem.u_dcache.gen_way[Ways-1].u_way.u_tag_ram.u_ram.mem_q[set][b];
    end
  end
endtask

// The way whose tag entry holds line a as valid, or -1.
function automatic int scr_way_of(bit [31:0] a);
  int unsigned set = (a >> 5) % Sets;
  for (int w = 0; w < Ways; w++) begin
    bit [ScrTagW+1:0] t = scr_tag_entry(w, set);
    if (t[ScrTagW] && t[ScrTagW-1:0] == a[31-:ScrTagW]) return w;
  end
  return -1;
endfunction

task automatic test_lsu_scrub();
  idscp_secded_model code_m = idscp_secded_model::create(32);
  issue_pct = 100;
  mem_agent.cfg.read_latency = 5;
  for (int round = 0; round < 6; round++) begin
    bit [31:0] lt = 32'h8031_0FE0 + 32'(round * 32'h2000);
    bit [31:0] ld = lt + 32'h1000 - 32'h20 * 32'(1 + round % 3);
    int unsigned set_t = (lt >> 5) % Sets;
    int unsigned set_d = (ld >> 5) % Sets;
    int unsigned k = $urandom_range(7);
    int unsigned cb = $urandom_range(38);
    int unsigned tb = (round == 0) ? ScrTagW : (round == 1) ? ScrTagW + 1 : $urandom_range(
        ScrTagW - 1
    );
    int unsigned interval = (round < 2) ? 16 : (round == 3) ? 0 : 2 + $urandom_range(12);
    int unsigned gap = (interval < 2) ? 2 : interval;
    int unsigned sweep = 4 * Sets * gap + 8 * gap + 20;
    int wt;
    int wd;
    bit [31:0] tag_addr;
    bit [71:0] code;
    bit [63:0] dec_data;
    bit [7:0] syn;
    bit single;
    bit dbl;
    int unsigned reads_t;
    int unsigned reads_d;
    idscp_err_expect x;
    scrub_en       = 1'b0;
    scrub_interval = 16'(interval);
    // LD first: its prefetches (to the end of its page, whose last line shares LT's set in
    // bringup-min) finish before LT is loaded.
    hart_op[0].push_back(mk(0, LsuLoad, ld + 32'(4 * k), LsuSizeWord, '0));
    wait_hart_done(0);
    repeat (80) @(posedge clk);
    hart_op[0].push_back(mk(0, LsuLoad, lt, LsuSizeWord, '0));
    wait_hart_done(0);
    repeat (40) @(posedge clk);
    wt = scr_way_of(lt);
    wd = scr_way_of(ld);
    void'(tb_check(
        wt >= 0 && wd >= 0, $sformatf("scrub round %0d: lines %08h %08h not cached", round, lt, ld)
    ));
    if (wt < 0 || wd < 0) continue;
    code = 72'(scr_code(wd, set_d, k));
    code[cb] = ~code[cb];
    code_m.decode(code, dec_data, syn, single, dbl);
    scr_flip(1'b0, wt, set_t, tb);
    scr_flip(1'b1, wd, set_d, k * 39 + cb);
    // Scrubber off: nothing is reported (the error scoreboard fails on any event).
    repeat (sweep) @(posedge clk);
    tag_addr = {lt[31:5], 5'b0};
    if (tb < ScrTagW) tag_addr[32-ScrTagW+tb] = ~tag_addr[32-ScrTagW+tb];
    x = err_sb.expect_event(
        ErrSrcDcacheTag,
        SevCorrectable,
        40'(tag_addr),
        sweep + 10,
        $sformatf(
            "scrub round %0d tag bit %0d", round, tb)
    );
    x.check_requester = 1'b1;
    x.requester = '{kind: SrcScrub, hart: '0};
    x.check_syndrome = 1'b1;
    x.syndrome = 8'(1 << wt);
    x = err_sb.expect_event(
        ErrSrcDcacheData,
        SevCorrectable,
        40'(ld + 32'(4 * k)),
        sweep + 10,
        $sformatf(
            "scrub round %0d word %0d code bit %0d", round, k, cb)
    );
    x.check_requester = 1'b1;
    x.requester = '{kind: SrcScrub, hart: '0};
    x.check_syndrome = 1'b1;
    x.syndrome = {1'b0, syn[6:0]};
    @(negedge clk);
    scrub_en = 1'b1;
    repeat (sweep + 12) @(posedge clk);
    void'(tb_check(
        err_sb.pending() == 0,
        $sformatf(
            "scrub round %0d (interval %0d): %0d events not seen within %0d cycles",
            round,
            interval,
            err_sb.pending(),
            sweep)
    ));
    scrub_en = 1'b0;
    // Both lines were invalidated: the next loads read them from memory again.
    reads_t  = lru_reads(lt);
    reads_d  = lru_reads(ld);
    hart_op[0].push_back(mk(0, LsuLoad, lt, LsuSizeWord, '0));
    hart_op[0].push_back(mk(0, LsuLoad, ld + 32'(4 * k), LsuSizeWord, '0));
    wait_hart_done(0);
    repeat (40) @(posedge clk);
    void'(tb_check(
        lru_reads(
            lt
        ) == reads_t + 1 && lru_reads(
            ld
        ) == reads_d + 1,
        $sformatf(
            "scrub round %0d: upset lines not refetched (%0d, %0d reads)",
            round,
            lru_reads(
                lt
            ) - reads_t,
            lru_reads(
                ld
            ) - reads_d)
    ));
  end
endtask

task automatic test_lsu_scrub_traffic(int unsigned ops);
  scrub_en       = 1'b1;
  scrub_interval = 16'd0;
  run_test("lsu_random", ops);
  void'(tb_check(
      scr_reads > 4 * Sets, $sformatf("only %0d scrubber reads under traffic", scr_reads)
  ));
  idscp_dv_report::info("tb_lsu", $sformatf("%0d scrubber reads under traffic", scr_reads));
endtask
