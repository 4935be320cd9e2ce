// Functional coverage of one AXI4 port: transaction kinds, burst types, lengths, sizes and
// responses (with plain crosses), back-pressure per channel and outstanding depth. Sampled by
// idscp_axi_monitor. Read from the coverage data file (--coverage-user), not get_coverage().
class idscp_axi_cov;

  bit                is_write;
  bit          [1:0] burst;
  bit          [1:0] resp;
  bit          [7:0] len;
  bit          [2:0] size;
  int unsigned       channel;
  int unsigned       outstanding;

  covergroup cg_axi_txn;
    cp_dir: coverpoint is_write {bins read = {1'b0}; bins write = {1'b1};}
    cp_burst: coverpoint burst {bins fixed = {2'b00}; bins incr = {2'b01}; bins wrap = {2'b10};}
    cp_resp: coverpoint resp {bins okay = {2'b00}; bins slverr = {2'b10}; bins decerr = {2'b11};}
    cp_len: coverpoint len {
      bins single = {0};
      bins beats_2_4 = {[1 : 3]};
      bins beats_5_8 = {[4 : 7]};
      bins beats_9_16 = {[8 : 15]};
      bins beats_long = {[16 : 255]};
    }
    cp_size: coverpoint size {
      bins bytes_1 = {0}; bins bytes_2 = {1}; bins bytes_4 = {2}; bins bytes_8 = {3};
    }
    x_dir_burst: cross cp_dir, cp_burst;
    x_dir_resp: cross cp_dir, cp_resp;
    x_dir_size: cross cp_dir, cp_size;
  endgroup

  // One sample per cycle in which a channel's valid waits for its ready.
  covergroup cg_axi_stall;
    cp_channel: coverpoint channel {
      bins aw = {0}; bins w = {1}; bins b = {2}; bins ar = {3}; bins r = {4};
    }
  endgroup

  // Transactions outstanding when a new address is accepted.
  covergroup cg_axi_outstanding;
    cp_outstanding: coverpoint outstanding {
      bins one = {1};
      bins two_three = {[2 : 3]};
      bins four_seven = {[4 : 7]};
      bins eight_more = {[8 : 1000]};
    }
  endgroup

  function new();
    cg_axi_txn = new();
    cg_axi_stall = new();
    cg_axi_outstanding = new();
  endfunction

  function void sample_txn(idscp_axi_txn t);
    is_write = t.is_write;
    burst    = t.burst;
    resp     = t.worst_resp();
    len      = t.len;
    size     = t.size;
    cg_axi_txn.sample();
  endfunction

  function void sample_stall(int unsigned ch);
    channel = ch;
    cg_axi_stall.sample();
  endfunction

  function void sample_outstanding(int unsigned n);
    outstanding = n;
    cg_axi_outstanding.sample();
  endfunction

endclass
