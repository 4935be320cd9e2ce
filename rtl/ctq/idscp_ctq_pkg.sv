// Context transfer queue definitions.
//
// The hand-over configuration as stored from the CONFIG register, its limits, the register
// loader's states and the abstract register numbers it writes. The register layout itself is
// in idscp_reg_pkg (generated from the register map).
package idscp_ctq_pkg;

  import idscp_reg_pkg::*;

  // Longest hand-over (x1 to x31 and the resume pc) and the width of every word count.
  localparam int unsigned MaxWords = 32;
  localparam int unsigned WordCntW = 6;

  // Abstract register number of the resume pc on the hart's debug port (0-31 are the GPRs).
  localparam logic [5:0] DbgRegResumePc = 6'd32;

  // CONFIG as stored. count is 1 to MaxWords once a hand-over has started.
  typedef struct packed {
    logic                src;        // the source reader fills the queue from SRC_ADDR
    logic                load;       // the register loaders deliver the words
    logic                bcast;      // every destination hart reads every word
    logic [WordCntW-1:0] count;      // words in the hand-over
    logic [3:0]          hart_mask;  // destination harts, as written
  } ctq_cfg_t;

  localparam ctq_cfg_t CtqCfgReset = '0;

  function automatic ctq_cfg_t cfg_from_word(logic [31:0] word);
    ctq_cfg_t cfg;
    cfg.src       = word[CtqConfigSrcLsb];
    cfg.load      = word[CtqConfigLoadLsb];
    cfg.bcast     = word[CtqConfigBcastLsb];
    cfg.count     = word[CtqConfigCountLsb+:WordCntW];
    cfg.hart_mask = word[CtqConfigHartMaskLsb+:4];
    return cfg;
  endfunction

  function automatic logic [31:0] cfg_to_word(ctq_cfg_t cfg);
    logic [31:0] word;
    word                              = '0;
    word[CtqConfigSrcLsb]             = cfg.src;
    word[CtqConfigLoadLsb]            = cfg.load;
    word[CtqConfigBcastLsb]           = cfg.bcast;
    word[CtqConfigCountLsb+:WordCntW] = cfg.count;
    word[CtqConfigHartMaskLsb+:4]     = cfg.hart_mask;
    return word;
  endfunction

  // Register loader of one hart.
  typedef enum logic [2:0] {
    LdIdle    = 3'd0,  // no request to the hart
    LdHalt    = 3'd1,  // halt_req high, waiting for halted
    LdWrite   = 3'd2,  // hart halted: one reg_req per word
    LdResume  = 3'd3,  // context complete: resume_req until halted falls
    LdHeld    = 3'd4,  // failed hand-over after a register was written: keep the hart halted
    LdCancel  = 3'd5,  // failed hand-over before the halt: halt_req held until halted
    LdRelease = 3'd6   // failed hand-over with nothing written: resume_req until halted falls
  } ctq_ld_state_e;

endpackage
