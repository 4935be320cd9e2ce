// Formal harness of the two DTCM bank arbiters (idscp_tcm_arb, NumHigh = 2, NumCmp = 1,
// PairEn = 1) with the block-access rules of the TCM subsystem page, "8-byte compute
// accesses": the compute data request is one request (cmp_req_i) that is either a block
// access of both banks (cmp_pair_i) or a single-word access of bank cmp_bank_i; the block
// access is granted when neither bank is busy, neither bank's scrubber holds and requests,
// and either both banks put the compute requester first (pair first, a register term of each
// bank) or neither bank has a fixed request; under pair first both banks hold their fixed
// groups back for it. Busy follows the page's "a bank is busy ... in each cycle its background
// write port uses the RAM": every cycle of the zero fill after reset, which starts in both
// banks at reset and ends in both in the same free cycle (fill_end_i), and otherwise only
// the pending write of a request granted by that bank two cycles before (wb_i chooses whether
// it writes: a partial write, an AMO or a corrected read). Fixed requests, read-modify-write
// flags, scrubber requests and urgent flags are free per bank; starve_limit_i is 0 to 3 and
// may change in any cycle (as in fv_tcm_arb). The proof starts in reset. The properties
// are both arbiters' own assertions and those of idscp_tcm_arb_chk (bound by
// idscp_tcm_arb_bind).
module fv_tcm_arb_pair
  import idscp_tcm_pkg::*;
#(
    parameter  int unsigned NumBanks = 2,
    localparam int unsigned NumHigh  = 2,
    localparam int unsigned NumCmp   = 1,
    localparam int unsigned NumReq   = NumHigh + NumCmp + 1
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic [         7:0]              starve_limit_i,
    input logic                             fill_end_i,
    input logic [NumBanks-1:0]              wb_i,
    input logic [NumBanks-1:0][NumHigh-1:0] fixed_req_i,
    input logic [NumBanks-1:0][NumHigh-1:0] rmw_i,
    input logic [NumBanks-1:0]              scrub_req_i,
    input logic [NumBanks-1:0]              scrub_urgent_i,
    input logic                             cmp_req_i,
    input logic                             cmp_pair_i,
    input logic                             cmp_bank_i
);

  localparam logic [7:0] LimitMax = 8'd3;

  logic                            started_q = 1'b0;
  logic                            fill_q;  // the zero fill of both banks runs
  logic [NumBanks-1:0]             gnt_any;  // the bank granted a request
  logic [NumBanks-1:0]             gnt_any_q;
  logic [NumBanks-1:0]             gnt_any_q2;  // the bank granted two cycles before
  logic [NumBanks-1:0]             busy;
  logic [NumBanks-1:0][NumReq-1:0] req;
  logic [NumBanks-1:0][NumReq-1:0] gnt;
  logic [NumBanks-1:0]             cmp_first;
  logic [NumBanks-1:0]             scrub_rsv;
  logic [NumBanks-1:0]             fixed_req;
  logic [NumBanks-1:0]             cmp_rsv;  // not used: no other bank holds for this one
  logic                            pair_valid;
  logic                            pair_first;
  logic                            pair_gnt;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);
  always_comb assume (starve_limit_i <= LimitMax);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q     <= 1'b1;
      gnt_any_q  <= '0;
      gnt_any_q2 <= '0;
    end else begin
      fill_q     <= fill_q && !fill_end_i;
      gnt_any_q  <= gnt_any;
      gnt_any_q2 <= gnt_any_q;
    end
  end

  assign busy       = {NumBanks{fill_q}} | (wb_i & gnt_any_q2);

  // Pair rules, from the page's text.
  assign pair_valid = cmp_req_i && cmp_pair_i;
  assign pair_first = &cmp_first;
  assign pair_gnt   = pair_valid && !(|busy) && !(|scrub_rsv) && (pair_first || !(|fixed_req));

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    assign req[b] = {
      scrub_req_i[b], cmp_req_i && (cmp_pair_i || (cmp_bank_i == b)), fixed_req_i[b]
    };
    assign gnt_any[b] = |gnt[b];

    idscp_tcm_arb #(
        .NumHigh(NumHigh),
        .NumCmp (NumCmp),
        .PairEn (1'b1)
    ) u_dut (
        .clk_i,
        .rst_ni,
        .starve_limit_i,
        .busy_i        (busy[b]),
        .scrub_urgent_i(scrub_urgent_i[b]),
        .req_i         (req[b]),
        .rmw_i         (rmw_i[b]),
        .gnt_o         (gnt[b]),
        .pair_i        (pair_valid),
        .pair_hold_i   (pair_first),
        .pair_gnt_i    (pair_gnt),
        .cmp_first_o   (cmp_first[b]),
        .scrub_rsv_o   (scrub_rsv[b]),
        .fixed_req_o   (fixed_req[b]),
        .ext_hold_i    (1'b0),
        .cmp_rsv_o     (cmp_rsv[b])
    );
  end

endmodule
