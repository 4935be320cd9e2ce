// Return-address stacks of one compute hart.
//
// Three circular stacks of Entries return addresses: the speculative stack, pushed and popped
// by the aligner at prediction; the resolved stack, pushed and popped by calls and returns
// resolved in execute; the committed stack, pushed and popped by calls and returns that have
// left writeback without a writeback redirect of the hart. restore_res_i (the cycle after an
// execute redirect) copies the resolved stack into the speculative one; restore_cmt_i (the
// cycle after a writeback redirect) copies the committed stack into both others. Each copy
// includes the source stack's update of the same cycle. A push on a full stack overwrites the
// oldest entry; a pop of an empty stack leaves it empty; push and pop together replace the top
// (pop then push). clear_i (hart reset) empties all three. top_o is valid while valid_o (the
// speculative stack is not empty). Updates take effect on the next edge; no combinational path
// from the inputs to the outputs.
module idscp_cmp_fe_ras #(
    parameter int unsigned Entries = 4
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        clear_i,           // hart reset: empty every stack
    // Speculative stack (aligner)
    input  logic        spec_push_i,
    input  logic        spec_pop_i,
    input  logic [31:1] spec_push_addr_i,
    output logic [31:1] top_o,             // top of the speculative stack
    output logic        valid_o,           // the speculative stack is not empty
    // Resolved stack (registered branch update from execute)
    input  logic        res_push_i,
    input  logic        res_pop_i,
    input  logic [31:1] res_push_addr_i,
    // Committed stack (branch update past writeback)
    input  logic        cmt_push_i,
    input  logic        cmt_pop_i,
    input  logic [31:1] cmt_push_addr_i,
    // Repair
    input  logic        restore_res_i,     // speculative <= resolved
    input  logic        restore_cmt_i      // speculative, resolved <= committed (wins)
);

  `include "idscp_assert.svh"

  localparam int unsigned PtrW = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned CntW = $clog2(Entries + 1);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Entries - 1);
  localparam logic [CntW-1:0] FullCnt = CntW'(Entries);

  `IDSCP_PARAM_CHECK(gen_entries_check, Entries >= 1, "idscp_cmp_fe_ras: Entries must be >= 1")

  typedef logic [31:1] ras_addr_t;

  typedef struct packed {
    ras_addr_t [Entries-1:0] stk;
    logic [PtrW-1:0]         ptr;  // top entry
    logic [CntW-1:0]         cnt;  // valid entries
  } ras_stack_t;

  ras_stack_t spec_q;
  ras_stack_t spec_d;
  ras_stack_t res_q;
  ras_stack_t res_d;
  ras_stack_t cmt_q;
  ras_stack_t cmt_d;

  function automatic logic [PtrW-1:0] ptr_inc(logic [PtrW-1:0] ptr);
    return (ptr == LastPtr) ? '0 : ptr + 1'b1;
  endfunction

  function automatic logic [PtrW-1:0] ptr_dec(logic [PtrW-1:0] ptr);
    return (ptr == '0) ? LastPtr : ptr - 1'b1;
  endfunction

  // One push, pop or replace of the top.
  function automatic ras_stack_t stack_op(ras_stack_t s, logic push, logic pop, logic [31:1] addr);
    ras_stack_t r;
    r = s;
    if (push && pop && (s.cnt != '0)) begin
      r.stk[s.ptr] = addr;
    end else if (push) begin
      r.ptr        = ptr_inc(s.ptr);
      r.stk[r.ptr] = addr;
      if (s.cnt != FullCnt) begin
        r.cnt = s.cnt + 1'b1;
      end
    end else if (pop && (s.cnt != '0)) begin
      r.ptr = ptr_dec(s.ptr);
      r.cnt = s.cnt - 1'b1;
    end
    return r;
  endfunction

  // Committed stack next state.
  always_comb begin
    cmt_d = stack_op(cmt_q, cmt_push_i, cmt_pop_i, cmt_push_addr_i);
    if (clear_i) begin
      cmt_d.ptr = '0;
      cmt_d.cnt = '0;
    end
  end

  // Resolved stack next state: reset, repair from the committed stack, or its own update.
  always_comb begin
    res_d = stack_op(res_q, res_push_i, res_pop_i, res_push_addr_i);
    if (clear_i) begin
      res_d.ptr = '0;
      res_d.cnt = '0;
    end else if (restore_cmt_i) begin
      res_d = cmt_d;
    end
  end

  // Speculative stack next state: reset, repair, then the aligner's push and pop.
  always_comb begin
    spec_d = stack_op(spec_q, spec_push_i, spec_pop_i, spec_push_addr_i);
    if (clear_i) begin
      spec_d.ptr = '0;
      spec_d.cnt = '0;
    end else if (restore_cmt_i) begin
      spec_d = cmt_d;
    end else if (restore_res_i) begin
      spec_d = res_d;
    end
  end

  // Pointers and counts are control state; the entries are datapath, read only below the
  // count.
  ras_addr_t [Entries-1:0] spec_stk_q;
  ras_addr_t [Entries-1:0] res_stk_q;
  ras_addr_t [Entries-1:0] cmt_stk_q;
  logic      [   PtrW-1:0] spec_ptr_q;
  logic      [   PtrW-1:0] res_ptr_q;
  logic      [   PtrW-1:0] cmt_ptr_q;
  logic      [   CntW-1:0] spec_cnt_q;
  logic      [   CntW-1:0] res_cnt_q;
  logic      [   CntW-1:0] cmt_cnt_q;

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

  assign spec_q  = '{stk: spec_stk_q, ptr: spec_ptr_q, cnt: spec_cnt_q};
  assign res_q   = '{stk: res_stk_q, ptr: res_ptr_q, cnt: res_cnt_q};
  assign cmt_q   = '{stk: cmt_stk_q, ptr: cmt_ptr_q, cnt: cmt_cnt_q};

  assign top_o   = spec_q.stk[spec_q.ptr];
  assign valid_o = (spec_q.cnt != '0);

  `IDSCP_ASSERT(SpecPtrInRange, 32'(spec_q.ptr) < Entries)
  `IDSCP_ASSERT(ResPtrInRange, 32'(res_q.ptr) < Entries)
  `IDSCP_ASSERT(CmtPtrInRange, 32'(cmt_q.ptr) < Entries)
  `IDSCP_ASSERT(SpecCntInRange, spec_q.cnt <= FullCnt)
  `IDSCP_ASSERT(ResCntInRange, res_q.cnt <= FullCnt)
  `IDSCP_ASSERT(CmtCntInRange, cmt_q.cnt <= FullCnt)
  `IDSCP_ASSERT(NoSpecUpdateOnRestore,
                (restore_res_i || restore_cmt_i) |-> !(spec_push_i || spec_pop_i))
  `IDSCP_ASSERT_KNOWN(ValidKnown, valid_o)
  `IDSCP_ASSERT_KNOWN_IF(TopKnown, top_o, valid_o)

endmodule
