// Control-core testbench: the shared packages, common cells, control core, reference model
// and the core testbench classes, modules and directed checks.
// The fault-injection test forces flops of idscp_tmr_reg from the testbench, which Verilator
// reports as a second driver of those flops.
-Wno-MULTIDRIVEN
+incdir+../../../rtl/common
-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/common/common.f
-F ../../../rtl/ctrl/ctrl.f
-F ../../model/model.f
-F ../core_lib/core_lib.f
+incdir+.
tb_ctrl_reg_responder.sv
tb_ctrl_dbg_host.sv
tb_ctrl_core.sv
