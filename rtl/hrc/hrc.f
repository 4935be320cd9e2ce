idscp_hrc.sv
