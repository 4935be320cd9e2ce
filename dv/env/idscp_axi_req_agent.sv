// AXI4 requester agent for the design's 32-bit subordinate port: the driver, a passive monitor
// with coverage, and blocking single-word helpers for register access and boot loading.
class idscp_axi_req_agent extends idscp_dv_agent;

  idscp_axi_req_cfg          cfg;
  idscp_axi_req_driver       driver;
  idscp_axi_monitor          monitor;
  bit                  [7:0] helper_id = 8'h0;

  function new(string name, virtual idscp_axi_if vif, idscp_axi_req_cfg cfg = null);
    super.new(name);
    if (cfg == null) begin
      this.cfg = new();
    end else begin
      this.cfg = cfg;
    end
    driver  = new({name, ".driver"}, vif, this.cfg);
    monitor = new({name, ".monitor"}, vif, this.cfg.data_bytes);
  endfunction

  virtual task start();
    fork
      driver.run();
      monitor.run();
    join_none
  endtask

  // A single-beat transaction of the bus width at a bus-aligned address.
  function idscp_axi_txn single(bit is_write, bit [63:0] addr, bit [63:0] data, bit [7:0] strb);
    idscp_axi_txn t = new();
    t.is_write   = is_write;
    t.id         = helper_id;
    t.addr       = addr;
    t.len        = 8'd0;
    t.size       = 3'($clog2(cfg.data_bytes));
    t.burst      = 2'b01;
    t.data_bytes = cfg.data_bytes;
    if (is_write) begin
      t.data.push_back(data);
      t.strb.push_back(strb);
    end
    return t;
  endfunction

  task write_word(bit [63:0] addr, bit [63:0] data, bit [7:0] strb, output bit [1:0] resp);
    idscp_axi_txn t = single(1'b1, addr, data, strb);
    driver.do_txn(t);
    resp = t.aborted ? 2'b10 : t.resp[0];
  endtask

  task read_word(bit [63:0] addr, output bit [63:0] data, output bit [1:0] resp);
    idscp_axi_txn t = single(1'b0, addr, '0, '0);
    driver.do_txn(t);
    data = (t.data.size() > 0) ? t.data[0] : '0;
    resp = (t.aborted || t.resp.size() == 0) ? 2'b10 : t.resp[0];
  endtask

  virtual function void final_check();
    if (driver.outstanding() != 0) begin
      idscp_dv_report::error(name, $sformatf(
                             "%0d transactions still open at the end", driver.outstanding()));
    end
  endfunction

endclass
