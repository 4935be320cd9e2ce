// Load-store unit prefetch streams (cycle A of a prefetch).
//
// One stream register per hart (next line, steps taken). pf_req_i (end of a request's cycle 1)
// loads the hart's stream with pf_line_i. Each cycle one valid stream (round robin) is
// examined: when its line is in an active MSHR (dup_i) it moves on; otherwise, with an MSHR free
// (room_i) and no sweep starting, it probes (probe_o, line_o: the caller reads the shadow tags
// and decides in cycle B) and moves on. A stream stops PrefetchDepth lines past the line that
// loaded it or at the end of the 4 KB page; a cancel of the hart or a sweep start ends it.
// line_o is combinational from the registers (round-robin select).
module idscp_lsu_pf_stream
  import idscp_pkg::*;
  import idscp_lsu_pkg::*;
#(
    parameter int unsigned NumHarts = 4,
    // Derived, do not override
    parameter int unsigned PfSelW   = (NumHarts > 1) ? $clog2(NumHarts) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    // Stream load, end of cycle 1 of a demand access
    input logic pf_req_i,
    input logic [HartIdW-1:0] pf_hart_i,
    input logic [LineAddrW-1:0] pf_line_i,
    // Examined stream
    output logic [LineAddrW-1:0] line_o,
    input logic dup_i,  // line_o is in an active MSHR
    input logic room_i,  // an MSHR is free
    output logic probe_o,  // probe line_o in this cycle
    // Ends of streams
    input logic sweep_start_i,
    input logic [NumHarts-1:0] cancel_i
);

  `include "idscp_assert.svh"

  logic [NumHarts-1:0]                pf_valid_q;
  logic [NumHarts-1:0][LineAddrW-1:0] pf_line_q;
  logic [NumHarts-1:0][          1:0] pf_step_q;
  logic [NumHarts-1:0]                pf_gnt;
  logic [  PfSelW-1:0]                pf_sel;
  logic                               pf_any;
  logic [         1:0]                pfa_step;
  logic                               pfa_next;

  assign pf_any = |pf_valid_q;

  idscp_arb_rr #(
      .N(NumHarts)
  ) u_pf_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (pf_valid_q),
      .advance_i(pf_any),
      .gnt_o    (pf_gnt),
      .gnt_idx_o(pf_sel)
  );

  assign line_o = pf_line_q[pf_sel];
  assign pfa_step = pf_step_q[pf_sel];

  // A prefetch needs a free MSHR now (it is allocated in cycle B if one is still free).
  assign probe_o = pf_any && !dup_i && room_i && !sweep_start_i;
  // A stream moves on after a probe, or when its line is already in an MSHR; it stops at
  // PrefetchDepth lines past the demand line or at the end of the 4 KB page.
  assign pfa_next = (probe_o || dup_i) && (32'(pfa_step) < PrefetchDepth - 1) &&
                    (line_o[PageLineW-1:0] != '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_valid_q <= '0;
      pf_step_q  <= '0;
    end else begin
      for (int unsigned h = 0; h < NumHarts; h++) begin
        if (cancel_i[h]) begin
          // A cancelled (restarted) hart keeps no prefetch stream of its earlier program.
          pf_valid_q[h] <= 1'b0;
        end else if (pf_req_i && (pf_hart_i == HartIdW'(h))) begin
          pf_valid_q[h] <= 1'b1;
          pf_step_q[h]  <= '0;
        end else if (sweep_start_i) begin
          pf_valid_q[h] <= 1'b0;
        end else if (pf_gnt[h]) begin
          // Without room the stream waits; otherwise it moves on or ends.
          pf_valid_q[h] <= pfa_next || !(probe_o || dup_i);
          if (pfa_next) begin
            pf_step_q[h] <= pf_step_q[h] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (pf_req_i && (pf_hart_i == HartIdW'(h))) begin
        pf_line_q[h] <= pf_line_i;
      end else if (pf_gnt[h] && pfa_next) begin
        pf_line_q[h] <= pf_line_q[h] + 1'b1;
      end
    end
  end

  `IDSCP_ASSERT(PfGrantOneHot, $onehot0(pf_gnt))
  `IDSCP_ASSERT(ProbeNeedsStream, probe_o |-> pf_any)
  `IDSCP_ASSERT_KNOWN(ProbeKnown, probe_o)

endmodule
