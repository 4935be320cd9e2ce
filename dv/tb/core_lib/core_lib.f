+incdir+.
core_tb_pkg.sv
