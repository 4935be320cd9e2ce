// Debug-port driver of the compute-core tests (included in tb_cmp_core), to the request rules
// of the debug module page ("Hart control"): halt_req held until halted, resume_req (with
// step) held until halted falls, reg_req held with stable fields until reg_ack and the next
// request no earlier than the cycle after it. Requests change and responses are sampled at
// the falling clock edge. Each task reports a broken rule through the scoreboard.

// Halt request, held until the hart reports halted (at most max_wait cycles).
task automatic dbg_halt(int unsigned h, int unsigned max_wait);
  int unsigned n;
  @(negedge clk);
  dbg_drv[h].halt_req = 1'b1;
  n = 0;
  while (!dbg_rsp[h].halted && (n < max_wait)) begin
    @(negedge clk);
    n++;
  end
  dbg_drv[h].halt_req = 1'b0;
  if (!dbg_rsp[h].halted) sb.error($sformatf("hart %0d: no halt within %0d cycles", h, max_wait));
endtask

// Resume (one instruction with step), held until halted falls.
task automatic dbg_resume(int unsigned h, bit step);
  int unsigned n;
  @(negedge clk);
  dbg_drv[h].resume_req = 1'b1;
  dbg_drv[h].step       = step;
  n                     = 0;
  while (dbg_rsp[h].halted && (n < 20)) begin
    @(negedge clk);
    n++;
  end
  dbg_drv[h].resume_req = 1'b0;
  dbg_drv[h].step       = 1'b0;
  if (dbg_rsp[h].halted) sb.error($sformatf("hart %0d: resume not taken", h));
endtask

// Waits for the hart to report halted by itself (a step or a trigger).
task automatic dbg_wait_halted(int unsigned h, int unsigned max_wait);
  int unsigned n;
  n = 0;
  while (!dbg_rsp[h].halted && (n < max_wait)) begin
    @(negedge clk);
    n++;
  end
  if (!dbg_rsp[h].halted)
    sb.error($sformatf("hart %0d: not halted within %0d cycles", h, max_wait));
endtask

// One abstract register access: presented at the current falling edge, answered by reg_ack
// exactly one cycle later. The request stays up through the acknowledge cycle, where it is
// not taken again, so a following call may present the next word at once (two cycles a
// word, as the context transfer queue's loader does); dbg_reg_idle drops it.
bit dbg_reg_up[NumHarts];  // the request is still up from the previous access

task automatic dbg_reg(int unsigned h, bit we, logic [5:0] addr, logic [31:0] wdata,
                       output logic [31:0] rdata);
  int unsigned n;
  int unsigned expect_n;
  // Presented in the acknowledge cycle of the previous access, it is taken one cycle later.
  expect_n             = dbg_reg_up[h] ? 2 : 1;
  dbg_reg_up[h]        = 1'b1;
  dbg_drv[h].reg_req   = 1'b1;
  dbg_drv[h].reg_we    = we;
  dbg_drv[h].reg_addr  = addr;
  dbg_drv[h].reg_wdata = wdata;
  n                    = 0;
  do begin
    @(negedge clk);
    n++;
  end while (!dbg_rsp[h].reg_ack && (n < 8));
  if (n != expect_n) begin
    sb.error($sformatf("hart %0d: reg_ack %0d cycles after the request of register %0d", h, n, addr
             ));
  end
  rdata = dbg_rsp[h].reg_rdata;
endtask

task automatic dbg_reg_idle(int unsigned h);
  dbg_drv[h].reg_req = 1'b0;
  dbg_reg_up[h]      = 1'b0;
  @(negedge clk);
  if (dbg_rsp[h].reg_ack) sb.error($sformatf("hart %0d: reg_ack taken twice", h));
endtask

// Abstract read with an expected value.
task automatic dbg_expect(int unsigned h, logic [5:0] addr, logic [31:0] exp, string what);
  logic [31:0] v;
  dbg_reg(h, 1'b0, addr, '0, v);
  if (v !== exp) begin
    sb.error(
        $sformatf(
        "hart %0d: abstract read of register %0d (%s) %08h, expected %08h", h, addr, what, v, exp));
  end
endtask
