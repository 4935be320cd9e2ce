// Watchdog testbench: the shared packages, common cells, the watchdog, the verification
// environment's base classes and the testbench's own classes.
// idscp_cfg_pkg: the configuration struct literals (int fields) warn once a configuration is
// selected with get_cfg(); the shared package itself lints clean under -Wall.
-Wno-WIDTHCONCAT
// The aon clock's edges come from a computed schedule, so its delays are variables.
-Wno-ZERODLY
// The timing model of wdt_rst_window forces the request handshake's source flops from the
// testbench (force/release), which Verilator counts as a second writer of those flops.
-Wno-MULTIDRIVEN
+incdir+../../../rtl/common
+incdir+../../env
+incdir+.
-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/common/common.f
-F ../../../rtl/wdt/wdt.f
-F ../../env/env.f
../../formal/cdc_handshake/idscp_cdc_handshake_rdc_chk.sv
wdt_rdc_bind.sv
tb_wdt_if.sv
tb_wdt.sv
