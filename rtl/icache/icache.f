idscp_icache_pkg.sv
idscp_icache_way.sv
idscp_icache_refill.sv
idscp_icache_inj.sv
idscp_icache_scrub.sv
idscp_icache_wport.sv
idscp_icache_wake.sv
idscp_icache_itcm.sv
idscp_icache.sv
