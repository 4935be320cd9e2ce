// APB4 agent (generic requester): driver, monitor and blocking read/write helpers.
class idscp_apb_agent extends idscp_dv_agent;

  idscp_apb_driver  driver;
  idscp_apb_monitor monitor;

  function new(string name, virtual idscp_apb_if vif);
    super.new(name);
    driver  = new({name, ".driver"}, vif);
    monitor = new({name, ".monitor"}, vif);
  endfunction

  virtual task start();
    fork
      driver.run();
      monitor.run();
    join_none
  endtask

  task write(bit [31:0] addr, bit [31:0] data, bit [3:0] strb, output bit slverr);
    idscp_apb_txn t = new();
    t.write = 1'b1;
    t.addr  = addr;
    t.wdata = data;
    t.strb  = strb;
    driver.do_txn(t);
    slverr = t.slverr;
  endtask

  task read(bit [31:0] addr, output bit [31:0] data, output bit slverr);
    idscp_apb_txn t = new();
    t.write = 1'b0;
    t.addr  = addr;
    driver.do_txn(t);
    data   = t.rdata;
    slverr = t.slverr;
  endtask

endclass
