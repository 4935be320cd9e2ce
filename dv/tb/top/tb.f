// Top-level testbench: the whole design, the verification environment, the reference model,
// the testbench classes.
-Wno-WIDTHCONCAT
+incdir+../../../rtl/common
+incdir+../../env
+incdir+.
-F ../../../rtl/idscp.f
-F ../../env/env.f
-F ../../model/model.f
tb_top_pkg.sv
tb_top.sv
