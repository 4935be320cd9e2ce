// APB4 signals between a requester (the APB agent) and a completer (the debug module), with
// the APB protocol's transfer rules as concurrent assertions: PENABLE only in the cycle after
// a setup phase and held until PREADY, address, direction, data and strobes stable for the
// whole transfer, no PENABLE without PSEL.
interface idscp_apb_if (
    input logic clk_i,
    input logic rst_ni
);

  `include "idscp_assert.svh"

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  `IDSCP_ASSERT_KNOWN(a_ctrl_known, {psel, penable})
  `IDSCP_ASSERT_KNOWN_IF(a_pready_known, {pready, pslverr}, psel && penable)
  `IDSCP_ASSERT(a_enable_needs_sel, penable |-> psel)
  `IDSCP_ASSERT(a_setup_then_access, psel && !penable |=> psel && penable)
  `IDSCP_ASSERT(a_access_held, psel && penable && !pready |=> psel && penable)
  `IDSCP_ASSERT(a_payload_stable, psel && !(penable && pready) |=> $stable({pwrite, paddr, pwdata,
                                                                            pstrb, pprot}))
  `IDSCP_ASSERT(a_enable_drops, psel && penable && pready |=> !penable)

endinterface
