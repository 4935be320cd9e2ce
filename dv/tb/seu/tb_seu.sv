// SEU testbench: the top-level testbench (tb_top) compiled with its upset injection
// (TB_TOP_SEU), for the make-test sample of the SEU campaign and for make seu. Every plusarg is
// tb_top's.
module tb_seu #(
    parameter int unsigned Config = 0
);

  tb_top #(.Config(Config)) u_tb ();

endmodule
