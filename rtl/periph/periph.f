idscp_periph_xbar.sv
idscp_sysctrl.sv
