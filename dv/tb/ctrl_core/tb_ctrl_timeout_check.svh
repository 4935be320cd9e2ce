// Control-core testbench, test ctrl_timeout (included in tb_ctrl_core): the access time-out
// events expected from the program (ctrl_timeout.S), in order: a register read that answers
// late, an AXI4 store and an AXI4 load whose answers come late, a register read that never
// answers. Each is an uncorrectable event of the control core with syndrome 0xFF and the
// access address, raised mtimeout cycles (from the reference model) after the request was
// accepted, or up to two cycles later.

localparam int unsigned TimeoutExpEvents = 4;

localparam idscp_err_src_e [TimeoutExpEvents-1:0] TimeoutExpSrc = {
  ErrSrcPeriph, ErrSrcBusRead, ErrSrcBusWrite, ErrSrcPeriph
};
localparam logic [TimeoutExpEvents-1:0][31:0] TimeoutExpAddr = {
  32'h0200_7F00, 32'h4000_0F00, 32'h4000_0F00, 32'h0200_7F04
};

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
  if ((err_timeout.src != TimeoutExpSrc[timeout_events-1]) ||
      (err_timeout.addr != {8'h0, TimeoutExpAddr[timeout_events-1]}) ||
      (err_timeout.sev != SevUncorrectable) || (err_timeout.syndrome != 8'hFF) ||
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
  if ((delay < longint'(cpx.ctrl.mtimeout)) || (delay > longint'(cpx.ctrl.mtimeout) + 2)) begin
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
