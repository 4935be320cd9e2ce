// Interrupt agent: source driver and monitor.
class idscp_irq_agent extends idscp_dv_agent;

  idscp_irq_driver  driver;
  idscp_irq_monitor monitor;

  function new(string name, virtual idscp_irq_if vif);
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

endclass
