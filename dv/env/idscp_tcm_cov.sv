// Coverage of TCM port conflicts: for each memory (ITCM, DTCM bank 0, bank 1), how many ports
// requested it in one cycle and which port won, and anti-starvation grants of the compute
// core over the control core.
class idscp_tcm_cov;

  int unsigned bank;
  int unsigned num_req;
  int unsigned winner;
  bit          starve_grant;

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

  function new();
    cg_tcm_conflict = new();
    cg_tcm_starve   = new();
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

endclass
