// SEU testbench: the top-level testbench with its upset injection (dv/tb/top/tb_top_seu.svh)
// compiled in, and the process checkpoints of the campaign (seu_fork.cpp, DPI-C). The injection
// forces and deposits design registers from the testbench, which Verilator counts as a second
// writer of each target register.
-Wno-MULTIDRIVEN
+define+TB_TOP_SEU
+incdir+../top
-F ../top/tb.f
tb_seu.sv
seu_fork.cpp
