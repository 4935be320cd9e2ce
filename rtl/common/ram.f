idscp_ram_1p.sv
idscp_ram_2p.sv
idscp_ram_2p_mask.sv
