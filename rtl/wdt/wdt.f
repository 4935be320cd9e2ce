idscp_wdt_pkg.sv
idscp_wdt_regif.sv
idscp_wdt_aon.sv
idscp_wdt.sv
