// Coverage of TCM port conflicts: for each memory (ITCM, DTCM bank 0, bank 1), how many ports
// requested it in one cycle and which port won; anti-starvation grants of the compute core over
// the control core; and the bank reservation: which requester was granted as its holder, a
// fixed partial write held back for a compute holder, a compute holder's time-out.
class idscp_tcm_cov;

  int unsigned bank;
  int unsigned num_req;
  int unsigned winner;
  bit          starve_grant;
  int unsigned rsv_bank;
  int unsigned rsv_event;  // 0 cmp_d, 1 cmp_if, 2 scrubber granted as holder; 3 hold; 4 time-out

  covergroup cg_tcm_conflict;
    cp_bank: coverpoint bank {bins itcm = {0}; bins bank0 = {1}; bins bank1 = {2};}
    cp_num_req: coverpoint num_req {bins two = {2}; bins three = {3}; bins more = {[4 : 5]};}
    cp_winner: coverpoint winner {
      bins port0 = {0}; bins port1 = {1}; bins port2 = {2}; bins port3 = {3}; bins port4 = {4};
    }
    x_bank_winner: cross cp_bank, cp_winner;
    x_bank_num: cross cp_bank, cp_num_req;
  endgroup

  covergroup cg_tcm_starve;
    cp_starve: coverpoint starve_grant {bins compute_over_ctrl = {1'b1};}
  endgroup

  covergroup cg_tcm_rsv;
    cp_bank: coverpoint rsv_bank {bins itcm = {0}; bins bank0 = {1}; bins bank1 = {2};}
    cp_event: coverpoint rsv_event {
      bins cmp_d_holder = {0};
      bins cmp_if_holder = {1};
      bins scrub_holder = {2};
      bins rmw_hold = {3};
      bins holder_timeout = {4};
    }
    x_bank_event: cross cp_bank, cp_event;
  endgroup

  function new();
    cg_tcm_conflict = new();
    cg_tcm_starve   = new();
    cg_tcm_rsv      = new();
  endfunction

  function void sample_conflict(int unsigned bank, int unsigned num_req, int unsigned winner);
    this.bank    = bank;
    this.num_req = num_req;
    this.winner  = winner;
    cg_tcm_conflict.sample();
  endfunction

  function void sample_starve();
    starve_grant = 1'b1;
    cg_tcm_starve.sample();
  endfunction

  function void sample_rsv(int unsigned bank, int unsigned rsv_event);
    this.rsv_bank  = bank;
    this.rsv_event = rsv_event;
    cg_tcm_rsv.sample();
  endfunction

endclass
