// Hart-reset driver: the rst_req line of each compute hart from the hart run controller.
// Tests hold a hart in reset for a number of cycles (pulse) or until released (hold/release).
class ctq_rst_driver extends idscp_dv_driver #(idscp_dv_transaction);

  virtual tb_ctq_if vif;
  int               left   [4];
  bit               holding[4];
  int unsigned      pulses      = 0;

  function new(string name, virtual tb_ctq_if vif);
    super.new(name);
    this.vif = vif;
    foreach (left[h]) begin
      left[h] = 0;
      holding[h] = 1'b0;
    end
  endfunction

  function void pulse(int h, int unsigned cycles);
    left[h] = cycles;
    pulses++;
  endfunction

  function void hold(int h, bit on);
    holding[h] = on;
  endfunction

  // At the falling edge, before the harts respond.
  function void drive();
    for (int h = 0; h < 4; h++) begin
      vif.hart_rst[h] = holding[h] || (left[h] > 0);
      if (left[h] > 0) left[h]--;
    end
  endfunction

endclass
