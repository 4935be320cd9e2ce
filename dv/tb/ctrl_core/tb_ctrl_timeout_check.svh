// Control-core testbench, test ctrl_timeout (included in tb_ctrl_core): the access time-out
// events expected from the program (ctrl_timeout.S), in order: a register read that answers
// late, an AXI4 store and an AXI4 load whose answers come late, four register reads that never
// answer (each abandoned; register accesses between them succeed), and a register read held
// back because all four register tags are owed. Each is an uncorrectable event of the control
// core with syndrome 0xFF and the access address; an accepted access's event is raised mtimeout
// cycles (from the reference model) after the request was accepted, or up to two cycles later.

localparam int unsigned TimeoutExpEvents = 8;

// Expected events in program order: source, address, and whether the access had been accepted
// (its event then comes mtimeout cycles after the acceptance; a request held back times out
// mtimeout cycles after it was first presented, which the core does not show on its port).
function automatic idscp_err_src_e timeout_exp_src(int unsigned i);
  case (i)
    1: return ErrSrcBusWrite;
    2: return ErrSrcBusRead;
    default: return ErrSrcPeriph;
  endcase
endfunction

function automatic logic [31:0] timeout_exp_addr(int unsigned i);
  case (i)
    0: return 32'h0200_7F04;
    1, 2: return 32'h4000_0F00;
    7: return 32'h0200_7300;
    default: return 32'h0200_7F00;
  endcase
endfunction

function automatic bit timeout_exp_accepted(int unsigned i);
  return i != 7;
endfunction

longint unsigned accept_cycle;

// Acceptance of the last register or AXI4 request of the core.
always @(posedge clk) begin
  if (rst_n && ((reg_req_valid && reg_req_ready) || (axi_req.ar_valid && axi_rsp.ar_ready) ||
                (axi_req.aw_valid && axi_rsp.aw_ready))) begin
    accept_cycle = cycle;
  end
end

function automatic void check_timeout_event();
  string           what;
  longint unsigned delay;
  timeout_events++;
  if (timeout_events > TimeoutExpEvents) begin
    sb.error($sformatf("cycle %0d: unexpected time-out event at %010h", cycle, err_timeout.addr));
    return;
  end
  what = $sformatf("time-out event %0d", timeout_events);
  if ((err_timeout.src != timeout_exp_src(
          timeout_events - 1
      )) || (err_timeout.addr != {8'h0, timeout_exp_addr(
          timeout_events - 1
      )}) || (err_timeout.sev != SevUncorrectable) || (err_timeout.syndrome != 8'hFF) ||
          (err_timeout.requester.kind != SrcCtrl)) begin
    sb.error($sformatf(
             "cycle %0d: %s: src %0d addr %010h sev %0d syndrome %02h",
             cycle,
             what,
             err_timeout.src,
             err_timeout.addr,
             err_timeout.sev,
             err_timeout.syndrome
             ));
  end
  // The event is seen one cycle after the edge that counted its last cycle.
  delay = cycle - accept_cycle;
  if (timeout_exp_accepted(
          timeout_events - 1
      ) && ((delay < longint'(cpx.ctrl.mtimeout)) ||
            (delay > longint'(cpx.ctrl.mtimeout) + 2))) begin
    sb.error($sformatf(
             "cycle %0d: %s %0d cycles after acceptance, mtimeout %0d",
             cycle,
             what,
             delay,
             cpx.ctrl.mtimeout
             ));
  end
endfunction

function automatic string timeout_verdict();
  if (timeout_events != TimeoutExpEvents) begin
    return $sformatf("%0d time-out events, expected %0d", timeout_events, TimeoutExpEvents);
  end
  return "";
endfunction
