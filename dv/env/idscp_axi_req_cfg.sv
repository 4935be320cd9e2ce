// Configuration of the AXI4 requester agent: bus width, outstanding limit, valid gaps and
// ready back-pressure in percent per cycle, and the address hazard check.
class idscp_axi_req_cfg;

  int unsigned data_bytes      = 4;
  int unsigned max_outstanding = 8;
  int unsigned aw_valid_pct    = 100;  // probability of starting a queued AW in a cycle
  int unsigned w_valid_pct     = 100;  // probability of presenting the next W beat
  int unsigned ar_valid_pct    = 100;
  int unsigned b_ready_pct     = 100;
  int unsigned r_ready_pct     = 100;
  // Hold a transaction while an outstanding one overlaps it and either is a write, so that
  // the order in which the scoreboard applies them is the order the design sees them in.
  bit          hazard_check    = 1'b1;

  function void set_backpressure(int unsigned pct);
    aw_valid_pct = pct;
    w_valid_pct  = pct;
    ar_valid_pct = pct;
    b_ready_pct  = pct;
    r_ready_pct  = pct;
  endfunction

endclass
