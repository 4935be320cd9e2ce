// idscp_cfg_pkg: the configuration struct literals (int fields) warn once a configuration is
// selected with get_cfg(); the shared package itself lints clean under -Wall.
-Wno-WIDTHCONCAT
// tcm_upset deposits single upsets into bank registers from the testbench, which therefore
// also write variables of the banks' always_ff blocks.
-Wno-MULTIDRIVEN
+incdir+../../../rtl/common
+incdir+../../env
+incdir+.
-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/common/common.f
-F ../../../rtl/tcm/tcm.f
-F ../../env/env.f
// Checker of the formally proved bank arbiter, bound to every instance (dv/formal).
../../formal/tcm_arb/idscp_tcm_arb_chk.sv
../../formal/tcm_arb/idscp_tcm_arb_bind.sv
tb_tcm.sv
