idscp_top.sv
