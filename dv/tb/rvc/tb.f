-F ../../../rtl/pkg/pkg.f
+incdir+../../../rtl/common
+incdir+../../env
+incdir+.
-F ../../../rtl/common/common.f
-F ../../env/env.f
../../../rtl/cmp/idscp_cmp_fe_rvc_expand.sv
tb_rvc_ref_pkg.sv
tb_rvc.sv
