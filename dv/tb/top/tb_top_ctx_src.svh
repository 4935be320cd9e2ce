// Top-level testbench, included in module tb_top: the firmware's ordering rule for the context
// transfer queue's source buffer, checked in every test (the context transfer queue page,
// "Source reader"). A hand-over with CONFIG.SRC reads its COUNT words from SRC_ADDR upward,
// from the cycle after the CONFIG write is accepted, while the writer of the buffer goes on:
// every word must be written before the CONFIG write and must not change until STATUS.BUSY
// falls. A write after the CONFIG write races with the reader, and its outcome depends on the
// register latency of the control core (one crossbar cycle more changed it in top_rst_rand).
// Read-only probes: the queue's start of a hand-over (its configuration and SRC_ADDR as taken
// at the start) and its BUSY, and every write or AMO accepted at the TCM subsystem's data
// ports (control core, compute load-store unit, the AXI4 subordinate's port). A write whose
// enabled bytes touch a word of the busy hand-over's buffer is an error with its cycle, port,
// address and the hand-over's start cycle.
// End line: source-reader hand-overs seen and buffer writes found.

int unsigned            ctxsrc_handovers = 0;
int unsigned            ctxsrc_errors = 0;
bit                     ctxsrc_active = 1'b0;
logic            [31:2] ctxsrc_base = '0;
int unsigned            ctxsrc_words = 0;
longint unsigned        ctxsrc_start_cycle = 0;

// Whether an accepted TCM write (64-bit lane, byte enables) touches a word of the buffer.
function automatic bit ctxsrc_hit(idscp_tcm_req_t q);
  logic [31:2] word;
  if (!q.we && q.amo == AmoNone) return 1'b0;
  for (int unsigned w = 0; w < TcmBeW / 4; w++) begin
    if (q.be[4*w+:4] == '0) continue;
    word = {q.addr[31:3], 1'(w)};
    if (word >= ctxsrc_base && word < ctxsrc_base + 30'(ctxsrc_words)) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic void ctxsrc_check(string port, bit fire, idscp_tcm_req_t q);
  if (!fire || !ctxsrc_hit(q)) return;
  ctxsrc_errors++;
  idscp_dv_report::error("top", $sformatf(
                         {
                           "ctx_src: %s write to %08h (be %02h) at cycle %0d into the source ",
                           "buffer %08h..+%0d words of the hand-over started at cycle %0d, ",
                           "still busy"
                         },
                         port,
                         q.addr,
                         q.be,
                         cycle,
                         {
                           ctxsrc_base, 2'b00
                         },
                         ctxsrc_words,
                         ctxsrc_start_cycle
                         ));
endfunction

always @(posedge clk_core) begin
  if (running) begin
    // Writes of this cycle against the hand-over started in an earlier cycle and still busy.
    if (ctxsrc_active && u_dut.u_ctq.busy) begin
      ctxsrc_check("control-core", u_dut.ctrl_d_req_valid && u_dut.ctrl_d_req_ready,
                   u_dut.ctrl_d_req);
      ctxsrc_check("compute", u_dut.cmp_d_req_valid && u_dut.cmp_d_req_ready, u_dut.cmp_d_req);
      ctxsrc_check("subordinate-port", u_dut.tcm_sub_req_valid && u_dut.tcm_sub_req_ready,
                   u_dut.tcm_sub_req);
    end
    if (!u_dut.u_ctq.busy) ctxsrc_active = 1'b0;
    // A hand-over starts at the end of the cycle that accepts its CONFIG write.
    if (u_dut.u_ctq.start) begin
      ctxsrc_active = u_dut.u_ctq.cfg_new.src;
      if (u_dut.u_ctq.cfg_new.src) begin
        ctxsrc_base        = u_dut.u_ctq.src_addr;
        ctxsrc_words       = 32'(u_dut.u_ctq.cfg_new.count);
        ctxsrc_start_cycle = cycle;
        ctxsrc_handovers++;
      end
    end
  end
end

function automatic void ctx_src_end_checks();
  if (ctxsrc_handovers != 0) checks++;
  idscp_dv_report::info("top", $sformatf(
                        "ctx_src: %0d source-reader hand-overs, %0d writes into a busy buffer",
                        ctxsrc_handovers,
                        ctxsrc_errors
                        ));
endfunction
