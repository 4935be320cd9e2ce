// PMP check of one 4-byte grain (combinational).
//
// Four entries, grain 4 bytes, modes OFF, TOR, NA4 and NAPOT. The lowest-numbered entry that
// matches the grain decides. A matching entry without its lock bit applies to user mode only;
// a locked one to machine mode as well. Without a match machine mode is allowed and user mode
// denied. Every access checked here lies inside one grain (aligned data accesses, fetch
// grains), so a grain either matches an entry whole or not at all.
// Timing: one 32-bit less-than comparator and one masked equality per entry in parallel, then
// the priority select (about 1.0 ns at the slow corner).
module idscp_ctrl_pmp
  import idscp_ctrl_pkg::*;
(
    // PMP registers
    input  ctrl_pmp_cfg_t [NumPmp-1:0]       cfg_i,
    input  logic          [NumPmp-1:0][31:0] addr_i,   // pmpaddr: address bits 33:2
    // Access
    input  ctrl_priv_e                       priv_i,
    input  logic          [      31:2]       grain_i,  // address bits 31:2 of the grain
    input  ctrl_pmp_acc_e                    acc_i,
    output logic                             allow_o
);

  `include "idscp_assert.svh"

  // Combinational: the fetch and MEM/WB stages assert on the results they use.

  logic [      31:0] grain_ext;
  logic [NumPmp-1:0] below;  // grain < pmpaddr[i]
  logic [NumPmp-1:0] match;
  logic [NumPmp-1:0] perm;
  logic [NumPmp-1:0] applies;

  // The grain as a pmpaddr value (address bits 33:32 are zero).
  assign grain_ext = {2'b00, grain_i};

  always_comb begin : p_compare
    for (int unsigned i = 0; i < NumPmp; i++) begin
      below[i] = grain_ext < addr_i[i];
    end
  end

  // NAPOT: the bits of pmpaddr below and including its lowest zero are not compared.
  always_comb begin : p_match
    logic [31:0] care;
    logic        ones;
    for (int unsigned i = 0; i < NumPmp; i++) begin
      ones = 1'b1;
      for (int unsigned b = 0; b < 32; b++) begin
        care[b] = !ones;
        ones    = ones & addr_i[i][b];
      end
      unique case (cfg_i[i].mode)
        PmpTor: begin
          if (i == 0) begin
            match[i] = below[i];
          end else begin
            match[i] = below[i] && !below[(i==0)?0 : i-1];
          end
        end
        PmpNa4:   match[i] = grain_ext == addr_i[i];
        PmpNapot: match[i] = ((grain_ext ^ addr_i[i]) & care) == '0;
        default:  match[i] = 1'b0;
      endcase
    end
  end

  always_comb begin : p_perm
    for (int unsigned i = 0; i < NumPmp; i++) begin
      unique case (acc_i)
        PmpAccRead:  perm[i] = cfg_i[i].r;
        PmpAccWrite: perm[i] = cfg_i[i].w;
        PmpAccExec:  perm[i] = cfg_i[i].x;
        default:     perm[i] = 1'b0;
      endcase
      applies[i] = cfg_i[i].lock || (priv_i != PrivMachine);
    end
  end

  // Priority select: the lowest matching entry decides.
  always_comb begin : p_select
    allow_o = (priv_i == PrivMachine);
    for (int i = NumPmp - 1; i >= 0; i--) begin
      if (match[i]) begin
        allow_o = applies[i] ? perm[i] : 1'b1;
      end
    end
  end

endmodule
