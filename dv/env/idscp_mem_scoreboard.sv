// Memory scoreboard: checks AXI4 traffic against a reference memory. A write answered OKAY is
// applied to the reference memory through its strobes and the beat lanes; a read beat answered
// OKAY must return, in its lanes, every byte the reference memory knows (bytes never written
// are not checked). Every response is compared with the response model. A write that ended in
// an error or a reset makes its bytes unknown. Transactions come in completion order; the
// requester's hazard check keeps overlapping transactions from being outstanding together.
class idscp_mem_scoreboard extends idscp_dv_scoreboard;

  mailbox #(idscp_axi_txn) in_mbx;
  idscp_dv_sparse_mem      ref_mem;
  idscp_axi_resp_model     resp_model;
  int unsigned             data_bytes;
  int unsigned             bytes_checked = 0;
  int unsigned             writes        = 0;
  int unsigned             reads         = 0;
  int unsigned             error_resps   = 0;

  function new(string name, int unsigned data_bytes, idscp_axi_resp_model resp_model = null);
    super.new(name);
    this.data_bytes = data_bytes;
    if (resp_model == null) begin
      this.resp_model = new();
    end else begin
      this.resp_model = resp_model;
    end
    in_mbx  = new();
    ref_mem = new();
  endfunction

  function void forget_txn(idscp_axi_txn t);
    bit [63:0] lo;
    bit [63:0] hi;
    idscp_axi_util::txn_range(t.addr, t.size, t.len, t.burst, lo, hi);
    ref_mem.forget(lo, int'(hi - lo));
  endfunction

  function void process(idscp_axi_txn t);
    bit [1:0] exp;
    if (t.aborted) begin
      if (t.is_write) forget_txn(t);
      return;
    end
    exp = resp_model.expected(t);
    if (t.is_write) begin
      writes++;
      if (t.resp.size() == 0) begin
        void'(check(1'b0, $sformatf("write without response: %s", t.convert2string())));
        return;
      end
      void'(check(
          t.resp[0] == exp,
          $sformatf(
              "write response %0d, expected %0d: %s", t.resp[0], exp, t.convert2string())
      ));
      if (t.resp[0] != 2'b00 || exp != 2'b00) begin
        error_resps++;
        forget_txn(t);
        return;
      end
      for (int unsigned b = 0; b < t.num_beats(); b++) begin
        bit [63:0] ba = idscp_axi_util::beat_addr(t.addr, t.size, t.len, t.burst, b);
        bit [ 7:0] lanes = idscp_axi_util::lane_mask(ba, t.size, data_bytes);
        ref_mem.write(idscp_axi_util::bus_word(ba, data_bytes), t.data[b], t.strb[b] & lanes,
                      data_bytes);
      end
    end else begin
      reads++;
      if (!check(
              t.data.size() == t.num_beats(),
              $sformatf(
                  "read returned %0d beats: %s", t.data.size(), t.convert2string())
          )) begin
        return;
      end
      for (int unsigned b = 0; b < t.num_beats(); b++) begin
        bit [63:0] ba = idscp_axi_util::beat_addr(t.addr, t.size, t.len, t.burst, b);
        bit [ 7:0] lanes = idscp_axi_util::lane_mask(ba, t.size, data_bytes);
        bit [63:0] word = idscp_axi_util::bus_word(ba, data_bytes);
        bit [ 1:0] eb = resp_model.expected_beat(t, b);
        void'(check(
            t.resp[b] == eb,
            $sformatf(
                "read beat %0d response %0d, expected %0d: %s",
                b,
                t.resp[b],
                eb,
                t.convert2string())
        ));
        if (t.resp[b] != 2'b00) begin
          error_resps++;
          continue;
        end
        for (int unsigned k = 0; k < data_bytes; k++) begin
          if (lanes[k] && ref_mem.known(word + 64'(k))) begin
            bytes_checked++;
            void'(check(
                t.data[b][8*k+:8] == ref_mem.read_byte(
                    word + 64'(k)
                ),
                $sformatf(
                    "read byte %0h = %02h, expected %02h: %s",
                    word + 64'(k),
                    t.data[b][8*k+:8],
                    ref_mem.read_byte(
                        word + 64'(k)
                    ),
                    t.convert2string())
            ));
          end
        end
      end
    end
  endfunction

  virtual task run();
    idscp_axi_txn t;
    forever begin
      in_mbx.get(t);
      process(t);
    end
  endtask

endclass
