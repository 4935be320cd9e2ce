+incdir+.
idscp_secded_pkg.sv
idscp_tmr_reg.sv
idscp_tmr_mm_edge.sv
idscp_reg_target.sv
idscp_parity.sv
idscp_secded_enc.sv
idscp_secded_dec.sv
idscp_secded_39_32_enc.sv
idscp_secded_39_32_dec.sv
idscp_secded_72_64_enc.sv
idscp_secded_72_64_dec.sv
idscp_fifo_sync.sv
idscp_arb_rr.sv
idscp_arb_fixed.sv
idscp_sync_2ff.sv
idscp_sync_2ff_tmr.sv
idscp_rst_sync.sv
idscp_rst_sync_tmr.sv
idscp_rdc_sync.sv
idscp_rst_state.sv
idscp_pulse_sync.sv
idscp_cdc_handshake.sv
idscp_clk_gate.sv
idscp_cache_scrub_seq.sv
