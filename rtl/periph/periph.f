idscp_periph_xbar_port.sv
idscp_periph_xbar.sv
idscp_sysctrl.sv
