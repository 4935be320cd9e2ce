// Control-core testbench, test ctrl_trig (included in tb_ctrl_core): the trigger
// configuration the program writes to the testbench trigger registers reaches the reference
// model when the store retires; at the end, every breakpoint trap that is not an EBREAK and
// every halt must have come with a trigger hit pulse, and the counts must be the program's.

// The program's triggers: breakpoint exceptions (execute, load, half-word load, store) and
// enter-debug halts (execute, load); see ctrl_trig.S.
localparam int unsigned TrigExpTraps = 4;
localparam int unsigned TrigExpHalts = 2;

function automatic void follow_trig(idscp_trace_t rec);
  int unsigned t;
  if (rec.trap || !rec.mem_valid || !rec.mem_we) return;
  if ((rec.mem_addr < TbTrigReg) || (rec.mem_addr >= TbTrigReg + 32'h20)) return;
  t = int'(rec.mem_addr[4:3]);
  if (rec.mem_addr[2]) cpx.ctrl.set_trigger(t, cpx.ctrl.trig_addr[t], rec.mem_wdata);
  else cpx.ctrl.set_trigger(t, rec.mem_wdata, {27'h0, cpx.ctrl.trig_ctrl[t]});
endfunction

function automatic string trig_verdict();
  if (trig_traps != TrigExpTraps) begin
    return $sformatf("%0d trigger breakpoint traps, expected %0d", trig_traps, TrigExpTraps);
  end
  if (host_halts != TrigExpHalts) begin
    return $sformatf("%0d trigger halts, expected %0d", host_halts, TrigExpHalts);
  end
  if (hit_pulses != trig_traps + host_halts) begin
    return $sformatf("%0d trigger hits for %0d traps and %0d halts", hit_pulses, trig_traps,
                     host_halts);
  end
  return "";
endfunction
