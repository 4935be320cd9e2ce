// Return-address stacks of one compute hart.
//
// Two circular stacks of Entries return addresses: the speculative stack, pushed and popped
// by the aligner at prediction, and the resolved stack, pushed and popped by resolved calls
// and returns from execute. restore_i copies the resolved stack, including its update of the
// same cycle, into the speculative one (the front end asserts it in the cycle after a redirect
// of the hart). A push on a full stack overwrites the oldest entry; a pop of an empty stack
// leaves it empty; push and pop together replace the top (pop then push). clear_i (hart reset)
// empties both. top_o is valid while valid_o (the speculative stack is not empty). The update
// takes effect on the next edge; no combinational path from the inputs to the outputs.
module idscp_cmp_fe_ras #(
    parameter int unsigned Entries = 4
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        clear_i,           // hart reset: empty both stacks
    // Speculative stack (aligner)
    input  logic        spec_push_i,
    input  logic        spec_pop_i,
    input  logic [31:1] spec_push_addr_i,
    output logic [31:1] top_o,             // top of the speculative stack
    output logic        valid_o,           // the speculative stack is not empty
    // Resolved stack (registered branch update)
    input  logic        res_push_i,
    input  logic        res_pop_i,
    input  logic [31:1] res_push_addr_i,
    input  logic        restore_i          // speculative <= resolved (after this cycle's update)
);

  `include "idscp_assert.svh"

  localparam int unsigned PtrW = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned CntW = $clog2(Entries + 1);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Entries - 1);
  localparam logic [CntW-1:0] FullCnt = CntW'(Entries);

  `IDSCP_PARAM_CHECK(gen_entries_check, Entries >= 1, "idscp_cmp_fe_ras: Entries must be >= 1")

  logic [    31:1] spec_stk_q [Entries];
  logic [    31:1] spec_stk_d [Entries];
  logic [PtrW-1:0] spec_ptr_q;
  logic [PtrW-1:0] spec_ptr_d;
  logic [CntW-1:0] spec_cnt_q;
  logic [CntW-1:0] spec_cnt_d;
  logic [    31:1] res_stk_q  [Entries];
  logic [    31:1] res_stk_d  [Entries];
  logic [PtrW-1:0] res_ptr_q;
  logic [PtrW-1:0] res_ptr_d;
  logic [CntW-1:0] res_cnt_q;
  logic [CntW-1:0] res_cnt_d;

  function automatic logic [PtrW-1:0] ptr_inc(logic [PtrW-1:0] ptr);
    return (ptr == LastPtr) ? '0 : ptr + 1'b1;
  endfunction

  function automatic logic [PtrW-1:0] ptr_dec(logic [PtrW-1:0] ptr);
    return (ptr == '0) ? LastPtr : ptr - 1'b1;
  endfunction

  // Resolved stack next state.
  always_comb begin
    res_stk_d = res_stk_q;
    res_ptr_d = res_ptr_q;
    res_cnt_d = res_cnt_q;
    if (clear_i) begin
      res_ptr_d = '0;
      res_cnt_d = '0;
    end else if (res_push_i && res_pop_i && (res_cnt_q != '0)) begin
      res_stk_d[res_ptr_q] = res_push_addr_i;
    end else if (res_push_i) begin
      res_ptr_d            = ptr_inc(res_ptr_q);
      res_stk_d[res_ptr_d] = res_push_addr_i;
      if (res_cnt_q != FullCnt) begin
        res_cnt_d = res_cnt_q + 1'b1;
      end
    end else if (res_pop_i && (res_cnt_q != '0)) begin
      res_ptr_d = ptr_dec(res_ptr_q);
      res_cnt_d = res_cnt_q - 1'b1;
    end
  end

  // Speculative stack next state: reset, restore, then the aligner's push and pop.
  always_comb begin
    spec_stk_d = spec_stk_q;
    spec_ptr_d = spec_ptr_q;
    spec_cnt_d = spec_cnt_q;
    if (clear_i) begin
      spec_ptr_d = '0;
      spec_cnt_d = '0;
    end else if (restore_i) begin
      spec_stk_d = res_stk_d;
      spec_ptr_d = res_ptr_d;
      spec_cnt_d = res_cnt_d;
    end else if (spec_push_i && spec_pop_i && (spec_cnt_q != '0)) begin
      spec_stk_d[spec_ptr_q] = spec_push_addr_i;
    end else if (spec_push_i) begin
      spec_ptr_d             = ptr_inc(spec_ptr_q);
      spec_stk_d[spec_ptr_d] = spec_push_addr_i;
      if (spec_cnt_q != FullCnt) begin
        spec_cnt_d = spec_cnt_q + 1'b1;
      end
    end else if (spec_pop_i && (spec_cnt_q != '0)) begin
      spec_ptr_d = ptr_dec(spec_ptr_q);
      spec_cnt_d = spec_cnt_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_ptr_q <= '0;
      spec_cnt_q <= '0;
      res_ptr_q  <= '0;
      res_cnt_q  <= '0;
    end else begin
      spec_ptr_q <= spec_ptr_d;
      spec_cnt_q <= spec_cnt_d;
      res_ptr_q  <= res_ptr_d;
      res_cnt_q  <= res_cnt_d;
    end
  end

  // Stack entries: datapath, read only below the count.
  always_ff @(posedge clk_i) begin
    spec_stk_q <= spec_stk_d;
    res_stk_q  <= res_stk_d;
  end

  assign top_o   = spec_stk_q[spec_ptr_q];
  assign valid_o = (spec_cnt_q != '0);

  `IDSCP_ASSERT(SpecPtrInRange, 32'(spec_ptr_q) < Entries)
  `IDSCP_ASSERT(ResPtrInRange, 32'(res_ptr_q) < Entries)
  `IDSCP_ASSERT(SpecCntInRange, spec_cnt_q <= FullCnt)
  `IDSCP_ASSERT(ResCntInRange, res_cnt_q <= FullCnt)
  `IDSCP_ASSERT(NoSpecUpdateOnRestore, restore_i |-> !(spec_push_i || spec_pop_i))
  `IDSCP_ASSERT_KNOWN(ValidKnown, valid_o)
  `IDSCP_ASSERT_KNOWN_IF(TopKnown, top_o, valid_o)

endmodule
