// Return-address stacks of one compute hart, with entry parity.
//
// Three circular stacks of Entries return addresses, each entry stored with an even-parity
// bit: the speculative stack (aligner), the resolved stack (calls and returns resolved in
// execute) and the committed stack (those that left writeback). restore_res_i (the cycle after
// an execute redirect) copies the resolved stack into the speculative one; restore_cmt_i (the
// cycle after a writeback redirect) copies the committed stack into both others (wins). A
// copy includes the source's update of the same cycle. A push on a full stack overwrites the
// oldest entry, a pop of an empty stack leaves it empty, push and pop together replace the top.
// clear_i (hart reset) empties all three. Checks, from the stored bits: a pop reads the top,
// and a bad top is not offered (valid_o low) and reported; a restore checks the source from
// its top down to its count and cuts the count of the source and its copies at the first bad
// entry, which it reports. err_valid_o (at most one check per cycle) names the stack by its
// syndrome and the entry by its index, in the cycle of the check. spec_inj_i inverts bits of
// the entry written by this cycle's speculative push. Updates take effect on the next edge;
// top_o and valid_o come from flops through the pointer select and the parity trees.
module idscp_cmp_fe_ras
  import idscp_cmp_pkg::*;
  import idscp_cmp_frontend_pkg::*;
#(
    parameter int unsigned Entries = 4,
    // Derived, do not override
    parameter int unsigned PtrW    = (Entries > 1) ? $clog2(Entries) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,           // hart reset: empty every stack
    // Speculative stack (aligner)
    input  logic                  spec_push_i,
    input  logic                  spec_pop_i,
    input  logic       [    31:1] spec_push_addr_i,
    input  ras_entry_t            spec_inj_i,        // bits inverted in the pushed entry
    output logic       [    31:1] top_o,             // top of the speculative stack
    output logic                  valid_o,           // not empty, and the top's parity is good
    // Resolved stack (registered branch update from execute)
    input  logic                  res_push_i,
    input  logic                  res_pop_i,
    input  logic       [    31:1] res_push_addr_i,
    // Committed stack (branch update past writeback)
    input  logic                  cmt_push_i,
    input  logic                  cmt_pop_i,
    input  logic       [    31:1] cmt_push_addr_i,
    // Repair
    input  logic                  restore_res_i,     // speculative <= resolved
    input  logic                  restore_cmt_i,     // speculative, resolved <= committed (wins)
    // Parity check failed in this cycle: the stack (FeErrSynRas*) and the entry
    output logic                  err_valid_o,
    output logic       [     7:0] err_syndrome_o,
    output logic       [PtrW-1:0] err_entry_o
);

  `include "idscp_assert.svh"

  localparam int unsigned CntW = $clog2(Entries + 1);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Entries - 1);
  localparam logic [CntW-1:0] FullCnt = CntW'(Entries);

  `IDSCP_PARAM_CHECK(gen_entries_check, Entries >= 1, "idscp_cmp_fe_ras: Entries must be >= 1")
  `IDSCP_PARAM_CHECK(gen_ptr_check, PtrW == ((Entries > 1) ? $clog2(Entries) : 1),
                     "idscp_cmp_fe_ras: PtrW is derived and must not be overridden")

  typedef struct packed {
    ras_entry_t [Entries-1:0] stk;
    logic [PtrW-1:0]          ptr;  // top entry
    logic [CntW-1:0]          cnt;  // valid entries
  } ras_stack_t;

  // Result of a restore's check: the first bad entry from the top and the count that keeps
  // only the entries above it.
  typedef struct packed {
    logic            found;
    logic [PtrW-1:0] idx;
    logic [CntW-1:0] cnt;
  } ras_cut_t;

  ras_stack_t spec_q;
  ras_stack_t spec_op;  // after this cycle's push or pop
  ras_stack_t spec_d;
  ras_stack_t res_q;
  ras_stack_t res_op;
  ras_stack_t res_d;
  ras_stack_t cmt_q;
  ras_stack_t cmt_op;
  ras_stack_t cmt_d;

  function automatic logic [PtrW-1:0] ptr_inc(logic [PtrW-1:0] ptr);
    return (ptr == LastPtr) ? '0 : ptr + 1'b1;
  endfunction

  function automatic logic [PtrW-1:0] ptr_dec(logic [PtrW-1:0] ptr);
    return (ptr == '0) ? LastPtr : ptr - 1'b1;
  endfunction

  // One push, pop or replace of the top.
  function automatic ras_stack_t stack_op(ras_stack_t s, logic push, logic pop, ras_entry_t e);
    ras_stack_t r;
    r = s;
    if (push && pop && (s.cnt != '0)) begin
      r.stk[s.ptr] = e;
    end else if (push) begin
      r.ptr        = ptr_inc(s.ptr);
      r.stk[r.ptr] = e;
      if (s.cnt != FullCnt) begin
        r.cnt = s.cnt + 1'b1;
      end
    end else if (pop && (s.cnt != '0)) begin
      r.ptr = ptr_dec(s.ptr);
      r.cnt = s.cnt - 1'b1;
    end
    return r;
  endfunction

  // The entry that stack_op writes (one-hot, or none).
  function automatic logic [Entries-1:0] op_written(logic [PtrW-1:0] ptr, logic [CntW-1:0] cnt,
                                                    logic push, logic pop);
    logic [Entries-1:0] m;
    m = '0;
    if (push && pop && (cnt != '0)) begin
      m[ptr] = 1'b1;
    end else if (push) begin
      m[ptr_inc(ptr)] = 1'b1;
    end
    return m;
  endfunction

  // Check of a stack from its top down to its count, for a restore.
  function automatic ras_cut_t first_bad(logic [PtrW-1:0] ptr, logic [CntW-1:0] cnt,
                                         logic [Entries-1:0] bad);
    ras_cut_t            r;
    logic     [PtrW-1:0] idx;
    r.found = 1'b0;
    r.idx   = '0;
    r.cnt   = cnt;
    idx     = ptr;
    for (int unsigned d = 0; d < Entries; d++) begin
      if (!r.found && (d < 32'(cnt)) && bad[idx]) begin
        r.found = 1'b1;
        r.idx   = idx;
        r.cnt   = CntW'(d);
      end
      idx = ptr_dec(idx);
    end
    return r;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Parity of the stored entries: one tree per entry, from the flops
  // ------------------------------------------------------------------------------------------
  ras_entry_t               spec_entry;
  ras_entry_t               res_entry;
  ras_entry_t               cmt_entry;
  logic       [Entries-1:0] spec_bad;
  logic       [Entries-1:0] res_bad;
  logic       [Entries-1:0] cmt_bad;
  logic       [Entries-1:0] res_op_bad;  // after this cycle's update (a written entry is good)
  logic       [Entries-1:0] cmt_op_bad;
  ras_cut_t                 res_cut;
  ras_cut_t                 cmt_cut;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      spec_bad[e] = ^spec_q.stk[e];
      res_bad[e]  = ^res_q.stk[e];
      cmt_bad[e]  = ^cmt_q.stk[e];
    end
  end

  // Pushed entries carry the parity of their address; the injection inverts stored bits.
  assign spec_entry = ras_entry_t'{par: ^spec_push_addr_i, addr: spec_push_addr_i} ^ spec_inj_i;
  assign res_entry  = ras_entry_t'{par: ^res_push_addr_i, addr: res_push_addr_i};
  assign cmt_entry  = ras_entry_t'{par: ^cmt_push_addr_i, addr: cmt_push_addr_i};

  assign spec_op    = stack_op(spec_q, spec_push_i, spec_pop_i, spec_entry);
  assign res_op     = stack_op(res_q, res_push_i, res_pop_i, res_entry);
  assign cmt_op     = stack_op(cmt_q, cmt_push_i, cmt_pop_i, cmt_entry);
  assign res_op_bad = res_bad & ~op_written(res_q.ptr, res_q.cnt, res_push_i, res_pop_i);
  assign cmt_op_bad = cmt_bad & ~op_written(cmt_q.ptr, cmt_q.cnt, cmt_push_i, cmt_pop_i);
  assign res_cut    = first_bad(res_op.ptr, res_op.cnt, res_op_bad);
  assign cmt_cut    = first_bad(cmt_op.ptr, cmt_op.cnt, cmt_op_bad);

  // ------------------------------------------------------------------------------------------
  // Next state: reset, restore (cut at the first bad entry of the source), or the update
  // ------------------------------------------------------------------------------------------
  always_comb begin
    cmt_d = cmt_op;
    if (clear_i) begin
      cmt_d.ptr = '0;
      cmt_d.cnt = '0;
    end else if (restore_cmt_i) begin
      cmt_d.cnt = cmt_cut.cnt;
    end
  end

  always_comb begin
    res_d = res_op;
    if (clear_i) begin
      res_d.ptr = '0;
      res_d.cnt = '0;
    end else if (restore_cmt_i) begin
      res_d = cmt_d;
    end else if (restore_res_i) begin
      res_d.cnt = res_cut.cnt;
    end
  end

  always_comb begin
    spec_d = spec_op;
    if (clear_i) begin
      spec_d.ptr = '0;
      spec_d.cnt = '0;
    end else if (restore_cmt_i || restore_res_i) begin
      spec_d = res_d;
    end
  end

  // Pointers and counts are control state; the entries are datapath, read only from the top
  // down to the count, where every entry has been written since the hart's reset.
  ras_entry_t [Entries-1:0] spec_stk_q;
  ras_entry_t [Entries-1:0] res_stk_q;
  ras_entry_t [Entries-1:0] cmt_stk_q;
  logic       [   PtrW-1:0] spec_ptr_q;
  logic       [   PtrW-1:0] res_ptr_q;
  logic       [   PtrW-1:0] cmt_ptr_q;
  logic       [   CntW-1:0] spec_cnt_q;
  logic       [   CntW-1:0] res_cnt_q;
  logic       [   CntW-1:0] cmt_cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_ptr_q <= '0;
      spec_cnt_q <= '0;
      res_ptr_q  <= '0;
      res_cnt_q  <= '0;
      cmt_ptr_q  <= '0;
      cmt_cnt_q  <= '0;
    end else begin
      spec_ptr_q <= spec_d.ptr;
      spec_cnt_q <= spec_d.cnt;
      res_ptr_q  <= res_d.ptr;
      res_cnt_q  <= res_d.cnt;
      cmt_ptr_q  <= cmt_d.ptr;
      cmt_cnt_q  <= cmt_d.cnt;
    end
  end

  always_ff @(posedge clk_i) begin
    spec_stk_q <= spec_d.stk;
    res_stk_q  <= res_d.stk;
    cmt_stk_q  <= cmt_d.stk;
  end

  assign spec_q = '{stk: spec_stk_q, ptr: spec_ptr_q, cnt: spec_cnt_q};
  assign res_q  = '{stk: res_stk_q, ptr: res_ptr_q, cnt: res_cnt_q};
  assign cmt_q  = '{stk: cmt_stk_q, ptr: cmt_ptr_q, cnt: cmt_cnt_q};

  // ------------------------------------------------------------------------------------------
  // Top of the speculative stack and the checks of this cycle
  // ------------------------------------------------------------------------------------------
  logic spec_nonempty;
  logic top_bad;
  logic spec_err;
  logic res_err;
  logic cmt_err;

  assign spec_nonempty = (spec_q.cnt != '0);
  assign top_bad = spec_bad[spec_q.ptr];
  assign top_o = spec_q.stk[spec_q.ptr].addr;
  assign valid_o = spec_nonempty && !top_bad;

  // A pop checks the top it removes (also in a flush or reset cycle: the entry was read); a
  // restore that a reset replaces is not made and checks nothing.
  assign spec_err = spec_pop_i && spec_nonempty && top_bad;
  assign cmt_err = !clear_i && restore_cmt_i && cmt_cut.found;
  assign res_err = !clear_i && !restore_cmt_i && restore_res_i && res_cut.found;

  always_comb begin
    err_valid_o    = spec_err || res_err || cmt_err;
    err_syndrome_o = FeErrSynRasSpec;
    err_entry_o    = spec_q.ptr;
    if (cmt_err) begin
      err_syndrome_o = FeErrSynRasCmt;
      err_entry_o    = cmt_cut.idx;
    end else if (res_err) begin
      err_syndrome_o = FeErrSynRasRes;
      err_entry_o    = res_cut.idx;
    end
  end

  `IDSCP_ASSERT(SpecPtrInRange, 32'(spec_q.ptr) < Entries)
  `IDSCP_ASSERT(ResPtrInRange, 32'(res_q.ptr) < Entries)
  `IDSCP_ASSERT(CmtPtrInRange, 32'(cmt_q.ptr) < Entries)
  `IDSCP_ASSERT(SpecCntInRange, spec_q.cnt <= FullCnt)
  `IDSCP_ASSERT(ResCntInRange, res_q.cnt <= FullCnt)
  `IDSCP_ASSERT(CmtCntInRange, cmt_q.cnt <= FullCnt)
  `IDSCP_ASSERT(NoSpecUpdateOnRestore,
                (restore_res_i || restore_cmt_i) |-> !(spec_push_i || spec_pop_i))
  `IDSCP_ASSERT(OneCheckPerCycle, $onehot0({spec_err, res_err, cmt_err}))
  `IDSCP_ASSERT(NoInjWithoutPush, (spec_inj_i != '0) |-> spec_push_i)
  `IDSCP_ASSERT_KNOWN(ValidKnown, valid_o)
  `IDSCP_ASSERT_KNOWN(ErrValidKnown, err_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(TopKnown, top_o, valid_o)
  `IDSCP_ASSERT_KNOWN_IF(ErrKnown, {err_syndrome_o, err_entry_o}, err_valid_o)

endmodule
