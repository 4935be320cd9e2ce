// idscp_cfg_pkg: the configuration struct literals warn once a configuration is selected with
// get_cfg().
-Wno-WIDTHCONCAT
// Testbench arithmetic mixes 32-bit counts with 64-bit cycle numbers.
-Wno-WIDTHEXPAND
-Wno-WIDTHTRUNC
// fe_parity forces upsets into the predictor arrays, which Verilator counts as a second driver.
-Wno-MULTIDRIVEN
+incdir+../../../rtl/common
+incdir+../../env
+incdir+.
-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/common/common.f
../../../rtl/tcm/idscp_tcm_pkg.sv
../../../rtl/bus/idscp_axi_mgr_pkg.sv
-F ../../env/env.f
-F ../../../rtl/cmp/frontend.f
../rvc/tb_rvc_ref_pkg.sv
tb_frontend.sv
