// Return-stack parity events of all compute harts onto one error event output.
//
// Each hart's return stacks report at most one failed check per cycle (chk_valid_i, with the
// syndrome that names the stack and the entry index). err_o carries one event per cycle, from
// flops: the lowest-numbered hart with an event waiting, or, with none waiting, the
// lowest-numbered hart with a new event; every other new event waits in its hart's one-event
// register. So a check is reported one cycle after it when no other hart's event is waiting or
// new, and at most NumHarts - 1 cycles later otherwise (each waiting hart leaves in turn). A
// new event of a hart whose event still waits is dropped (two bad entries of one hart within
// NumHarts - 1 cycles). Event: ErrSrcBtb, correctable, addr = entry index (zero-extended),
// syndrome as given, requester {SrcHart, hart}.
module idscp_cmp_fe_ras_err
  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
#(
    parameter int unsigned NumHarts = 4,
    parameter int unsigned EntryW   = 2   // entry index bits
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Checks of this cycle, per hart
    input  logic             [NumHarts-1:0]             chk_valid_i,
    input  logic             [NumHarts-1:0][       7:0] chk_syndrome_i,
    input  logic             [NumHarts-1:0][EntryW-1:0] chk_entry_i,
    // Event output, from flops
    output idscp_err_event_t                            err_o
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_harts_check, (NumHarts >= 1) && (NumHarts <= 4),
                     "idscp_cmp_fe_ras_err: NumHarts must be 1 to 4")
  `IDSCP_PARAM_CHECK(gen_entry_check, (EntryW >= 1) && (EntryW <= 8),
                     "idscp_cmp_fe_ras_err: EntryW must be 1 to 8")

  typedef struct packed {
    logic [7:0]        syndrome;
    logic [EntryW-1:0] entry;
  } ras_chk_t;

  localparam int unsigned ChkW = $bits(ras_chk_t);

  // The waiting events are plain vectors (not an array of structs), so that the fault
  // injection's target table can name them.
  logic     [NumHarts-1:0]           wait_valid_q;
  logic     [NumHarts-1:0]           wait_valid_d;
  logic     [NumHarts-1:0][ChkW-1:0] wait_q;
  logic     [NumHarts-1:0][ChkW-1:0] wait_d;
  ras_chk_t [NumHarts-1:0]           chk;
  logic     [NumHarts-1:0]           gnt;

  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      chk[h] = '{syndrome: chk_syndrome_i[h], entry: chk_entry_i[h]};
    end
  end

  // Waiting events go first, lowest hart first; with none waiting, the lowest new one.
  always_comb begin
    logic done;
    gnt  = '0;
    done = 1'b0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (!done && wait_valid_q[h]) begin
        gnt[h] = 1'b1;
        done   = 1'b1;
      end
    end
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (!done && chk_valid_i[h]) begin
        gnt[h] = 1'b1;
        done   = 1'b1;
      end
    end
  end

  // A granted waiting event leaves and this cycle's new one, if any, takes its place; an
  // event that is not granted waits, and a new one behind it is dropped.
  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (gnt[h]) begin
        wait_valid_d[h] = wait_valid_q[h] && chk_valid_i[h];
        wait_d[h]       = ChkW'(chk[h]);
      end else if (wait_valid_q[h]) begin
        wait_valid_d[h] = 1'b1;
        wait_d[h]       = wait_q[h];
      end else begin
        wait_valid_d[h] = chk_valid_i[h];
        wait_d[h]       = ChkW'(chk[h]);
      end
    end
  end

  // The granted event.
  idscp_err_event_t               err_d;
  ras_chk_t                       gnt_chk;
  logic             [HartIdW-1:0] gnt_hart;

  always_comb begin
    gnt_chk  = '0;
    gnt_hart = '0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (gnt[h]) begin
        gnt_chk  = wait_valid_q[h] ? ras_chk_t'(wait_q[h]) : chk[h];
        gnt_hart = HartIdW'(h);
      end
    end
    err_d = ErrEventNone;
    if (|gnt) begin
      err_d.valid          = 1'b1;
      err_d.src            = ErrSrcBtb;
      err_d.sev            = SevCorrectable;
      err_d.addr           = PhysAddrW'(gnt_chk.entry);
      err_d.syndrome       = gnt_chk.syndrome;
      err_d.requester.kind = SrcHart;
      err_d.requester.hart = gnt_hart;
    end
  end

  idscp_err_event_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q <= '0;
      wait_q       <= '0;
      err_q        <= ErrEventNone;
    end else begin
      wait_valid_q <= wait_valid_d;
      wait_q       <= wait_d;
      err_q        <= err_d;
    end
  end

  assign err_o = err_q;

  `IDSCP_ASSERT(GrantOneHot, $onehot0(gnt))
  `IDSCP_ASSERT(GrantWhenAny, (|(wait_valid_q | chk_valid_i)) |-> (|gnt))
  `IDSCP_ASSERT(WaitingFirst, (|wait_valid_q) |-> (|(gnt & wait_valid_q)))
  `IDSCP_ASSERT_KNOWN(ErrValidKnown, err_o.valid)

endmodule
