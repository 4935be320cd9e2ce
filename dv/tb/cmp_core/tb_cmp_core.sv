// Idaho-SCP compute-core testbench.
//
// idscp_cmp_core with behavioural models of its neighbours, to the contracts of the
// architecture specification ("Internal interfaces"):
// * instruction cache: ic_req accepted when ic_req_ready (low in a random +stall percent of
//   cycles), response exactly one cycle later; the first fetch of a 32-byte line and a random
//   +ic_miss percent of fetches answer hit = 0 (+ic_cold=0: only the random ones), after
//   which the hart's further fetches miss too until its ic_wake bit pulses 2 to 12 cycles
//   later (never in the cycle of a miss response); err for fetches outside the ITCM
//   and the memory window and for poisoned ITCM words;
// * load-store unit: every request answered one cycle later; a random +lsu_replay percent of
//   requests, and every first issue of a device-window or peripheral access (performed once,
//   its result held for the re-issue), answer replay, with lsu_wake 1 to 8 cycles later;
//   a hart's requests while it waits for its wake replay without side effect; firewall,
//   region, AMO/LR/SC and poison rules of the reference model; LR/SC reservations per hart;
//   8-byte (Zilsd) loads and stores as the load-store unit specification's "Requests of 8
//   bytes" defines them (one access of both words, poison or a bus error in either word faults
//   the whole access, an access fault on the 32-bit register bus); a request of a hart that
//   arrives in the cycle of a replay, fault or FENCE.I completion answered to that hart is
//   discarded without side effect and answered replay ("Request after a replay or fault");
//   a random +lsu_retry percent of memory-window loads, LR and AMOs answer retry (the data-like
//   double-bit error bit: no effect, garbage data, no wake), after which the hart's request
//   of the same cycle is discarded as after a replay;
// * hart control: every hart (or the first +harts=N) released at 0x8000_0000;
// * interrupts: the testbench register of hart h at 0x0200_7000 + 4 * h (bits 3:0 meip, mtip,
//   msip, handover; bits 15:8 the delay in cycles).
// Every hart runs the program (+hex); each retirement is compared with that hart's model and
// written to trace.log. The test passes when every running hart wrote tohost = 1 with no
// mismatch. +test=cmp_rf_parity flips the parity bit of hart 0's x10 and expects the hart to
// stop with an ErrSrcRegfile event while the other harts finish; every register-file
// scrubber event is checked against the upsets the tests made (tb_cmp_rf_scrub_check.svh).
// The tests of restart, debug, triggers, register-file injection and the register-file
// scrubber are in the included test_cmp_*.svh files, the
// directed multi-hart tests (mispredicts on every hart, an interrupt to one hart, fetch_en
// toggling with a hart reset) in test_cmp_mh.svh. The models predict mcycle, minstret and mip
// from this testbench's cycle count and the interrupt lines it drives. The multi-hart random
// programs (cmp_mh_<seed>) give every hart its own block of code, data and instruction mix.
module tb_cmp_core #(
    parameter int unsigned Config = 0
);

  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_model_pkg::*;
  import core_tb_pkg::*;

  localparam idscp_cfg_pkg::idscp_cfg_t Cfg = idscp_cfg_pkg::get_cfg(Config);
  localparam int unsigned NumHarts = Cfg.NumHarts;
  localparam logic [31:0] Tohost = 32'h8001_0000;
  localparam logic [31:0] BootPc = 32'h8000_0000;
  localparam logic [31:0] TbIrqReg = 32'h0200_7000;

  logic                                           clk;
  logic                                           rst_n;

  idscp_hart_ctrl_t   [NumHarts-1:0]              hart_ctrl;
  idscp_hart_status_t [NumHarts-1:0]              hart_status;
  logic               [NumHarts-1:0]              lsu_idle;
  logic                                           ic_req_valid;
  logic                                           ic_req_ready;
  ic_req_t                                        ic_req;
  logic                                           ic_rsp_valid;
  ic_rsp_t                                        ic_rsp;
  logic               [NumHarts-1:0]              ic_wake;
  logic                                           lsu_req_valid;
  lsu_req_t                                       lsu_req;
  logic                                           lsu_rsp_valid;
  lsu_rsp_t                                       lsu_rsp;
  logic               [NumHarts-1:0]              lsu_wake;
  idscp_irq_t         [NumHarts-1:0]              irq;
  idscp_dbg_req_t     [NumHarts-1:0]              dbg_req;
  idscp_dbg_rsp_t     [NumHarts-1:0]              dbg_rsp;
  idscp_dbg_trig_t    [NumHarts-1:0]              trig;
  idscp_dbg_req_t     [NumHarts-1:0]              dbg_drv;  // driven by the debug tests
  idscp_dbg_trig_t    [NumHarts-1:0]              trig_drv;
  idscp_err_inj_t     [NumHarts-1:0]              inj_drv;
  logic               [NumHarts-1:0][NumTrig-1:0] trig_hit;
  idscp_err_inj_t     [NumHarts-1:0]              inj;
  logic               [NumHarts-1:0]              inj_done;
  idscp_trace_t                                   trace;
  logic               [ HartIdW-1:0]              trace_hart;
  idscp_err_event_t                               err;
  idscp_err_event_t   [FeNumErr-1:0]              fe_err;
  logic                                           fe_inj_done;

  idscp_cmp_core #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .hart_ctrl_i    (hart_ctrl),
      .hart_status_o  (hart_status),
      .lsu_hart_idle_i(lsu_idle),
      .lsu_unc_pend_i ('0),
      .lsu_unc_hold_o (),
      .ic_req_valid_o (ic_req_valid),
      .ic_req_ready_i (ic_req_ready),
      .ic_req_o       (ic_req),
      .ic_rsp_valid_i (ic_rsp_valid),
      .ic_rsp_i       (ic_rsp),
      .ic_wake_i      (ic_wake),
      .lsu_req_valid_o(lsu_req_valid),
      .lsu_req_o      (lsu_req),
      .lsu_rsp_valid_i(lsu_rsp_valid),
      .lsu_rsp_i      (lsu_rsp),
      .lsu_wake_i     (lsu_wake),
      .irq_i          (irq),
      .dbg_req_i      (dbg_req),
      .dbg_rsp_o      (dbg_rsp),
      .trig_i         (trig),
      .trig_hit_o     (trig_hit),
      .inj_i          (inj),
      .inj_done_o     (inj_done),
      .trace_o        (trace),
      .trace_hart_o   (trace_hart),
      .err_o          (err),
      .fe_err_o       (fe_err),
      .fe_inj_i       (ErrInjNone),
      .fe_inj_done_o  (fe_inj_done)
  );

  core_tb_args        args;
  idscp_model_complex cpx;
  idscp_model_mem     mem;
  core_scoreboard     sb;
  longint unsigned    cycle;
  int unsigned        run_harts;
  int unsigned        ic_miss_pct;
  int unsigned        lsu_replay_pct;
  int unsigned        lsu_retry_pct;
  bit                 ic_cold;
  bit                 ic_log;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Instruction cache model.
  // ------------------------------------------------------------------------------------------
  bit ic_line_seen[bit        [26:0]];
  bit ic_waiting  [NumHarts];
  int ic_wake_cnt [NumHarts];

  function automatic ic_rsp_t ic_serve(ic_req_t req);
    ic_rsp_t       rsp;
    idscp_region_e region;
    int unsigned   h;
    rsp      = '0;
    h        = 32'(req.hart);
    rsp.hart = req.hart;
    if (ic_waiting[h] || (ic_cold && !ic_line_seen.exists(
            req.addr[31:5]
        )) || chance(
            ic_miss_pct
        )) begin
      ic_line_seen[req.addr[31:5]] = 1'b1;
      // The wake comes at least one cycle after this response, also when the hart is
      // already waiting.
      if (!ic_waiting[h]) begin
        ic_waiting[h]  = 1'b1;
        ic_wake_cnt[h] = $urandom_range(2, 12);
      end else if (ic_wake_cnt[h] < 2) begin
        ic_wake_cnt[h] = 2;
      end
      return rsp;
    end
    rsp.hit = 1'b1;
    region  = mem.region(req.addr);
    if (((region != RegionItcm) && (region != RegionMem)) || mem.in_private(req.addr)) begin
      rsp.err = 1'b1;
      return rsp;
    end
    if ((region == RegionItcm) && mem.is_poisoned(req.addr, 8)) rsp.err = 1'b1;
    for (int i = 0; i < 8; i++) rsp.rdata[8*i+:8] = mem.read_byte({req.addr[31:3], 3'b0} + i);
    return rsp;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ic_req_ready <= 1'b0;
      ic_rsp_valid <= 1'b0;
      ic_rsp       <= '0;
      ic_wake      <= '0;
    end else begin
      ic_rsp_valid <= 1'b0;
      if (ic_req_valid && ic_req_ready) begin
        ic_rsp_t r;
        r = ic_serve(ic_req);
        ic_rsp_valid <= 1'b1;
        ic_rsp       <= r;
        if (ic_log)
          $display(
              "[ic] cycle %0d hart %0d addr %08h hit %0d err %0d",
              cycle,
              ic_req.hart,
              ic_req.addr,
              r.hit,
              r.err
          );
      end
      if (ic_log && (ic_wake != '0)) $display("[ic] cycle %0d wake %b", cycle, ic_wake);
      for (int h = 0; h < NumHarts; h++) begin
        ic_wake[h] <= 1'b0;
        if (ic_waiting[h]) begin
          if (ic_wake_cnt[h] == 0) begin
            ic_wake[h] <= 1'b1;
            ic_waiting[h] = 1'b0;
          end else begin
            ic_wake_cnt[h]--;
          end
        end
      end
      ic_req_ready <= !chance(args.stall_pct);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Load-store unit model.
  // ------------------------------------------------------------------------------------------
  bit                 lsu_waiting                                                       [NumHarts];
  int                 lsu_wake_cnt                                                      [NumHarts];
  bit                 resv_valid                                                        [NumHarts];
  logic        [31:0] resv_addr                                                         [NumHarts];
  bit                 held_valid                                                        [NumHarts];
  lsu_req_t           held_req                                                          [NumHarts];
  lsu_rsp_t           held_rsp                                                          [NumHarts];
  bit                 lsu_rsp_fencei;  // the response of this cycle completes a FENCE.I
  int unsigned        lsu_discards;  // requests discarded behind a flushing response
  int unsigned        lsu_retries;  // responses with the retry bit
  logic        [ 3:0] irq_lines                                                         [NumHarts];
  logic        [ 3:0] irq_pend_lines                                                    [NumHarts];
  int                 irq_pend_delay                                                    [NumHarts];

  function automatic int unsigned size_bytes(lsu_size_e size);
    unique case (size)
      LsuSizeByte: return 1;
      LsuSizeHalf: return 2;
      LsuSizeWord: return 4;
      default:     return 8;
    endcase
  endfunction

  // Memory of the model, also for the 8-byte accesses (two little-endian words).
  function automatic void mem_read_pair(logic [31:0] addr, output logic [31:0] lo,
                                        output logic [31:0] hi);
    lo = mem.read(addr, 4);
    hi = mem.read(addr + 4, 4);
  endfunction

  function automatic void mem_write_pair(logic [31:0] addr, logic [31:0] lo, logic [31:0] hi);
    mem.write(addr, 4, lo);
    mem.write(addr + 4, 4, hi);
  endfunction

  function automatic bit axi_err_any(logic [31:0] addr, int unsigned n);
    return mem.is_axi_err(addr) || ((n == 8) && mem.is_axi_err(addr + 4));
  endfunction

  function automatic void replay_hart(int unsigned h, int unsigned min_wait);
    lsu_waiting[h]  = 1'b1;
    lsu_wake_cnt[h] = $urandom_range(min_wait, 8);
  endfunction

  function automatic void clear_resv(int unsigned h, logic [31:0] addr);
    for (int o = 0; o < NumHarts; o++) begin
      if ((o != h) && resv_valid[o] && (resv_addr[o][31:2] == addr[31:2])) resv_valid[o] = 1'b0;
    end
  endfunction

  function automatic void mem_store(int unsigned h, logic [31:0] addr, int unsigned n,
                                    logic [31:0] data, logic [31:0] data_hi = '0);
    if (n == 8) begin
      mem_write_pair(addr, data, data_hi);
      clear_resv(h, addr + 4);
    end else begin
      mem.write(addr, n, data);
    end
    clear_resv(h, addr);
  endfunction

  // Device-window and peripheral accesses (performed once, at the first issue).
  function automatic lsu_rsp_t device_access(lsu_req_t req);
    lsu_rsp_t    rsp;
    int unsigned n;
    rsp = '0;
    rsp.hart = req.hart;
    n = size_bytes(req.size);
    if ((req.op != LsuLoad) && (req.op != LsuStore)) begin
      rsp.fault = 1'b1;
      return rsp;
    end
    // The 32-bit register bus refuses an 8-byte access.
    if ((mem.region(req.addr) == RegionPeriph) && (n == 8)) begin
      rsp.fault = 1'b1;
      return rsp;
    end
    if (mem.region(req.addr) == RegionPeriph) begin
      int unsigned idx;
      idx = 32'(req.addr[3:2]);
      if ((req.addr[31:4] == TbIrqReg[31:4]) && (idx < NumHarts) && (n == 4)) begin
        if (req.op == LsuStore) begin
          irq_pend_lines[idx] = req.wdata[3:0];
          irq_pend_delay[idx] = int'(req.wdata[15:8]);
        end else begin
          rsp.rdata = {28'h0, irq_lines[idx]};
        end
      end
      return rsp;
    end
    // Device window: one AXI4 beat, 8 bytes for a register pair.
    if (req.op == LsuStore) begin
      if (axi_err_any(req.addr, n)) rsp.fault = 1'b1;
      else if (n == 8) mem_write_pair(req.addr, req.wdata, req.wdata_hi);
      else mem.write(req.addr, n, req.wdata);
    end else begin
      if (axi_err_any(req.addr, n)) rsp.fault = 1'b1;
      if (n == 8) begin
        mem_read_pair(req.addr, rsp.rdata, rsp.rdata_hi);
      end else begin
        rsp.rdata = mem.read(req.addr, n);
        if (req.sign_ext && (n < 4)) rsp.rdata = idscp_model_hart::sext(rsp.rdata, 8 * n);
      end
    end
    return rsp;
  endfunction

  function automatic lsu_rsp_t lsu_serve(lsu_req_t req);
    lsu_rsp_t      rsp;
    idscp_region_e region;
    int unsigned   h;
    int unsigned   n;
    bit            is_load;
    bit            is_write;
    rsp      = '0;
    h        = 32'(req.hart);
    rsp.hart = req.hart;
    n        = size_bytes(req.size);
    if (lsu_waiting[h]) begin
      rsp.replay = 1'b1;
      return rsp;
    end
    if (chance(lsu_replay_pct)) begin
      rsp.replay = 1'b1;
      replay_hart(h, 1);
      return rsp;
    end
    if ((req.op == LsuFence) || (req.op == LsuFenceI)) return rsp;
    region = mem.region(req.addr);
    if ((region == RegionPeriph) || (region == RegionDev)) begin
      if (held_valid[h] && (held_req[h].op == req.op) && (held_req[h].addr == req.addr) &&
          (held_req[h].size == req.size)) begin
        // The re-issue of a replayed instruction carries reissue (compute pipeline page,
        // "Load-store interface"), which the load-store unit requires to give it the result.
        if (!req.reissue) begin
          sb.error($sformatf(
                   "hart %0d: re-issue of the device access at %08h without reissue", h, req.addr));
        end
        held_valid[h] = 1'b0;
        return held_rsp[h];
      end

      held_valid[h] = 1'b1;
      held_req[h]   = req;
      held_rsp[h]   = device_access(req);
      rsp.replay    = 1'b1;
      replay_hart(h, 2);
      return rsp;
    end
    is_load  = (req.op == LsuLoad) || (req.op == LsuLr);
    is_write = !is_load;
    // Firewall and map.
    if ((region == RegionNone) || mem.in_private(
            req.addr
        ) || (is_write && (region == RegionItcm)) ||
            ((req.op inside {LsuLr, LsuSc, LsuAmo}) && (region == RegionItcm))) begin
      rsp.fault = 1'b1;
      return rsp;
    end
    // Uncorrectable data errors and bus errors.
    if ((is_load || (req.op == LsuAmo)) && mem.is_poisoned(req.addr, n)) begin
      rsp.fault  = 1'b1;
      rsp.poison = 1'b1;
      // The data cache drops the line: both words of a register pair are refilled clean.
      if (region == RegionMem) begin
        mem.clear_poison(req.addr);
        if (n == 8) mem.clear_poison(req.addr + 4);
      end
      return rsp;
    end
    if ((req.op == LsuStore) && mem.is_partial(req.addr, n) && mem.is_poisoned(req.addr, n)) begin
      rsp.fault  = 1'b1;
      rsp.poison = 1'b1;
      return rsp;
    end
    if (is_load && (region == RegionMem) && axi_err_any(req.addr, n)) begin
      rsp.fault = 1'b1;
      return rsp;
    end
    // A double-bit error in a clean cache line: the access has no effect, its data are garbage.
    if ((is_load || (req.op == LsuAmo)) && (region == RegionMem) && chance(lsu_retry_pct)) begin
      rsp.retry    = 1'b1;
      rsp.rdata    = $urandom;
      rsp.rdata_hi = $urandom;
      lsu_retries++;
      return rsp;
    end
    unique case (req.op)
      LsuLoad, LsuLr: begin
        if (n == 8) mem_read_pair(req.addr, rsp.rdata, rsp.rdata_hi);
        else rsp.rdata = mem.read(req.addr, n);
        if (req.sign_ext && (n < 4)) rsp.rdata = idscp_model_hart::sext(rsp.rdata, 8 * n);
        if (req.op == LsuLr) begin
          resv_valid[h] = 1'b1;
          resv_addr[h]  = req.addr;
        end
      end
      LsuStore: mem_store(h, req.addr, n, req.wdata, req.wdata_hi);
      LsuSc: begin
        if (resv_valid[h] && (resv_addr[h][31:2] == req.addr[31:2])) begin
          mem_store(h, req.addr, 4, req.wdata);
          rsp.rdata = 32'h0;
        end else begin
          rsp.rdata = 32'h1;
        end
        resv_valid[h] = 1'b0;
      end
      default: begin  // LsuAmo
        logic [31:0] old;
        logic [31:0] b;
        logic [31:0] value;
        old = mem.read(req.addr, 4);
        b   = req.wdata;
        unique case (req.amo)
          AmoSwap: value = b;
          AmoAdd:  value = old + b;
          AmoXor:  value = old ^ b;
          AmoAnd:  value = old & b;
          AmoOr:   value = old | b;
          AmoMin:  value = ($signed(old) < $signed(b)) ? old : b;
          AmoMax:  value = ($signed(old) > $signed(b)) ? old : b;
          AmoMinu: value = (old < b) ? old : b;
          AmoMaxu: value = (old > b) ? old : b;
          default: value = old;
        endcase
        mem_store(h, req.addr, 4, value);
        rsp.rdata = old;
      end
    endcase
    return rsp;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lsu_rsp_valid  <= 1'b0;
      lsu_rsp_fencei <= 1'b0;
      lsu_rsp        <= '0;
      lsu_wake       <= '0;
    end else begin
      lsu_rsp_valid  <= 1'b0;
      lsu_rsp_fencei <= 1'b0;
      if (lsu_req_valid) begin
        lsu_rsp_valid <= 1'b1;
        if (lsu_rsp_valid && (lsu_rsp.hart == lsu_req.hart) &&
            (lsu_rsp.replay || lsu_rsp.retry || lsu_rsp.fault || lsu_rsp_fencei)) begin
          // The response of this cycle flushes the hart: its younger request is discarded.
          lsu_rsp_t d;
          d        = '0;
          d.hart   = lsu_req.hart;
          d.replay = 1'b1;
          lsu_rsp <= d;
          lsu_discards++;
        end else begin
          lsu_rsp_t r;
          r = lsu_serve(lsu_req);
          lsu_rsp        <= r;
          lsu_rsp_fencei <= (lsu_req.op == LsuFenceI) && !r.replay && !r.fault;
        end
      end
      for (int h = 0; h < NumHarts; h++) begin
        lsu_wake[h] <= 1'b0;
        if (lsu_waiting[h]) begin
          if (lsu_wake_cnt[h] == 0) begin
            lsu_wake[h] <= 1'b1;
            lsu_waiting[h] = 1'b0;
          end else begin
            lsu_wake_cnt[h]--;
          end
        end
        if (irq_pend_delay[h] == 0) begin
          irq_lines[h] = irq_pend_lines[h];
          if (ic_log) $display("[irq] cycle %0d hart %0d lines %b", cycle, h, irq_lines[h]);
        end
        if (irq_pend_delay[h] >= 0) irq_pend_delay[h]--;
      end
    end
  end

  always_comb begin
    for (int h = 0; h < NumHarts; h++) begin
      irq[h]          = '0;
      irq[h].meip     = irq_lines[h][0];
      irq[h].mtip     = irq_lines[h][1];
      irq[h].msip     = irq_lines[h][2];
      irq[h].handover = irq_lines[h][3];
      dbg_req[h]      = dbg_drv[h];
      trig[h]         = trig_drv[h];
      inj[h]          = inj_drv[h];
      lsu_idle[h]     = !lsu_waiting[h] && !held_valid[h];
    end
  end

  idscp_irq_t [NumHarts-1:0] irq_hist[4];
  always @(posedge clk) begin
    irq_hist[3] <= irq_hist[2];
    irq_hist[2] <= irq_hist[1];
    irq_hist[1] <= irq_hist[0];
    irq_hist[0] <= irq;
  end

  // ------------------------------------------------------------------------------------------
  // Retirement checking, end of test, watchdog.
  // ------------------------------------------------------------------------------------------
  bit hart_done[NumHarts];
  logic [31:0] hart_result[NumHarts];
  int unsigned rf_events;
  int unsigned rf_event_hart;
  int unsigned rf_event_reg;
  int unsigned retired_after_stop;
  bit parity_injected;
  bit x10_written;
  bit all_done;
  int unsigned rf_expect_reg;  // register the parity event must name
  int unsigned rf_expect_reg2;  // register of a second event (both sources failed), or 0
  int unsigned rf_event_hart2;
  int unsigned rf_event_reg2;
  int unsigned retired_cnt[NumHarts];
  bit fetch_seen[NumHarts];
  int unsigned trig_hit_pulses[NumHarts];
  logic [3:0] trig_hit_seen[NumHarts];
  int unsigned last_wr_rd[NumHarts];  // the hart's latest register write
  logic [31:0] last_wr_val[NumHarts];
  longint unsigned last_wr_cycle[NumHarts];
  bit dbg_checks_done;  // the test's own sequence has finished
  // Last cycle with an execute-stage redirect or branch update of each hart: an instruction
  // with a register parity error (EX three cycles before its error event, MEM two, WB one)
  // must not let a younger instruction of its hart redirect fetch or train the predictor.
  longint unsigned ex_ctl_cycle[NumHarts];
  bit ex_ctl_seen[NumHarts];
  // Last cycle with a load-store request of each hart, and the harts stopped by a parity error.
  longint unsigned lsu_req_cycle[NumHarts];
  bit lsu_req_seen[NumHarts];
  bit rf_stopped[NumHarts];

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      // The models predict mcycle, minstret and mip from this count and these lines.
      for (int h = 0; h < NumHarts; h++) begin
        cpx.cmp[h].irq_sample(irq[h]);
        cpx.cmp[h].now_cycle = cycle;
      end
      if (ic_req_valid && ic_req_ready) fetch_seen[32'(ic_req.hart)] = 1'b1;
      for (int h = 0; h < NumHarts; h++) begin
        if (trig_hit[h] != '0) begin
          trig_hit_pulses[h]++;
          trig_hit_seen[h] = trig_hit_seen[h] | trig_hit[h];
        end
      end
      // A hart redirected from EX (a mispredict) in this cycle must not win the issue slot.
      for (int h = 0; h < NumHarts; h++) begin
        if (u_dut.fe_pop[h] && u_dut.redirect[0].valid && (32'(u_dut.redirect[0].hart) == h)) begin
          sb.error($sformatf(
                   "cycle %0d: hart %0d won an issue slot in its mispredict cycle", cycle, h));
        end
      end
      if (u_dut.redirect[0].valid && (32'(u_dut.redirect[0].hart) < NumHarts)) begin
        ex_ctl_cycle[32'(u_dut.redirect[0].hart)] = cycle;
        ex_ctl_seen[32'(u_dut.redirect[0].hart)]  = 1'b1;
      end
      if (u_dut.bp_update.valid && (32'(u_dut.bp_update.hart) < NumHarts)) begin
        ex_ctl_cycle[32'(u_dut.bp_update.hart)] = cycle;
        ex_ctl_seen[32'(u_dut.bp_update.hart)]  = 1'b1;
      end
      // Nothing leaves the core from a hart stopped by a register parity error: no load-store
      // request from its marked instruction (MEM two cycles before the event) on, and no
      // fetch request from the cycle after the event on (the front end's fetch request is
      // chosen one cycle ahead, so the event's cycle may still carry one of the hart).
      if (lsu_req_valid && (32'(lsu_req.hart) < NumHarts)) begin
        lsu_req_cycle[32'(lsu_req.hart)] = cycle;
        lsu_req_seen[32'(lsu_req.hart)]  = 1'b1;
        if (rf_stopped[32'(lsu_req.hart)]) begin
          sb.error(
              $sformatf(
              "cycle %0d: load-store request of hart %0d after its parity stop", cycle, lsu_req.hart
              ));
        end
      end
      if (ic_req_valid && ic_req_ready && (32'(ic_req.hart) < NumHarts) &&
          rf_stopped[32'(ic_req.hart)]) begin
        sb.error($sformatf(
                 "cycle %0d: fetch request of hart %0d after its parity stop", cycle, ic_req.hart));
      end
      // A read's parity event (requester SrcHart) stops its hart; a scrubber's does not.
      if (err.valid && (err.src == ErrSrcRegfile) && (err.requester.kind == SrcHart) &&
          (32'(err.requester.hart) < NumHarts) && !rf_stopped[32'(err.requester.hart)]) begin
        int unsigned eh;
        eh = 32'(err.requester.hart);
        rf_stopped[eh] = 1'b1;
        if (lsu_req_seen[eh] && (cycle - lsu_req_cycle[eh] <= 2)) begin
          sb.error($sformatf(
                   "cycle %0d: hart %0d: load-store request in cycle %0d, %s",
                   cycle,
                   eh,
                   lsu_req_cycle[eh],
                   "from or behind its instruction with a register parity error"
                   ));
        end
      end
      if (err.valid) begin
        if (err.requester.kind == SrcScrub) begin
          scrub_event_check(err);
        end else if ((err.src == ErrSrcRegfile) && (err.sev == SevUncorrectable)) begin
          rf_events++;
          if (rf_events == 2) begin
            rf_event_hart2 = 32'(err.requester.hart);
            rf_event_reg2  = 32'(err.syndrome[4:0]);
          end else begin
            rf_event_hart = 32'(err.requester.hart);
            rf_event_reg  = 32'(err.syndrome[4:0]);
          end
          if ((rf_event_hart < NumHarts) && ex_ctl_seen[rf_event_hart] &&
              (cycle - ex_ctl_cycle[rf_event_hart] <= 3)) begin
            sb.error($sformatf(
                     "cycle %0d: hart %0d: EX redirect or predictor update in cycle %0d, %s",
                     cycle,
                     rf_event_hart,
                     ex_ctl_cycle[rf_event_hart],
                     "behind its instruction with a register parity error"
                     ));
          end
        end else begin
          sb.error($sformatf(
                   "cycle %0d: unexpected error event src %0d sev %0d", cycle, err.src, err.sev));
        end
      end
      // No predictor array is corrupted here: a predictor parity event or an injection
      // completion is an error.
      for (int k = 0; k < FeNumErr; k++) begin
        if (fe_err[k].valid) begin
          sb.error($sformatf(
                   "cycle %0d: predictor parity event %0d (src %0d, addr %0h) without an upset",
                   cycle,
                   k,
                   fe_err[k].src,
                   fe_err[k].addr
                   ));
        end
      end
      if (fe_inj_done) begin
        sb.error($sformatf("cycle %0d: predictor injection done without arm", cycle));
      end
      if (trace.valid) begin
        int unsigned h;
        h = 32'(trace_hart);
        if (h >= run_harts) begin
          sb.error($sformatf("cycle %0d: retirement of hart %0d, which was not started", cycle, h));
        end else if (!hart_done[h]) begin
          retired_cnt[h]++;
          if (trace.rd_we) begin
            last_wr_rd[h]    = 32'(trace.rd);
            last_wr_val[h]   = trace.rd_wdata;
            last_wr_cycle[h] = cycle;
            rf_scrub_write(h, 32'(trace.rd));
          end
          if (trace.rd_pair_we) rf_scrub_write(h, 32'(trace.rd) + 1);
          trig_learn(h, trace);
          if ((rf_events != 0) && (h == rf_event_hart)) retired_after_stop++;
          if ((h == 0) && !trace.trap && trace.rd_we && (trace.rd == 5'd10) &&
              (trace.rd_wdata == 32'd5)) begin
            x10_written = 1'b1;
          end
          if (!trace.trap && trace.mem_valid && trace.mem_we && (trace.mem_addr == Tohost)) begin
            hart_result[h] = trace.mem_wdata;
          end
          if (trig_check(h, trace)) begin
            // A breakpoint trap of a trigger, checked by the trigger test.
          end else if (sb.check(
                  cpx.cmp[h],
                  trace,
                  irq[h] | irq_hist[0][h] | irq_hist[1][h] | irq_hist[2][h] | irq_hist[3][h],
                  Tohost,
                  cycle
              )) begin
            hart_done[h] = 1'b1;
          end
        end
      end
      all_done = 1'b1;
      for (int h = 0; h < run_harts; h++) begin
        if (!hart_done[h] && !(parity_injected && (rf_events != 0) && (h == 0))) all_done = 0;
      end
      // A parity event with no upset stops a hart that would never finish: end the test (the
      // verdict reports the event).
      if (!parity_injected && (rf_events != 0)) all_done = 1'b1;
      sb.watchdog(cycle, args.max_cycles);
    end
  end

  initial begin : main
    string reason;
    string test_kind;
    args           = new();
    cpx            = new(Config);
    mem            = new(Cfg.ItcmBytes, Cfg.DtcmBytes);
    sb             = new(cpx, "trace.log");
    run_harts      = NumHarts;
    ic_miss_pct    = 5;
    lsu_replay_pct = 10;
    lsu_retry_pct  = 0;
    ic_cold        = 1'b1;
    void'($value$plusargs("harts=%d", run_harts));
    void'($value$plusargs("ic_cold=%d", ic_cold));
    ic_log = $test$plusargs("ic_log");
    void'($value$plusargs("ic_miss=%d", ic_miss_pct));
    void'($value$plusargs("lsu_replay=%d", lsu_replay_pct));
    void'($value$plusargs("lsu_retry=%d", lsu_retry_pct));
    if (run_harts > NumHarts) run_harts = NumHarts;
    cycle = 0;
    rf_events = 0;
    retired_after_stop = 0;
    parity_injected = 1'b0;
    x10_written = 1'b0;
    all_done = 1'b0;
    rf_expect_reg = 10;
    rf_expect_reg2 = 0;
    dbg_checks_done = 1'b1;
    restarts_done = 0;
    mispred_all_cycles = 0;
    mispred_tight_cycles = 0;
    div_kills_waiting = 0;
    div_claims = 0;
    foreach (div_wait_since[y, o]) div_wait_since[y][o] = 1'b0;
    irq_one_raised = 1'b0;
    irq_one_target = 0;
    irq_one_other_min = 32'hFFFF_FFFF;
    toggle_pauses = 0;
    mh_error = "";
    trig_active = 1'b0;
    bp_traps = 0;
    learnt = '0;
    dbg_drv = '0;
    trig_drv = '0;
    inj_drv = '0;
    for (int h = 0; h < NumHarts; h++) begin
      hart_done[h]       = 1'b0;
      hart_result[h]     = '0;
      ic_waiting[h]      = 1'b0;
      lsu_waiting[h]     = 1'b0;
      resv_valid[h]      = 1'b0;
      held_valid[h]      = 1'b0;
      irq_lines[h]       = '0;
      irq_pend_delay[h]  = -1;
      retired_cnt[h]     = 0;
      fetch_seen[h]      = 1'b0;
      trig_hit_pulses[h] = 0;
      trig_hit_seen[h]   = '0;
      ex_ctl_seen[h]     = 1'b0;
      lsu_req_seen[h]    = 1'b0;
      rf_stopped[h]      = 1'b0;
      last_wr_cycle[h]   = 0;
      trig_first[h]      = 1'b0;
      inj_done_cnt[h]    = 0;
      dbg_reg_up[h]      = 1'b0;
      mispred_last[h]    = 0;
      mispred_seen[h]    = 1'b0;
      irq_records[h]     = 0;
      irq_cause_seen[h]  = '0;
      irq_one_base[h]    = 0;
    end
    if (!args.load_program(mem, cpx.mem)) begin
      $display("TEST FAILED: cannot load program +hex=%s", args.hex);
      $finish;
    end
    foreach (cpx.cmp[h]) cpx.cmp[h].reset(BootPc);
    for (int h = 0; h < NumHarts; h++) begin
      hart_ctrl[h]         = '0;
      hart_ctrl[h].rst_req = 1'b1;
      hart_ctrl[h].boot_pc = BootPc;
    end
    // cmp_dbg: hart 0 leaves reset with its halt request already high.
    if (args.test == "cmp_dbg") dbg_drv[0].halt_req = 1'b1;
    // A test name with a suffix (cmp_restart_stress) runs the same sequence.
    test_kind = args.test;
    if (test_kind.len() > 11 && (test_kind.substr(0, 10) == "cmp_restart"))
      test_kind = "cmp_restart";
    if (test_kind inside {"cmp_dbg", "cmp_trig", "cmp_rf_inject", "cmp_restart",
                          "cmp_fetch_toggle", "cmp_rf_scrub", "cmp_dbg_perr", "cmp_stepie"}) begin
      dbg_checks_done = 1'b0;
    end
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    for (int h = 0; h < run_harts; h++) begin
      hart_ctrl[h].rst_req = 1'b0;
      cpx.cmp[h].counters_from(cycle);
    end
    @(posedge clk);
    for (int h = 0; h < run_harts; h++) hart_ctrl[h].fetch_en = 1'b1;
    fork
      begin
        unique case (test_kind)
          "cmp_dbg":       test_dbg();
          "cmp_dbg_perr":  test_dbg_perr();
          "cmp_stepie":    test_stepie();
          "cmp_trig":      test_trig();
          "cmp_rf_inject": test_rf_inject();
          "cmp_rf_scrub":  test_rf_scrub();
          "cmp_restart": begin
            test_restart();
            if (restarts_done != 3) sb.error($sformatf("%0d restarts", restarts_done));
            dbg_checks_done = 1'b1;
          end
          "cmp_irq_one":   test_irq_one();
          "cmp_mispred4":  test_mispred4();
          "cmp_fetch_toggle": begin
            test_fetch_toggle();
            dbg_checks_done = 1'b1;
          end
          default:         ;
        endcase
      end
    join_none
    wait (all_done && dbg_checks_done);
    repeat (10) @(posedge clk);
    sb.close();
    reason = "";
    if (sb.mismatches != 0) begin
      reason = $sformatf("%0d mismatches, first: %s", sb.mismatches, sb.first_error);
    end
    for (int h = 0; h < run_harts; h++) begin
      if ((reason == "") && hart_done[h] && (hart_result[h] != 32'h1)) begin
        reason = $sformatf(
            "hart %0d reported failure: tohost = %08h (check %0d)",
            h,
            hart_result[h],
            hart_result[h] >> 1
        );
      end
    end
    if (reason == "") reason = mh_verdict(test_kind);
    if ((reason == "") && parity_injected) begin
      if (rf_events != ((rf_expect_reg2 != 0) ? 2 : 1)) begin
        reason = $sformatf("%0d register-file parity events", rf_events);
      end else if ((rf_expect_reg2 != 0) &&
                   ((rf_event_hart2 != 0) || (rf_event_reg2 != rf_expect_reg2))) begin
        reason = $sformatf(
            "second parity event names hart %0d x%0d, expected hart 0 x%0d",
            rf_event_hart2,
            rf_event_reg2,
            rf_expect_reg2
        );
      end else if ((rf_event_hart != 0) || (rf_event_reg != rf_expect_reg)) begin
        reason = $sformatf(
            "parity event names hart %0d x%0d, expected hart 0 x%0d",
            rf_event_hart,
            rf_event_reg,
            rf_expect_reg
        );
      end else if (retired_after_stop != 0) begin
        reason =
            $sformatf("hart 0 retired %0d instructions after its parity error", retired_after_stop);
      end else if (!hart_status[0].halted) begin
        reason = "hart 0 does not report halted after its parity error";
      end
    end
    if ((reason == "") && !parity_injected && (rf_events != 0)) begin
      reason = "register-file parity event without injection";
    end
    if (reason == "") reason = rf_verdict(test_kind);
    if (reason == "") reason = scrub_verdict(test_kind);
    if ((reason == "") && (lsu_retry_pct != 0) && (lsu_retries == 0)) begin
      reason = "+lsu_retry given but no load-store response carried retry";
    end
    $display("tb_cmp_core: %0d harts, %0d retirements, %0d interrupts, %0d DUT values, %0d cycles",
             run_harts, sb.records, sb.interrupts, sb.flagged, cycle);
    if (reason == "") $display("TEST PASSED");
    else $display("TEST FAILED: %s", reason);
    $finish;
  end


  `include "tb_cmp_dbg_driver.svh"
  `include "test_cmp_restart.svh"
  `include "test_cmp_dbg.svh"
  `include "test_cmp_dbg_perr.svh"
  `include "test_cmp_stepie.svh"
  `include "test_cmp_trig.svh"
  `include "tb_cmp_rf_scrub_check.svh"
  `include "test_cmp_rf_inject.svh"
  `include "test_cmp_rf_scrub.svh"
  `include "test_cmp_mh.svh"

endmodule
