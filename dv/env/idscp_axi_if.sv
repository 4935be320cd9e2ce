// AXI4 channel signals for the testbench agents, at the widest of the two ports (64-bit
// address and data, 8-bit ID); idscp_axi_mgr_conn and idscp_axi_sub_conn connect the design's
// struct ports to it and set max_size. The protocol rules of the AXI4 specification that hold
// for every transfer are checked here with concurrent assertions: a valid stays high until its
// ready, the payload is stable meanwhile, and (unless chk_burst_rules is cleared by a test that
// sends malformed requests on purpose) the burst type, size and length rules. WLAST/RLAST
// placement needs the burst length and is checked by idscp_axi_monitor.
interface idscp_axi_if (
    input logic clk_i,
    input logic rst_ni
);

  `include "idscp_assert.svh"

  // Largest legal AxSIZE (log2 of the data bus width in bytes), set by the connector.
  logic [ 2:0] max_size;
  // Burst legality checks on the requests; cleared by tests of malformed requests.
  bit          chk_burst_rules = 1'b1;

  // Write address
  logic        aw_valid;
  logic        aw_ready;
  logic [ 7:0] aw_id;
  logic [63:0] aw_addr;
  logic [ 7:0] aw_len;
  logic [ 2:0] aw_size;
  logic [ 1:0] aw_burst;
  logic        aw_lock;
  logic [ 3:0] aw_cache;
  logic [ 2:0] aw_prot;
  logic [ 3:0] aw_qos;
  // Write data
  logic        w_valid;
  logic        w_ready;
  logic [63:0] w_data;
  logic [ 7:0] w_strb;
  logic        w_last;
  // Write response
  logic        b_valid;
  logic        b_ready;
  logic [ 7:0] b_id;
  logic [ 1:0] b_resp;
  // Read address
  logic        ar_valid;
  logic        ar_ready;
  logic [ 7:0] ar_id;
  logic [63:0] ar_addr;
  logic [ 7:0] ar_len;
  logic [ 2:0] ar_size;
  logic [ 1:0] ar_burst;
  logic        ar_lock;
  logic [ 3:0] ar_cache;
  logic [ 2:0] ar_prot;
  logic [ 3:0] ar_qos;
  // Read data
  logic        r_valid;
  logic        r_ready;
  logic [ 7:0] r_id;
  logic [63:0] r_data;
  logic [ 1:0] r_resp;
  logic        r_last;

  logic        burst_rst_n;
  assign burst_rst_n = rst_ni && chk_burst_rules;

  // Handshake rules: valid held until ready, payload stable while waiting.
  `IDSCP_ASSERT(a_aw_hold, aw_valid && !aw_ready |=> aw_valid && $stable
                           ({aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_lock, aw_cache, aw_prot}
                               ))
  `IDSCP_ASSERT(a_w_hold, w_valid && !w_ready |=> w_valid && $stable({w_data, w_strb, w_last}))
  `IDSCP_ASSERT(a_b_hold, b_valid && !b_ready |=> b_valid && $stable({b_id, b_resp}))
  `IDSCP_ASSERT(a_ar_hold, ar_valid && !ar_ready |=> ar_valid && $stable
                           ({ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_lock, ar_cache, ar_prot}
                               ))
  `IDSCP_ASSERT(a_r_hold, r_valid && !r_ready |=> r_valid && $stable({r_id, r_data, r_resp, r_last}
                                                                        ))

  // Valids are known out of reset, payloads while valid.
  `IDSCP_ASSERT_KNOWN(a_valid_known, {aw_valid, w_valid, b_valid, ar_valid, r_valid})
  `IDSCP_ASSERT_KNOWN(a_ready_known, {aw_ready, w_ready, b_ready, ar_ready, r_ready})
  `IDSCP_ASSERT_KNOWN_IF(a_aw_known, {aw_id, aw_addr, aw_len, aw_size, aw_burst}, aw_valid)
  `IDSCP_ASSERT_KNOWN_IF(a_w_known, {w_strb, w_last}, w_valid)
  `IDSCP_ASSERT_KNOWN_IF(a_b_known, {b_id, b_resp}, b_valid)
  `IDSCP_ASSERT_KNOWN_IF(a_ar_known, {ar_id, ar_addr, ar_len, ar_size, ar_burst}, ar_valid)
  `IDSCP_ASSERT_KNOWN_IF(a_r_known, {r_id, r_resp, r_last}, r_valid)

  // Burst rules of the requests.
  function automatic bit burst_legal(logic [63:0] addr, logic [7:0] len, logic [2:0] size,
                                     logic [1:0] burst);
    logic [63:0] nbytes;
    logic [63:0] first;
    logic [63:0] last;
    nbytes = 64'd1 << size;
    first  = addr & ~(nbytes - 1);
    last   = first + nbytes * (64'(len) + 1) - 1;
    if (burst == 2'b11) return 1'b0;
    if (size > max_size) return 1'b0;
    if (burst == 2'b10) begin
      if (!(len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15)) return 1'b0;
      if ((addr & (nbytes - 1)) != 0) return 1'b0;
    end
    if (burst == 2'b00 && len > 8'd15) return 1'b0;
    if (burst == 2'b01 && (first[63:12] != last[63:12])) return 1'b0;
    return 1'b1;
  endfunction

  `IDSCP_ASSERT(a_aw_burst_legal, aw_valid |-> burst_legal(aw_addr, aw_len, aw_size, aw_burst),
                clk_i, burst_rst_n)
  `IDSCP_ASSERT(a_ar_burst_legal, ar_valid |-> burst_legal(ar_addr, ar_len, ar_size, ar_burst),
                clk_i, burst_rst_n)

endinterface
