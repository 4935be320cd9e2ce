// Binds the reset-domain checker of the CDC handshake (the property proved by the formal
// harness fv_cdc_handshake_rdc) to the watchdog's request handshake: the always-on side is
// presented only the access that the register interface handed over last, whole. tear_i is
// low: the testbench's timing model tears the held register itself.
bind idscp_wdt idscp_cdc_handshake_rdc_chk #(
    .Width(idscp_wdt_pkg::WdtAonReqW)
) u_req_rdc_chk (
    .src_clk_i  (clk_core_i),
    .src_rst_ni (rst_if_n),
    .src_valid_i(core_req_valid),
    .src_ready_o(core_req_ready),
    .src_data_i (core_req),
    .tear_i     (1'b0),
    .dst_clk_i  (clk_aon_i),
    .dst_rst_ni (rst_aon_ni),
    .dst_valid_o(aon_req_valid),
    .dst_data_o (aon_req_bits)
);
