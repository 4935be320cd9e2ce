// Connects the design's 64-bit AXI4 manager port (idscp_axi_pkg manager structs) to an
// idscp_axi_if on which the AXI4 memory agent responds.
module idscp_axi_mgr_conn
  import idscp_axi_pkg::*;
// verilog_format: off  // the formatter does not converge on this interface-port list
(
  idscp_axi_if         axi,
  input  axi_mgr_req_t req_i,  // from the design's manager port
  output axi_mgr_rsp_t rsp_o   // to the design's manager port
);
// verilog_format: on

  assign axi.max_size = 3'd3;

  assign axi.aw_valid = req_i.aw_valid;
  assign axi.aw_id    = 8'(req_i.aw.id);
  assign axi.aw_addr  = 64'(req_i.aw.addr);
  assign axi.aw_len   = req_i.aw.len;
  assign axi.aw_size  = req_i.aw.size;
  assign axi.aw_burst = req_i.aw.burst;
  assign axi.aw_lock  = req_i.aw.lock;
  assign axi.aw_cache = req_i.aw.cache;
  assign axi.aw_prot  = req_i.aw.prot;
  assign axi.aw_qos   = req_i.aw.qos;
  assign axi.w_valid  = req_i.w_valid;
  assign axi.w_data   = req_i.w.data;
  assign axi.w_strb   = req_i.w.strb;
  assign axi.w_last   = req_i.w.last;
  assign axi.b_ready  = req_i.b_ready;
  assign axi.ar_valid = req_i.ar_valid;
  assign axi.ar_id    = 8'(req_i.ar.id);
  assign axi.ar_addr  = 64'(req_i.ar.addr);
  assign axi.ar_len   = req_i.ar.len;
  assign axi.ar_size  = req_i.ar.size;
  assign axi.ar_burst = req_i.ar.burst;
  assign axi.ar_lock  = req_i.ar.lock;
  assign axi.ar_cache = req_i.ar.cache;
  assign axi.ar_prot  = req_i.ar.prot;
  assign axi.ar_qos   = req_i.ar.qos;
  assign axi.r_ready  = req_i.r_ready;

  always_comb begin
    rsp_o          = '0;
    rsp_o.aw_ready = axi.aw_ready;
    rsp_o.w_ready  = axi.w_ready;
    rsp_o.b_valid  = axi.b_valid;
    rsp_o.b.id     = axi_mgr_id_t'(axi.b_id[MgrIdW-1:0]);
    rsp_o.b.resp   = axi_resp_e'(axi.b_resp);
    rsp_o.ar_ready = axi.ar_ready;
    rsp_o.r_valid  = axi.r_valid;
    rsp_o.r.id     = axi_mgr_id_t'(axi.r_id[MgrIdW-1:0]);
    rsp_o.r.data   = axi.r_data;
    rsp_o.r.resp   = axi_resp_e'(axi.r_resp);
    rsp_o.r.last   = axi.r_last;
  end

endmodule
