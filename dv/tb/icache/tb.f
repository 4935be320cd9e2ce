// idscp_cfg_pkg: the configuration struct literals warn once a configuration is selected with
// get_cfg().
-Wno-WIDTHCONCAT
// Testbench arithmetic mixes 32-bit counts with 64-bit cycle numbers and 20-bit fields.
-Wno-WIDTHEXPAND
+incdir+../../../rtl/common
+incdir+../../env
+incdir+.
-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/common/common.f
-F ../../../rtl/icache/icache.f
../../../rtl/tcm/idscp_tcm_pkg.sv
../../../rtl/bus/idscp_axi_mgr_pkg.sv
-F ../../env/env.f
tb_icache.sv
