-F frontend.f
idscp_cmp_issue.sv
idscp_cmp_rf_bank.sv
idscp_cmp_rf_scrub.sv
idscp_cmp_regfile.sv
idscp_cmp_alu.sv
idscp_cmp_rr.sv
idscp_cmp_ex.sv
idscp_cmp_mul.sv
idscp_cmp_div.sv
idscp_cmp_csr.sv
idscp_cmp_hart_ctl.sv
idscp_cmp_wb.sv
idscp_cmp_trig.sv
idscp_cmp_rf_inj.sv
idscp_cmp_harts.sv
idscp_cmp_div_own.sv
idscp_cmp_perr_event.sv
idscp_cmp_kill.sv
idscp_cmp_mem.sv
idscp_cmp_rr_ex.sv
idscp_cmp_pipeline.sv
idscp_cmp_core.sv
