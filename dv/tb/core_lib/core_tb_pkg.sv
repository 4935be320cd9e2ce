// Classes shared by the two core testbenches (tb_ctrl_core, tb_cmp_core): plusarg options
// and the retirement scoreboard against the reference model. One class per file.
package core_tb_pkg;

  `include "core_tb_args.svh"
  `include "core_scoreboard.svh"

endpackage
