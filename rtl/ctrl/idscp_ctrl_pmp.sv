// PMP check of one 4-byte grain (combinational).
//
// Four entries, grain 4 bytes, modes OFF, TOR, NA4 and NAPOT. The lowest-numbered entry that
// matches the grain decides. A matching entry without its lock bit applies to user mode only;
// a locked one to machine mode as well. Without a match machine mode is allowed and user mode
// denied. Every access checked here lies inside one grain (aligned data accesses, fetch
// grains), so a grain either matches an entry whole or not at all.
// The NAPOT care mask of each entry (the pmpaddr bits above its lowest zero) is precomputed
// by the CSR unit when pmpaddr is written, so the check of an access is, per entry in
// parallel, one masked equality (NA4 and NAPOT) and one less-than comparator written as a
// balanced tree (TOR), then the mode select and the priority select as AND-OR logic; the
// per-entry permissions and mode flags are decoded from flops in parallel.
// Timing: about 12 gate levels from the grain to allow_o as written; a mapper with slack may
// rebuild the comparator as a carry chain (see the unit page, MEM/WB timing).
module idscp_ctrl_pmp
  import idscp_ctrl_pkg::*;
(
    // PMP registers
    input  ctrl_pmp_cfg_t [NumPmp-1:0]               cfg_i,
    input  logic          [NumPmp-1:0][PmpAddrW-1:0] addr_i,   // pmpaddr: address bits 33:2
    input  logic          [NumPmp-1:0][PmpAddrW-1:0] care_i,   // NAPOT care mask of pmpaddr
    // Access
    input  ctrl_priv_e                               priv_i,
    input  logic          [      31:2]               grain_i,  // address bits 31:2 of the grain
    input  ctrl_pmp_acc_e                            acc_i,
    output logic                                     allow_o
);

  `include "idscp_assert.svh"

  // Combinational: the fetch and MEM/WB stages assert on the results they use.

  logic [PmpAddrW-1:0] grain_ext;
  logic [  NumPmp-1:0] below;  // grain < pmpaddr[i]
  logic [  NumPmp-1:0] equal;  // grain equals pmpaddr[i] in the compared bits
  logic [  NumPmp-1:0] match;
  logic [  NumPmp-1:0] perm;
  logic [  NumPmp-1:0] applies;
  logic [  NumPmp-1:0] decide;  // the entry allows the access if it decides

  // The grain as a pmpaddr value (address bits 33:32 are zero).
  assign grain_ext = {2'b00, grain_i};

  // a < b as a balanced tree of (less, equal) pairs: log2(PmpAddrW) combining levels instead
  // of a carry chain. Element j holds the result of the bit group starting at j.
  function automatic logic less_than(logic [PmpAddrW-1:0] a, logic [PmpAddrW-1:0] b);
    logic [PmpAddrW-1:0] lt;
    logic [PmpAddrW-1:0] eq;
    lt = ~a & b;
    eq = ~(a ^ b);
    for (int unsigned span = 1; span < PmpAddrW; span = span * 2) begin
      for (int unsigned j = 0; j + span < PmpAddrW; j = j + 2 * span) begin
        lt[j] = lt[j+span] || (eq[j+span] && lt[j]);
        eq[j] = eq[j+span] && eq[j];
      end
    end
    return lt[0];
  endfunction

  always_comb begin : p_compare
    for (int unsigned i = 0; i < NumPmp; i++) begin
      logic [PmpAddrW-1:0] care;
      // NA4 compares every bit; NAPOT the bits above the lowest zero of pmpaddr.
      care     = (cfg_i[i].mode == PmpNa4) ? '1 : care_i[i];
      below[i] = less_than(grain_ext, addr_i[i]);
      equal[i] = ((grain_ext ^ addr_i[i]) & care) == '0;
    end
  end

  // TOR: pmpaddr[i-1] <= grain < pmpaddr[i] (entry 0: from address 0). The mode flags come
  // from flops, so the mode select is one AND-OR level after the compares.
  always_comb begin : p_match
    for (int unsigned i = 0; i < NumPmp; i++) begin
      logic tor_match;
      logic is_tor;
      logic is_masked;
      if (i == 0) begin
        tor_match = below[i];
      end else begin
        tor_match = below[i] && !below[(i==0)?0 : i-1];
      end
      is_tor    = (cfg_i[i].mode == PmpTor);
      is_masked = (cfg_i[i].mode == PmpNa4) || (cfg_i[i].mode == PmpNapot);
      match[i]  = (is_tor && tor_match) || (is_masked && equal[i]);
    end
  end

  // The decision of each entry if it is the one that decides (from flops only): a matching
  // entry without its lock bit allows machine mode whatever its permissions.
  always_comb begin : p_perm
    for (int unsigned i = 0; i < NumPmp; i++) begin
      unique case (acc_i)
        PmpAccRead:  perm[i] = cfg_i[i].r;
        PmpAccWrite: perm[i] = cfg_i[i].w;
        PmpAccExec:  perm[i] = cfg_i[i].x;
        default:     perm[i] = 1'b0;
      endcase
      applies[i] = cfg_i[i].lock || (priv_i != PrivMachine);
      decide[i]  = !applies[i] || perm[i];
    end
  end

  // Priority select as one AND-OR: the lowest matching entry decides; without a match machine
  // mode is allowed and user mode denied.
  always_comb begin : p_select
    logic [NumPmp-1:0] lower_match;  // some entry below i matches
    for (int unsigned i = 0; i < NumPmp; i++) begin
      lower_match[i] = |(match & NumPmp'((1 << i) - 1));
    end
    allow_o = !(|match) && (priv_i == PrivMachine);
    for (int unsigned i = 0; i < NumPmp; i++) begin
      allow_o = allow_o || (match[i] && !lower_match[i] && decide[i]);
    end
  end

  // Rules of the RISC-V privileged specification, "Physical Memory Protection", as this unit
  // applies them: no match allows machine mode only; machine mode is refused only by a locked
  // entry that matches; an OFF entry never matches; the decision is known for known inputs.
  `IDSCP_ASSERT_COMB(PmpNoMatchRule, (|match) || (allow_o == (priv_i == PrivMachine)))
  logic [NumPmp-1:0] locked;  // the lock bit of each entry, for the checks below
  for (genvar i = 0; i < NumPmp; i++) begin : g_locked
    assign locked[i] = cfg_i[i].lock;
  end
  `IDSCP_ASSERT_COMB(PmpMachineUnlocked, (priv_i != PrivMachine) || (|(match & locked)) || allow_o)
  for (genvar i = 0; i < NumPmp; i++) begin : g_assert_off
    `IDSCP_ASSERT_COMB(PmpOffNoMatch, (cfg_i[i].mode != PmpOff) || !match[i])
  end
  `IDSCP_ASSERT_COMB_KNOWN_IF(PmpAllowKnown, allow_o, !$isunknown({cfg_i, addr_i, care_i, priv_i,
                                                                   grain_i, acc_i}))

endmodule
