+incdir+.
idscp_dv_pkg.sv
idscp_axi_if.sv
idscp_axi_mgr_conn.sv
idscp_axi_sub_conn.sv
idscp_apb_if.sv
idscp_reg_if.sv
idscp_irq_if.sv
idscp_dv_watchdog.sv
