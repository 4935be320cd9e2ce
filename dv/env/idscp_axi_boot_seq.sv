// Boot loading of the TCMs over the subordinate port: the image's bytes are grouped into
// bus-word beats (strobes for the bytes present) and sent as INCR bursts of up to max_beats
// beats that neither cross 4 KB nor leave a run of consecutive words, several outstanding.
// With verify set, every burst is read back and compared with the image.
class idscp_axi_boot_seq extends idscp_dv_sequence #(idscp_axi_txn);

  idscp_hex_image      image;
  idscp_axi_req_driver driver;
  int unsigned         data_bytes = 4;
  int unsigned         max_beats  = 16;
  int unsigned         num_ids    = 4;
  bit                  verify     = 1'b0;
  int unsigned         errors     = 0;
  int unsigned         bursts     = 0;

  function new(string name, idscp_axi_req_driver driver, idscp_hex_image image);
    super.new(name, driver.seq_mbx);
    this.driver = driver;
    this.image  = image;
  endfunction

  function idscp_axi_txn new_burst(bit [63:0] addr);
    idscp_axi_txn t = new();
    t.is_write     = 1'b1;
    t.id           = 8'(bursts % num_ids);
    t.addr         = addr;
    t.len          = 8'hFF;  // counts up from 0 as beats are added
    t.size         = 3'($clog2(data_bytes));
    t.burst        = 2'b01;
    t.data_bytes   = data_bytes;
    t.fill_payload = 1'b0;
    bursts++;
    return t;
  endfunction

  virtual task body();
    bit              [63:0] words                         [$];
    idscp_axi_txn           writes                        [$];
    idscp_axi_txn           t;
    longint unsigned        a;
    bit              [63:0] mask = ~(64'(data_bytes) - 1);
    // Distinct bus words of the image, ascending.
    if (image.bytes.first(a) != 0) begin
      do begin if (words.size() == 0 || words[$] != (64'(a) & mask)) words.push_back(64'(a) & mask);
          end while (image.bytes.next(a) != 0);
    end
    t = null;
    foreach (words[i]) begin
      bit [63:0] data = '0;
      bit [ 7:0] strb = '0;
      for (int unsigned b = 0; b < data_bytes; b++) begin
        if (image.bytes.exists(longint'(words[i] + 64'(b))) != 0) begin
          data[8*b+:8] = image.bytes[longint'(words[i]+64'(b))];
          strb[b] = 1'b1;
        end
      end
      if (t != null && (words[i] != t.addr + 64'(t.data.size() * data_bytes) ||
                        t.data.size() == max_beats || words[i][11:0] == 12'h000)) begin
        writes.push_back(t);
        t = null;
      end
      if (t == null) t = new_burst(words[i]);
      t.data.push_back(data);
      t.strb.push_back(strb);
      t.len = 8'(t.data.size() - 1);
    end
    if (t != null) writes.push_back(t);
    foreach (writes[i]) send(writes[i]);
    driver.wait_idle();
    foreach (writes[i]) begin
      if (writes[i].aborted || writes[i].resp[0] != 2'b00) begin
        errors++;
        idscp_dv_report::error(name, $sformatf("boot write failed: %s", writes[i].convert2string()
                               ));
      end
    end
    if (!verify) return;
    foreach (writes[i]) begin
      idscp_axi_txn r = writes[i].copy();
      r.is_write = 1'b0;
      r.data.delete();
      r.strb.delete();
      r.resp.delete();
      driver.do_txn(r);
      for (int unsigned b = 0; b < writes[i].num_beats(); b++) begin
        bit [63:0] lanes = '0;
        for (int unsigned k = 0; k < 8; k++) begin
          if (writes[i].strb[b][k]) lanes[8*k+:8] = 8'hFF;
        end
        if (r.resp.size() <= b || r.resp[b] != 2'b00 ||
            ((r.data[b] ^ writes[i].data[b]) & lanes) != 0) begin
          errors++;
          idscp_dv_report::error(
              name, $sformatf("boot read-back mismatch at %0h", writes[i].addr + 64'(b * data_bytes)
              ));
        end
      end
    end
  endtask

endclass
