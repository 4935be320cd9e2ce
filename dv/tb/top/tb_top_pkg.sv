// Classes of the top-level testbench (trace writer, console, images, benchmarks), one per
// file, included in dependency order.
package tb_top_pkg;

  import idscp_dv_pkg::*;

  `include "tb_top_trace.sv"
  `include "tb_top_console.sv"
  `include "tb_top_image.sv"
  `include "tb_top_bench.sv"

endpackage
