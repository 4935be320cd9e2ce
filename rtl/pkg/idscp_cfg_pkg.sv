// Idaho-SCP configuration package.
//
// The two shipped configurations as named parameter sets, and the functions that derive widths
// from them. The top level takes one integer parameter, Config, whose legal values are the
// Cfg* constants below; every unit receives the selected idscp_cfg_t and checks the fields it
// uses at elaboration. Sizes are in bytes unless the field name says otherwise.
package idscp_cfg_pkg;

  // Values of the top-level Config parameter.
  localparam int unsigned CfgServerMain = 0;
  localparam int unsigned CfgBringupMin = 1;

  typedef struct packed {
    int unsigned NumHarts;           // compute harts: 1 to 4
    int unsigned ItcmBytes;          // ITCM size, power of two
    int unsigned DtcmBytes;          // DTCM size, power of two, two banks interleaved by word
    int unsigned IcacheBytes;        // instruction cache capacity
    int unsigned IcacheWays;         // 1 (direct mapped) or 2
    int unsigned DcacheBytes;        // data cache capacity
    int unsigned DcacheWays;         // 1 (direct mapped) or 2
    int unsigned LineBytes;          // cache line size (both caches)
    int unsigned GshareEntries;      // gshare pattern history table entries (2-bit counters)
    int unsigned BtbEntries;         // branch target buffer entries, tagged by hart
    int unsigned RasEntries;         // return address stack entries per hart
    int unsigned FetchBufEntries;    // fetch buffer entries per hart
    int unsigned CtqEntries;         // context transfer queue entries (32-bit words)
    int unsigned NumMshr;            // data cache miss status holding registers
    int unsigned StoreBufEntries;    // merging store buffer entries
    int unsigned ErrBanks;           // error management unit record banks
    int unsigned NumIrqSrc;          // external interrupt sources
    int unsigned AxiMaxOutstanding;  // AXI4 manager outstanding transactions
    int unsigned StarveLimitReset;   // reset value of the TCM anti-starvation limit (cycles)
  } idscp_cfg_t;

  localparam idscp_cfg_t ServerMain = '{
      NumHarts: 4,
      ItcmBytes: 65536,  // 64 KB
      DtcmBytes: 131072,  // 128 KB
      IcacheBytes: 16384,  // 16 KB
      IcacheWays: 2,
      DcacheBytes: 16384,  // 16 KB
      DcacheWays: 2,
      LineBytes: 32,
      GshareEntries: 512,
      BtbEntries: 32,
      RasEntries: 4,
      FetchBufEntries: 2,
      CtqEntries: 16,
      NumMshr: 4,
      StoreBufEntries: 8,
      ErrBanks: 8,
      NumIrqSrc: 64,
      AxiMaxOutstanding: 8,
      StarveLimitReset: 8
  };

  localparam idscp_cfg_t BringupMin = '{
      NumHarts: 2,
      ItcmBytes: 4096,
      DtcmBytes: 4096,
      IcacheBytes: 1024,
      IcacheWays: 1,
      DcacheBytes: 1024,
      DcacheWays: 1,
      LineBytes: 32,
      GshareEntries: 128,
      BtbEntries: 8,
      RasEntries: 4,
      FetchBufEntries: 2,
      CtqEntries: 4,
      NumMshr: 2,
      StoreBufEntries: 8,
      ErrBanks: 2,
      NumIrqSrc: 16,
      AxiMaxOutstanding: 8,
      StarveLimitReset: 8
  };

  function automatic idscp_cfg_t get_cfg(int unsigned config_sel);
    return (config_sel == CfgBringupMin) ? BringupMin : ServerMain;
  endfunction

  function automatic bit is_pow2(int unsigned value);
    return (value != 0) && ((value & (value - 1)) == 0);
  endfunction

  // Sets (lines per way) of a cache.
  function automatic int unsigned cache_sets(int unsigned bytes, int unsigned ways,
                                             int unsigned line_bytes);
    return bytes / (ways * line_bytes);
  endfunction

  // Checks shared by every unit; each unit adds checks of the fields it uses.
  function automatic bit cfg_is_legal(idscp_cfg_t cfg);
    bit legal;
    legal = (cfg.NumHarts >= 1) && (cfg.NumHarts <= 4);
    legal &= is_pow2(cfg.ItcmBytes) && (cfg.ItcmBytes >= 1024) && (cfg.ItcmBytes <= 1048576);
    legal &= is_pow2(cfg.DtcmBytes) && (cfg.DtcmBytes >= 1024) && (cfg.DtcmBytes <= 1048576);
    legal &= is_pow2(cfg.IcacheBytes) && ((cfg.IcacheWays == 1) || (cfg.IcacheWays == 2));
    legal &= is_pow2(cfg.DcacheBytes) && ((cfg.DcacheWays == 1) || (cfg.DcacheWays == 2));
    legal &= (cfg.LineBytes == 32);
    legal &= is_pow2(cfg.GshareEntries) && is_pow2(cfg.BtbEntries);
    legal &= (cfg.RasEntries >= 1) && (cfg.FetchBufEntries == 2);
    legal &= is_pow2(cfg.CtqEntries);
    legal &= (cfg.NumMshr >= 1) && (cfg.NumMshr <= 4);
    legal &= (cfg.StoreBufEntries >= 2) && (cfg.StoreBufEntries <= 8);
    legal &= (cfg.ErrBanks >= 1) && (cfg.ErrBanks <= 8);
    legal &= (cfg.NumIrqSrc >= 1) && (cfg.NumIrqSrc <= 64);
    legal &= (cfg.AxiMaxOutstanding >= 1) && (cfg.AxiMaxOutstanding <= 8);
    legal &= (cfg.StarveLimitReset >= 1) && (cfg.StarveLimitReset <= 255);
    return legal;
  endfunction

endpackage
