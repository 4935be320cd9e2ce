// Top-level testbench: the whole design, the verification environment, the testbench classes.
-Wno-WIDTHCONCAT
// The SEU feature (tb_top_seu.svh) forces and deposits design registers from the testbench,
// which Verilator counts as a second writer of each target register.
-Wno-MULTIDRIVEN
+incdir+../../../rtl/common
+incdir+../../env
+incdir+.
-F ../../../rtl/idscp.f
-F ../../env/env.f
tb_top_pkg.sv
tb_top.sv
