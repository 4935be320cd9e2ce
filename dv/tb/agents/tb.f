+incdir+../../../rtl/common
+incdir+../../env
+incdir+.
-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/common/common.f
-F ../../env/env.f
tb_apb_responder.sv
tb_irq_responder.sv
tb_agents.sv
