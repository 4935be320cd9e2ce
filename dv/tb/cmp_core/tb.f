// Compute-core testbench: the shared packages, common cells, compute core, reference model
// and the core testbench classes.
tb_cmp_core.vlt
+incdir+../../../rtl/common
-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/common/common.f
-F ../../../rtl/cmp/cmp.f
-F ../../model/model.f
-F ../core_lib/core_lib.f
+incdir+.
tb_cmp_core.sv
