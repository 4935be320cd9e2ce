// Classes of the top-level testbench (trace writer, console, images, benchmarks, the
// retirement scoreboard and the shadows of the hart run controller, the context transfer
// queue and the debugger that it learns from), one per file, included in dependency order.
package tb_top_pkg;

  import idscp_dv_pkg::*;

  `include "tb_top_trace.sv"
  `include "tb_top_console.sv"
  `include "tb_top_image.sv"
  `include "tb_top_bench.sv"
  `include "tb_top_hrc_shadow.sv"
  `include "tb_top_ctq_shadow.sv"
  `include "tb_top_retire_sb.sv"
  `include "tb_top_dbg_shadow.sv"

endpackage
