// Interrupt controller testbench: the shared packages, common cells, the controller, the
// verification environment's base classes and the testbench's own classes.
// idscp_cfg_pkg: the configuration struct literals (int fields) warn once a configuration is
// selected with get_cfg(); the shared package itself lints clean under -Wall.
-Wno-WIDTHCONCAT
// Sub-cycle source pulses start and end at times computed by the test.
-Wno-ZERODLY
+incdir+../../../rtl/common
+incdir+../../env
+incdir+.
-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/common/common.f
-F ../../../rtl/intc/intc.f
-F ../../env/env.f
tb_intc_if.sv
tb_intc.sv
