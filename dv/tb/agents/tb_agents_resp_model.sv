// Response model of the AXI4 loopback self-test: the error ranges the memory agent was given
// (DECERR for the whole burst in 0x3000-0x30FF, SLVERR on single read beats in 0x5000-0x503F,
// SLVERR for writes touching that range).
class tb_agents_resp_model extends idscp_dv_pkg::idscp_axi_resp_model;

  function bit in_range(idscp_dv_pkg::idscp_axi_txn t, bit [63:0] lo, bit [63:0] hi);
    for (int unsigned b = 0; b < t.num_beats(); b++) begin
      bit [63:0] a = idscp_dv_pkg::idscp_axi_util::beat_addr(t.addr, t.size, t.len, t.burst, b);
      if (a >= lo && a <= hi) return 1'b1;
    end
    return 1'b0;
  endfunction

  virtual function bit [1:0] expected(idscp_dv_pkg::idscp_axi_txn t);
    if (in_range(t, 64'h3000, 64'h30FF)) return 2'b11;
    if (t.is_write && in_range(t, 64'h5000, 64'h503F)) return 2'b10;
    return 2'b00;
  endfunction

  virtual function bit [1:0] expected_beat(idscp_dv_pkg::idscp_axi_txn t, int unsigned beat);
    bit [63:0] a = idscp_dv_pkg::idscp_axi_util::beat_addr(t.addr, t.size, t.len, t.burst, beat);
    if (in_range(t, 64'h3000, 64'h30FF)) return 2'b11;
    if (a >= 64'h5000 && a <= 64'h503F) return 2'b10;
    return 2'b00;
  endfunction

endclass
