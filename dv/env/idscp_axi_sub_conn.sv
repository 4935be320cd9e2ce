// Connects the design's 32-bit AXI4 subordinate port (idscp_axi_pkg subordinate structs) to an
// idscp_axi_if driven by the AXI4 requester agent. Addresses, IDs and data are truncated to
// the port's widths; the agent never drives bits above them.
module idscp_axi_sub_conn
  import idscp_axi_pkg::*;
// verilog_format: off  // the formatter does not converge on this interface-port list
(
  idscp_axi_if         axi,
  output axi_sub_req_t req_o,  // to the design's subordinate port
  input  axi_sub_rsp_t rsp_i   // from the design's subordinate port
);
// verilog_format: on

  assign axi.max_size = 3'd2;

  always_comb begin
    req_o          = '0;
    req_o.aw_valid = axi.aw_valid;
    req_o.aw.id    = axi.aw_id[SubIdW-1:0];
    req_o.aw.addr  = axi.aw_addr[SubAddrW-1:0];
    req_o.aw.len   = axi.aw_len;
    req_o.aw.size  = axi.aw_size;
    req_o.aw.burst = axi_burst_e'(axi.aw_burst);
    req_o.aw.lock  = axi.aw_lock;
    req_o.aw.cache = axi.aw_cache;
    req_o.aw.prot  = axi.aw_prot;
    req_o.aw.qos   = axi.aw_qos;
    req_o.w_valid  = axi.w_valid;
    req_o.w.data   = axi.w_data[SubDataW-1:0];
    req_o.w.strb   = axi.w_strb[SubStrbW-1:0];
    req_o.w.last   = axi.w_last;
    req_o.b_ready  = axi.b_ready;
    req_o.ar_valid = axi.ar_valid;
    req_o.ar.id    = axi.ar_id[SubIdW-1:0];
    req_o.ar.addr  = axi.ar_addr[SubAddrW-1:0];
    req_o.ar.len   = axi.ar_len;
    req_o.ar.size  = axi.ar_size;
    req_o.ar.burst = axi_burst_e'(axi.ar_burst);
    req_o.ar.lock  = axi.ar_lock;
    req_o.ar.cache = axi.ar_cache;
    req_o.ar.prot  = axi.ar_prot;
    req_o.ar.qos   = axi.ar_qos;
    req_o.r_ready  = axi.r_ready;
  end

  assign axi.aw_ready = rsp_i.aw_ready;
  assign axi.w_ready  = rsp_i.w_ready;
  assign axi.b_valid  = rsp_i.b_valid;
  assign axi.b_id     = 8'(rsp_i.b.id);
  assign axi.b_resp   = rsp_i.b.resp;
  assign axi.ar_ready = rsp_i.ar_ready;
  assign axi.r_valid  = rsp_i.r_valid;
  assign axi.r_id     = 8'(rsp_i.r.id);
  assign axi.r_data   = 64'(rsp_i.r.data);
  assign axi.r_resp   = rsp_i.r.resp;
  assign axi.r_last   = rsp_i.r.last;

endmodule
