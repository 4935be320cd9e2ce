// Instruction cache model of tb_frontend at the ic_* port. At each rising edge: an accepted
// request (valid and ready) is checked (aligned, hart in range, hart allowed to fetch) and
// answered in the next cycle: hit = 0 with probability miss_pct, with one ic_wake pulse 1 to
// wake_max cycles after the answer (a newer hit = 0 of the hart moves its wake later); else
// hit = 1 with the program's fetch word, or err for a marked word. With stale_wake_pct, a wake
// still due in the cycle of a newer hit = 0 fires there as well (the front end must ignore it).
// ic_req_ready is low with probability 100 - ready_pct.

int unsigned ready_pct = 85;
int unsigned miss_pct = 8;
int unsigned wake_max = 12;
int unsigned stale_wake_pct = 30;
longint unsigned wake_due[4];
bit stale_wake[4];
int unsigned n_fetch = 0;
int unsigned n_fetch_miss = 0;
int unsigned n_stale = 0;
longint unsigned req_cycles[4];  // requests per hart (for the one-cycle wake check)
logic [3:0] en_q;  // hart_fetch_en, sleep and reset of the previous cycle
logic [3:0] sleep_q;
logic [3:0] rst_q;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    ic_rsp_valid <= 1'b0;
    ic_rsp       <= '0;
    ic_wake      <= '0;
    for (int h = 0; h < 4; h++) begin
      wake_due[h]   = 0;
      stale_wake[h] = 1'b0;
    end
    en_q    <= '0;
    sleep_q <= '0;
    rst_q   <= '1;
  end else begin
    automatic logic [NumHarts-1:0] wake_d = '0;
    ic_rsp_valid <= 1'b0;
    if (ic_req_valid && ic_req_ready) begin
      automatic int h = int'(ic_req.hart);
      automatic bit hit = ($urandom_range(99) >= miss_pct);
      n_fetch++;
      void'(tb_check(
          ic_req.addr[2:0] == 3'b0 && h < NumHarts,
          $sformatf(
              "fetch request %08h of hart %0d: unaligned or hart out of range", ic_req.addr, h)
      ));
      if (h < NumHarts) begin
        void'(tb_check(
            en_q[h] && !(sleep_q[h] && hart_sleep[h]) && !(rst_q[h] && hart_rst[h]),
            $sformatf(
                "fetch of hart %0d with fetch enable %b, sleep %b/%b, reset %b/%b",
                h,
                en_q[h],
                sleep_q[h],
                hart_sleep[h],
                rst_q[h],
                hart_rst[h])
        ));
        req_cycles[h] = cyc;
        ic_rsp_valid <= 1'b1;
        ic_rsp.hart  <= ic_req.hart;
        ic_rsp.hit   <= hit;
        if (hit) begin
          ic_rsp.err <= prog[h].is_err(ic_req.addr);
          ic_rsp.rdata <= prog[h].is_err(
              ic_req.addr
          ) ? {$urandom, $urandom} : prog[h].read_word(
              ic_req.addr
          );
        end else begin
          n_fetch_miss++;
          ic_rsp.err   <= 1'($urandom);
          ic_rsp.rdata <= {$urandom, $urandom};
          // The answer is in cycle cyc + 1; its wake at cyc + 2 or later.
          if (wake_due[h] == cyc + 1 && $urandom_range(99) < stale_wake_pct) begin
            stale_wake[h] = 1'b1;
            n_stale++;
          end
          wake_due[h] = cyc + 1 + $urandom_range(wake_max, 1);
        end
      end
    end else begin
      ic_rsp <= '{
          hart: 2'($urandom),
          hit: 1'($urandom),
          rdata: {$urandom, $urandom},
          err: 1'($urandom)
      };
    end
    for (int h = 0; h < NumHarts; h++) begin
      if (wake_due[h] == cyc + 1 || stale_wake[h]) begin
        wake_d[h] = 1'b1;
        if (wake_due[h] == cyc + 1) wake_due[h] = 0;
        stale_wake[h] = 1'b0;
      end
    end
    ic_wake <= wake_d;
    en_q    <= 4'(hart_fetch_en);
    sleep_q <= 4'(hart_sleep);
    rst_q   <= 4'(hart_rst);
  end
end

always @(negedge clk) begin
  ic_req_ready <= ($urandom_range(99) < ready_pct);
end
