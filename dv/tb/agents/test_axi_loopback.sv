// Self-test of the two AXI4 agents: the requester agent drives random legal bursts with
// several IDs outstanding into the memory agent on the same interface, both with random
// back-pressure, the memory agent reordering across IDs and answering errors in two ranges.
// The memory scoreboard checks every response and every read byte; at the end the scoreboard's
// reference memory must equal the memory agent's storage.
class test_axi_loopback extends idscp_dv_pkg::idscp_dv_test;

  idscp_dv_pkg::idscp_axi_req_agent  req;
  idscp_dv_pkg::idscp_axi_mem_agent  mem;
  idscp_dv_pkg::idscp_mem_scoreboard sb;
  int unsigned                       data_bytes;
  int unsigned                       num_txns;

  function new(virtual idscp_axi_if vif, int unsigned data_bytes, int unsigned num_txns);
    idscp_dv_pkg::idscp_axi_req_cfg rcfg;
    idscp_dv_pkg::idscp_axi_mem_cfg mcfg;
    tb_agents_resp_model            model;
    super.new("test_axi_loopback");
    rcfg = new();
    mcfg = new();
    model = new();
    this.data_bytes = data_bytes;
    this.num_txns = num_txns;
    rcfg.data_bytes = data_bytes;
    rcfg.set_backpressure(70);
    rcfg.max_outstanding = 8;
    mcfg.data_bytes = data_bytes;
    mcfg.set_backpressure(60);
    mcfg.read_latency  = 5;
    mcfg.write_latency = 3;
    mcfg.add_error(64'h3000, 64'h30FF, 2'b11, 1'b1, 1'b1);
    mcfg.add_error(64'h5000, 64'h503F, 2'b10, 1'b1, 1'b1, 1'b1);
    env = new("env");
    req = new("axi_req", vif, rcfg);
    mem = new("axi_mem", vif, mcfg);
    sb = new("mem_sb", data_bytes, model);
    req.driver.done_mbx = sb.in_mbx;
    env.add_agent(req);
    env.add_agent(mem);
    env.add_scoreboard(sb);
  endfunction

  virtual task run();
    idscp_dv_pkg::idscp_axi_req_rand_seq seq;
    env.start();
    // A write-only phase fills the window, then reads and writes mix.
    seq            = new("fill_seq", req.driver.seq_mbx, 64'h2800, 64'h5100);
    seq.data_bytes = data_bytes;
    seq.num_items  = num_txns / 4;
    seq.max_id     = 7;
    seq.write_pct  = 100;
    seq.body();
    seq            = new("rand_seq", req.driver.seq_mbx, 64'h2800, 64'h5100);
    seq.data_bytes = data_bytes;
    seq.num_items  = num_txns - num_txns / 4;
    seq.max_id     = 7;
    seq.body();
    req.driver.wait_idle();
    repeat (20) @(posedge req.driver.vif.clk_i);
    // The scoreboard's reference memory and the agent's storage agree on every written byte.
    foreach (sb.ref_mem.bytes[a]) begin
      void'(check(
          mem.mem.known(
              a
          ) && mem.mem.read_byte(
              a
          ) == sb.ref_mem.bytes[a],
          $sformatf(
              "memory byte %0h: agent %02h, reference %02h",
              a,
              mem.mem.read_byte(
                  a
              ),
              sb.ref_mem.bytes[a])
      ));
    end
    void'(check(
        sb.reads > num_txns / 4 && sb.writes > num_txns / 4,
        $sformatf(
            "too few reads (%0d) or writes (%0d)", sb.reads, sb.writes)
    ));
    void'(check(sb.error_resps > 0, "no error response was exercised"));
    void'(check(
        sb.bytes_checked > 300, $sformatf("only %0d read bytes checked", sb.bytes_checked)
    ));
    void'(check(
        req.monitor.published == num_txns,
        $sformatf(
            "monitor saw %0d of %0d", req.monitor.published, num_txns)
    ));
    idscp_dv_pkg::idscp_dv_report::info(name, $sformatf(
                                        {
                                          "%0d reads, %0d writes, %0d error responses, %0d bytes ",
                                          "checked"
                                        },
                                        sb.reads,
                                        sb.writes,
                                        sb.error_resps,
                                        sb.bytes_checked
                                        ));
  endtask

endclass
