// icache_itcm_wait: the bounded wait of ITCM fetches (unit page, "ITCM bypass"). Every hart
// fetches random ITCM words only, each word again after the wake of its hit = 0, with a request
// in nearly every cycle; the TCM takes a read only in one cycle of every ItwPeriod (as with a
// control core fetching in the other cycles), so that the harts' turns and the grant cycles
// keep one phase. Besides the model's cycle-by-cycle checks (driver and TCM responder): every
// ITCM hit = 0 is woken within 1 + NumHarts * ItwPeriod cycles (the page's bound with W =
// ItwPeriod, the longest wait of a read presented in every cycle), the hart's next fetch of the
// word after that wake is served, and every hart has at least ItwMinServed words served.
// +reqs=<n> responses (default 6000).
localparam int unsigned ItwPeriod = 4;
localparam int unsigned ItwMinServed = 50;

bit itw_on = 1'b0;
bit itw_c1 = 1'b0;  // a fetch was accepted in the last cycle
int unsigned itw_c1_h;
bit [31:0] itw_c1_addr;
bit itw_pend[4];  // hit = 0 seen, wake not yet
longint unsigned itw_since[4];
bit [31:0] itw_addr[4];
bit itw_retry[4];  // woken: the next fetch of the word must be served
int unsigned itw_served[4];
int unsigned itw_late = 0;
int unsigned itw_retry_bad = 0;
longint unsigned itw_max = 0;
longint unsigned itw_cyc = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    itw_c1 = 1'b0;
  end else if (itw_on) begin
    automatic bit rsp_miss = 1'b0;
    itw_cyc++;
    if (itw_c1 && ic_rsp_valid === 1'b1) begin
      automatic int unsigned h = itw_c1_h;
      if (ic_rsp.hit) begin
        itw_served[h]++;
        if (itw_retry[h] && itw_addr[h] == itw_c1_addr) itw_retry[h] = 1'b0;
      end else begin
        rsp_miss = 1'b1;
        if (itw_retry[h] && itw_addr[h] == itw_c1_addr) begin
          itw_retry_bad++;
          void'(tb_check(
              1'b0,
              $sformatf(
                  "hart %0d: fetch %08h not served again after its wake", h, itw_c1_addr)
          ));
          itw_retry[h] = 1'b0;
        end
        if (!itw_pend[h]) begin
          itw_pend[h]  = 1'b1;
          itw_since[h] = itw_cyc;
          itw_addr[h]  = itw_c1_addr;
        end
      end
    end
    for (int h = 0; h < NumHarts; h++) begin
      // A wake in the cycle of a new hit = 0 of the hart belongs to an earlier answer.
      if (ic_wake[h] === 1'b1 && itw_pend[h] && !(rsp_miss && itw_c1_h == h)) begin
        automatic longint unsigned lat = itw_cyc - itw_since[h];
        if (lat > itw_max) itw_max = lat;
        if (lat > 1 + NumHarts * ItwPeriod) begin
          itw_late++;
          void'(tb_check(
              1'b0,
              $sformatf(
                  "hart %0d: woken %0d cycles after hit = 0 of %08h, bound %0d",
                  h,
                  lat,
                  itw_addr[h],
                  1 + NumHarts * ItwPeriod)
          ));
        end
        itw_pend[h]  = 1'b0;
        itw_retry[h] = 1'b1;
      end
    end
    itw_c1      = ic_req_valid && ic_req_ready;
    itw_c1_h    = int'(ic_req.hart);
    itw_c1_addr = ic_req.addr;
  end
end

task automatic test_icache_itcm_wait();
  int unsigned n_target;
  if (!$value$plusargs("reqs=%d", n_target)) n_target = 6000;
  for (int h = 0; h < 4; h++) begin
    itw_pend[h]   = 1'b0;
    itw_retry[h]  = 1'b0;
    itw_served[h] = 0;
  end
  p_itcm           = 100;
  p_bad            = 0;
  issue_pct        = 100;
  retry_same_pct   = 100;
  spec_issue_pct   = 0;
  tcm_err_pct      = 0;
  tcm_grant_period = ItwPeriod;
  // The walk after reset is over before the window starts.
  while (ic_req_ready !== 1'b1) @(posedge clk);
  itw_on = 1'b1;
  while (n_rsp < n_target) @(posedge clk);
  itw_on = 1'b0;
  for (int h = 0; h < NumHarts; h++) begin
    void'(tb_check(
        itw_served[h] >= ItwMinServed,
        $sformatf(
            "hart %0d: %0d ITCM words served, at least %0d expected",
            h,
            itw_served[h],
            ItwMinServed)
    ));
  end
  idscp_dv_report::info("icache_itcm_wait", $sformatf(
                        {
                          "longest wake %0d cycles (bound %0d); served %0d %0d %0d %0d; ",
                          "%0d entry hits"
                        },
                        itw_max,
                        1 + NumHarts * ItwPeriod,
                        itw_served[0],
                        itw_served[1],
                        itw_served[2],
                        itw_served[3],
                        n_itcm_ent_hit
                        ));
  tcm_grant_period = 0;
endtask
