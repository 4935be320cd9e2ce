// Idaho-SCP transaction-level reference model.
//
// Instruction-set models of the control core and of each compute hart over one memory image
// with the memory map, firewall and ECC semantics of the architecture specification. A
// testbench creates an idscp_model_complex, loads the program image into its memory, and for
// every retirement record of the DUT calls step() (or interrupt()) on the hart's model and
// compares the two records with idscp_model_retire::compare(). One class per file.
package idscp_model_pkg;

  typedef class idscp_model_complex;

  `include "idscp_model_mem.svh"
  `include "idscp_model_rvc.svh"
  `include "idscp_model_pmp.svh"
  `include "idscp_model_hart.svh"
  `include "idscp_model_ctrl.svh"
  `include "idscp_model_cmp.svh"
  `include "idscp_model_retire.svh"
  `include "idscp_model_complex.svh"

endpackage
