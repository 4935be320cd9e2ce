// idscp_cfg_pkg: the configuration struct literals (int fields) warn once a configuration is
// selected with get_cfg(); the shared package itself lints clean under -Wall.
-Wno-WIDTHCONCAT
// The force test overrides one copy of a triplicated register, a second driver for Verilator.
-Wno-MULTIDRIVEN
+incdir+../../../rtl/common
+incdir+../../env
+incdir+.
-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/common/common.f
-F ../../../rtl/ctq/ctq.f
-F ../../env/env.f
tb_ctq_if.sv
tb_ctq.sv
