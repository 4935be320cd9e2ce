// One AXI4 transaction (read or write burst), as driven by the requester agent or observed by
// a monitor. Widths are the widest of the two ports (64-bit address and data, 8-bit ID); the
// port's real data width is data_bytes. data[i] and strb[i] are beat i as it appears on the
// bus (byte lanes in place); resp holds one entry per read beat, or the B response of a write
// in resp[0]. Sequences randomize the scalars and fill the payload in post_randomize().
class idscp_axi_txn extends idscp_dv_transaction;

  rand bit is_write;
  rand bit [7:0] id;
  rand bit [63:0] addr;
  rand bit [7:0] len;
  rand bit [2:0] size;
  rand bit [1:0] burst;
  bit lock;
  bit [3:0] cache;
  bit [2:0] prot;
  bit [3:0] qos;

  bit [63:0] data[$];
  bit [7:0] strb[$];
  bit [1:0] resp[$];
  bit last[$];

  int unsigned data_bytes = 8;
  bit fill_payload = 1'b1;  // post_randomize() fills data and strb of a write
  bit expect_error = 1'b0;  // set by sequences that send malformed requests

  // Bookkeeping of the agents.
  longint unsigned issue_cycle;
  longint unsigned accept_cycle;
  longint unsigned due_cycle;
  longint unsigned done_cycle;
  bit done;
  bit aborted;  // ended by a reset before its response
  bit aw_sent;

  function new();
    super.new();
  endfunction

  function int unsigned num_beats();
    return int'(len) + 1;
  endfunction

  // Fills a write's data with random bytes and its strobes with every valid lane.
  function void post_randomize();
    if (!fill_payload) return;
    data.delete();
    strb.delete();
    if (!is_write) return;
    for (int unsigned i = 0; i < num_beats(); i++) begin
      data.push_back({$urandom, $urandom});
      strb.push_back(idscp_axi_util::lane_mask(
                     idscp_axi_util::beat_addr(addr, size, len, burst, i), size, data_bytes));
    end
  endfunction

  function idscp_axi_txn copy();
    idscp_axi_txn t = new();
    t.is_write = is_write;
    t.id = id;
    t.addr = addr;
    t.len = len;
    t.size = size;
    t.burst = burst;
    t.lock = lock;
    t.cache = cache;
    t.prot = prot;
    t.qos = qos;
    t.data = data;
    t.strb = strb;
    t.resp = resp;
    t.last = last;
    t.data_bytes = data_bytes;
    t.expect_error = expect_error;
    return t;
  endfunction

  // Worst response of the transaction (write: B; read: any beat).
  function bit [1:0] worst_resp();
    bit [1:0] worst = 2'b00;
    foreach (resp[i]) begin
      if (resp[i] > worst) worst = resp[i];
    end
    return worst;
  endfunction

  virtual function string convert2string();
    return $sformatf(
        "#%0d %s id=%0h addr=%0h len=%0d size=%0d burst=%0d resp=%0d",
        seq_num,
        is_write ? "WR" : "RD",
        id,
        addr,
        len,
        size,
        burst,
        worst_resp()
    );
  endfunction

endclass
