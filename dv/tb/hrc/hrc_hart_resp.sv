// Stand-in for one compute hart and its memory side at the hart run controller's ports. The
// hart reports QUIESCED (hart_status.quiesced) once its quiesce request, reset or debug halt
// has lasted quiesce_delay cycles (never with -1). A debug halt (halted) ends when the hart is
// reset. The memory side of the hart is busy for mem_busy more cycles (an outstanding refill or
// access; never done by itself with -1); while hart_cancel is high it drops the hart's state
// after cancel_delay cycles (never with -1) and is idle again.
class hrc_hart_resp;

  int unsigned h;
  int          quiesce_delay = 3;
  int          cancel_delay  = 1;
  bit          halted        = 1'b0;
  int          mem_busy      = 0;
  int unsigned stop_cycles   = 0;  // cycles with issue stopped
  int unsigned cancel_cycles = 0;

  function new(int unsigned h);
    this.h = h;
  endfunction

  // Drives the hart's inputs for the next cycle from the controller's outputs of this one.
  function void drive(virtual tb_hrc_if vif);
    idscp_hart_ctrl_t ctrl;
    ctrl = vif.hart_ctrl[h];
    if (ctrl.rst_req) halted = 1'b0;
    if (ctrl.quiesce_req || ctrl.rst_req || halted) stop_cycles++;
    else stop_cycles = 0;
    if (vif.hart_cancel[h]) begin
      cancel_cycles++;
      if ((cancel_delay >= 0) && (cancel_cycles >= cancel_delay)) mem_busy = 0;
    end else begin
      cancel_cycles = 0;
    end
    if (mem_busy > 0) mem_busy--;
    vif.hart_status[h].quiesced = (quiesce_delay >= 0) && (stop_cycles > quiesce_delay);
    vif.hart_status[h].running  = !ctrl.rst_req && ctrl.fetch_en && !halted;
    vif.hart_status[h].sleeping = 1'b0;
    vif.hart_status[h].halted   = halted;
    vif.ic_idle[h]              = (mem_busy == 0);
    vif.lsu_idle[h]             = (mem_busy == 0);
  endfunction

endclass
