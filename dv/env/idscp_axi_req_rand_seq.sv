// Random reads and writes of legal shape inside one address window, sent without waiting so
// that several are outstanding with different IDs.
class idscp_axi_req_rand_seq extends idscp_dv_sequence #(idscp_axi_txn);

  bit [63:0] win_lo;
  bit [63:0] win_hi;
  int unsigned data_bytes = 4;
  int unsigned max_len = 15;
  int unsigned max_id = 3;
  int unsigned write_pct = 50;
  idscp_axi_txn sent[$];

  function new(string name, mailbox#(idscp_axi_txn) out_mbx, bit [63:0] win_lo, bit [63:0] win_hi);
    super.new(name, out_mbx);
    this.win_lo = win_lo;
    this.win_hi = win_hi;
  endfunction

  virtual task body();
    for (int unsigned n = 0; n < num_items; n++) begin
      idscp_axi_rand_txn t = new();
      t.data_bytes  = data_bytes;
      t.win_lo      = win_lo;
      t.win_hi      = win_hi;
      t.max_len     = max_len;
      t.max_id      = max_id;
      t.force_write = ($urandom_range(99) < write_pct) ? 1 : 0;
      if (t.randomize() == 0) begin
        idscp_dv_report::error(name, "randomize() failed");
      end
      sent.push_back(t);
      send(t);
    end
  endtask

endclass
