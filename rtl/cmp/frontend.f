idscp_cmp_pipe_pkg.sv
idscp_cmp_decode.sv
idscp_cmp_frontend_pkg.sv
idscp_cmp_fe_rvc_expand.sv
idscp_cmp_fe_predecode.sv
idscp_cmp_fe_ras.sv
idscp_cmp_fe_ras_err.sv
idscp_cmp_fe_bpred.sv
idscp_cmp_fe_aligner.sv
idscp_cmp_frontend.sv
