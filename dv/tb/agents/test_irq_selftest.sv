// Self-test of the interrupt agent against the trivial servicer: random level and edge
// interrupts on 64 sources with random timing; every interrupt raised by the driver must be
// seen once by the monitor and claimed once by the servicer, and every level source must be
// low again at the end.
class test_irq_selftest extends idscp_dv_pkg::idscp_dv_test;

  idscp_dv_pkg::idscp_irq_agent irq;
  int unsigned                  num_txns;
  virtual idscp_irq_if          vif;

  function new(virtual idscp_irq_if vif, bit [63:0] edge_mask, int unsigned num_txns);
    super.new("test_irq_selftest");
    this.vif             = vif;
    this.num_txns        = num_txns;
    irq                  = new("irq", vif);
    irq.driver.edge_mask = edge_mask;
    env                  = new("env");
    env.add_agent(irq);
  endfunction

  virtual task run();
    idscp_dv_pkg::idscp_irq_rand_seq seq;
    env.start();
    seq = new("irq_seq", irq.driver.seq_mbx, 64);
    seq.num_items = num_txns;
    seq.body();
    while (!irq.driver.idle()) @(posedge vif.clk_i);
    repeat (10) @(posedge vif.clk_i);
    for (int i = 0; i < 64; i++) begin
      void'(check(
          irq.monitor.rises[i] == irq.driver.raised[i],
          $sformatf(
              "source %0d: %0d rises seen, %0d raised",
              i,
              irq.monitor.rises[i],
              irq.driver.raised[i])
      ));
      void'(check(
          tb_agents.u_irq_resp.claims[i] == irq.driver.raised[i],
          $sformatf(
              "source %0d: %0d claims, %0d raised",
              i,
              tb_agents.u_irq_resp.claims[i],
              irq.driver.raised[i])
      ));
    end
    void'(check(vif.src == '0, $sformatf("sources still high: %016h", vif.src)));
  endtask

endclass
