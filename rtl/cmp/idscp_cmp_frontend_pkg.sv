// Compute front end internal definitions.
//
// Types passed between the front end's own submodules (fetch-word queue entries and predecode
// results). The front end's external interfaces use idscp_cmp_pkg only.
package idscp_cmp_frontend_pkg;

  import idscp_cmp_pkg::*;

  localparam int unsigned HalfsPerWord = 4;  // 16-bit parcels per fetch word
  localparam int unsigned SlotW = 2;  // parcel index within a fetch word
  localparam int unsigned WordQueueDepth = 3;  // fetch words queued or in flight per hart

  // Predictor error injection (InjBtb): BIT_A selects the array by range.
  localparam int unsigned InjRowBase = 64;  // 64 to 95: pattern-table row bit BIT_A - 64
  localparam int unsigned InjRasBase = 96;  // 96 to 127: return-stack entry bit BIT_A - 96
  localparam int unsigned BpredNumErr = 2;  // events of the BTB and the pattern table

  // A return-stack entry as stored: the parity bit makes the XOR of the entry zero.
  typedef struct packed {
    logic        par;
    logic [31:1] addr;
  } ras_entry_t;

  localparam int unsigned RasEntryW = $bits(ras_entry_t);

  // One fetch word as it leaves IF1: the cache data and the prediction read for it.
  typedef struct packed {
    logic [63:0]      data;         // parcel k in bits 16k+15:16k
    logic             err;          // instruction access fault for the whole word
    logic             btb_hit;      // the BTB holds a taken control transfer in this word
    logic [SlotW-1:0] btb_slot;     // parcel where that instruction starts
    logic [31:1]      btb_target;   // its target
    logic             dir_taken;    // gshare counter of that slot predicts taken
    logic             early_taken;  // IF1 already sent fetch to btb_target after that slot
    logic [GhrW-1:0]  ghr;          // history the counter was read with (zero-extended)
  } fe_word_t;

  // Control-transfer class of one instruction, from its raw encoding.
  typedef struct packed {
    logic is_cond;  // conditional branch (BEQ..BGEU, C.BEQZ, C.BNEZ)
    logic is_jal;   // direct jump (JAL, C.J, C.JAL)
    logic is_jalr;  // indirect jump (JALR, C.JR, C.JALR)
    logic is_call;  // jump that links in x1 or x5
    logic is_ret;   // indirect jump through x1 or x5 that pops the return-address stack
  } fe_predecode_t;

  // x1 (ra) and x5 (t0) are the link registers of the return-address stack hints.
  function automatic logic is_link_reg(logic [4:0] r);
    return (r == 5'd1) || (r == 5'd5);
  endfunction

endpackage
