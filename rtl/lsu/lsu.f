idscp_lsu_pkg.sv
idscp_lsu_amo.sv
idscp_lsu_dcache_way.sv
idscp_lsu_dcache_scrub.sv
idscp_lsu_dcache.sv
idscp_lsu_pf_stream.sv
idscp_lsu_mshr.sv
idscp_lsu_stbuf.sv
idscp_lsu_unc.sv
idscp_lsu_axi.sv
idscp_lsu_hart.sv
idscp_lsu_decide.sv
idscp_lsu_resp.sv
idscp_lsu_mem.sv
idscp_lsu_bus.sv
idscp_lsu_tcm_turn.sv
idscp_lsu_front.sv
idscp_lsu.sv
