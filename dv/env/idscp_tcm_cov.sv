// Coverage of TCM port conflicts: for each memory (ITCM, DTCM bank 0, bank 1), how many ports
// requested it in one cycle and which port won; anti-starvation grants of the compute core over
// the control core; and the bank reservation: which requester was granted as its holder, a
// fixed partial write held back for a compute holder, a compute holder's time-out, and in the
// ITCM the grants in a compute holder's place (one due to a DTCM holding of cmp_d among them)
// and the fixed group's place turn.
class idscp_tcm_cov;

  int unsigned bank;
  int unsigned num_req;
  int unsigned winner;
  bit          starve_grant;
  int unsigned rsv_bank;
  int unsigned rsv_event;  // 0 cmp_d, 1 cmp_if, 2 scrubber granted as holder; 3 hold; 4 time-out
  // ITCM: 1 a grant in a compute holder's place over a fixed request, 2 one without a fixed
  // request; 3 the place turn owed, 4 paid; 5 the holder granted over a fixed request while the
  // place turn is owed (it binds only grants in the holder's place); 6 a grant in the holder's
  // place due to cmp_d's holding of a DTCM bank's reservation, with no compute holder of the
  // ITCM.
  int unsigned place_event;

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
    cp_place: coverpoint place_event {
      bins place_over_fixed = {1};
      bins place_no_fixed = {2};
      bins place_turn_owed = {3};
      bins place_turn_paid = {4};
      bins holder_past_place_turn = {5};
      bins place_dtcm_holding = {6};
    }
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
    this.rsv_bank    = bank;
    this.rsv_event   = rsv_event;
    this.place_event = 0;
    cg_tcm_rsv.sample();
  endfunction

  // An ITCM place event; the bank and reservation points take no bin from this sample.
  function void sample_place(int unsigned place_event);
    this.rsv_bank    = 3;
    this.rsv_event   = 5;
    this.place_event = place_event;
    cg_tcm_rsv.sample();
  endfunction

endclass
