// idscp_cfg_pkg: the configuration struct literals (int fields) warn once a configuration is
// selected with get_cfg(); the shared package itself lints clean under -Wall.
-Wno-WIDTHCONCAT
+incdir+../../../rtl/common
+incdir+../../env
+incdir+.
-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/common/common.f
-F ../../../rtl/tcm/tcm.f
../../../rtl/bus/idscp_axi_sub_pkg.sv
../../../rtl/bus/idscp_axi_sub_burst.sv
../../../rtl/bus/idscp_axi_sub_rd.sv
../../../rtl/bus/idscp_axi_sub_wr.sv
../../../rtl/bus/idscp_axi_sub.sv
../../../rtl/periph/idscp_sysctrl.sv
-F ../../env/env.f
tb_reg_responder.sv
tb_axi_sub.sv
