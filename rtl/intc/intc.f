idscp_intc_pkg.sv
idscp_intc_gateway.sv
idscp_intc_best.sv
idscp_intc_timer.sv
idscp_intc_regs.sv
idscp_intc.sv
