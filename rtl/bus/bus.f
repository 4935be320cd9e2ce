idscp_axi_sub_pkg.sv
idscp_axi_sub_burst.sv
idscp_axi_sub_rd.sv
idscp_axi_sub_wr.sv
idscp_axi_sub.sv
-F axi_mgr.f
