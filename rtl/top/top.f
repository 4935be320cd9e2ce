idscp_top_glue.sv
idscp_top.sv
