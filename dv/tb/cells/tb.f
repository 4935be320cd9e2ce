// Clock periods and reset times are random or set by plusargs: delays computed at run time.
-Wno-ZERODLY
// The Depth = 1 FIFO instance makes a pointer compare in idscp_fifo_sync constant.
-Wno-CMPCONST
// The triplicated reset synchronizer test forces chain flops from the testbench, which Verilator
// reports as a second driver of those flops.
-Wno-MULTIDRIVEN
+incdir+../../../rtl/common
+incdir+../../env
+incdir+.
-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/common/common.f
-F ../../env/env.f
tb_cells.sv
