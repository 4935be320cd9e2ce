idscp_ctrl_pkg.sv
idscp_ctrl_pmp.sv
idscp_ctrl_compressed.sv
idscp_ctrl_decoder.sv
idscp_ctrl_regfile.sv
idscp_ctrl_fetch.sv
idscp_ctrl_id_stage.sv
idscp_ctrl_alu.sv
idscp_ctrl_mul.sv
idscp_ctrl_div.sv
idscp_ctrl_ex_stage.sv
idscp_ctrl_mem_guard.sv
idscp_ctrl_mem_ports.sv
idscp_ctrl_trig.sv
idscp_ctrl_mem_stage.sv
idscp_ctrl_csr_err.sv
idscp_ctrl_csr.sv
idscp_ctrl_debug.sv
idscp_ctrl_core.sv
