idscp_tcm_pkg.sv
idscp_tcm_amo.sv
idscp_tcm_arb.sv
idscp_tcm_sweep.sv
idscp_tcm_scrub.sv
idscp_tcm_bank.sv
idscp_tcm_port_mux.sv
idscp_tcm.sv
