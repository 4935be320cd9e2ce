// Sub-cycle source pulses, ORed with the interrupt agent's sources: a pulse starts a given
// time after a clk_core rising edge and lasts a given time. Pulses are kept away from the
// 100 ps before each rising edge, where the environment samples the pins for the model, so
// the model sees exactly what the synchronizer's first flop samples.
class intc_glitch_driver;

  virtual tb_intc_if        vif;
  bit                [63:0] level    = '0;
  int unsigned              n_pulses = 0;

  function new(virtual tb_intc_if vif);
    this.vif   = vif;
    vif.glitch = '0;
  endfunction

  // start_ps in 100 to 2300 after a rising edge; the pulse may span later edges.
  task pulse(int unsigned s, int unsigned start_ps, int unsigned width_ps);
    @(posedge vif.clk_i);
    #(start_ps * 1ps);
    level[s]   = 1'b1;
    vif.glitch = level;
    #(width_ps * 1ps);
    level[s]   = 1'b0;
    vif.glitch = level;
    n_pulses++;
  endtask

endclass
