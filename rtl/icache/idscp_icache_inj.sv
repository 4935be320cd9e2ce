// Error injection of the instruction cache's arrays.
//
// inj_i[IcacheInjTag] and inj_i[IcacheInjData] come from the error management unit's INJ_CTRL
// registers. While arm is high, the next tag validation (a metadata write with valid, of the
// lowest way validated in that cycle) gets the bits bit_a (and bit_b when double_err) of its
// {parity, valid, tag} inverted (tag_wr_flip_o), or the next refill beat written gets them
// inverted in its {parity 63:32, parity 31:0, data} (data_flip_o). Both masks are combinational
// in the cycle of the write. An injection is performed once: the array ignores arm from the write
// until arm falls; inj_done_o is a registered pulse one cycle after the write, so the injection
// register clears then. A bit past the word inverts nothing and still completes.
module idscp_icache_inj
  import idscp_icache_pkg::*;
#(
    parameter int unsigned Ways = 2,
    parameter int unsigned TagW = 18
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // Injection registers and completion
    input  idscp_pkg::idscp_err_inj_t                          inj_i         [IcacheNumInj],
    output logic                                               inj_done_o    [IcacheNumInj],
    // Writes of this cycle
    input  logic                      [    Ways-1:0]           tag_we_i,
    input  logic                      [    Ways-1:0]           tag_wr_valid_i,
    input  logic                                               data_we_i,
    // Bits to invert in the written words
    output logic                      [    Ways-1:0][TagW+1:0] tag_wr_flip_o,
    output logic                      [DataRamW-1:0]           data_flip_o
);

  `include "idscp_assert.svh"

  logic [IcacheNumInj-1:0] inj_used_q;  // performed, arm not yet cleared
  logic [IcacheNumInj-1:0] inj_fire;
  logic [IcacheNumInj-1:0] inj_done_q;
  logic                    tag_fill_write;
  logic [        TagW+1:0] tag_flip;

  function automatic logic [DataRamW-1:0] inj_mask(logic [6:0] bit_a, logic [6:0] bit_b,
                                                   logic double_err);
    logic [DataRamW-1:0] m;
    m = '0;
    for (int unsigned i = 0; i < DataRamW; i++) begin
      if ((32'(bit_a) == i) || (double_err && (32'(bit_b) == i))) begin
        m[i] = 1'b1;
      end
    end
    return m;
  endfunction

  assign tag_fill_write = |(tag_we_i & tag_wr_valid_i);
  assign inj_fire[IcacheInjTag] = inj_i[IcacheInjTag].arm && !inj_used_q[IcacheInjTag] &&
                                  tag_fill_write;
  assign inj_fire[IcacheInjData] = inj_i[IcacheInjData].arm && !inj_used_q[IcacheInjData] &&
                                   data_we_i;
  assign tag_flip = inj_fire[IcacheInjTag] ? (TagW + 2)'(inj_mask(
      inj_i[IcacheInjTag].bit_a, inj_i[IcacheInjTag].bit_b, inj_i[IcacheInjTag].double_err
  )) : '0;
  assign data_flip_o = inj_fire[IcacheInjData] ? inj_mask(
      inj_i[IcacheInjData].bit_a, inj_i[IcacheInjData].bit_b, inj_i[IcacheInjData].double_err
  ) : '0;

  // Two ways can be validated in one cycle: the tag injection goes to the lowest of them.
  always_comb begin
    logic taken;
    taken = 1'b0;
    for (int unsigned w = 0; w < Ways; w++) begin
      tag_wr_flip_o[w] = '0;
      if (tag_we_i[w] && tag_wr_valid_i[w] && !taken) begin
        tag_wr_flip_o[w] = tag_flip;
        taken            = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_used_q <= '0;
      inj_done_q <= '0;
    end else begin
      inj_done_q <= inj_fire;
      for (int unsigned k = 0; k < IcacheNumInj; k++) begin
        if (!inj_i[k].arm) begin
          inj_used_q[k] <= 1'b0;
        end else if (inj_fire[k]) begin
          inj_used_q[k] <= 1'b1;
        end
      end
    end
  end

  assign inj_done_o[IcacheInjTag]  = inj_done_q[IcacheInjTag];
  assign inj_done_o[IcacheInjData] = inj_done_q[IcacheInjData];

  logic [Ways-1:0] flip_ways;

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      flip_ways[w] = |tag_wr_flip_o[w];
    end
  end

  `IDSCP_ASSERT(OneTagFlipWay, $onehot0(flip_ways))
  `IDSCP_ASSERT(FlipOnlyOnValidation, (flip_ways & ~(tag_we_i & tag_wr_valid_i)) == '0)
  `IDSCP_ASSERT_KNOWN(InjDoneKnown, inj_done_q)

endmodule
