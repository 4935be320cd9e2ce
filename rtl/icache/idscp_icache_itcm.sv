// ITCM bypass of the instruction cache: per-hart fetch entries and the compute fetch TCM port.
//
// C0: while some hart's entry waits (ItWait), the TCM request is the read of the head entry,
// from registers, in every cycle until the TCM takes it; the head is a round-robin pointer over
// the waiting entries that moves only when its entry leaves ItWait (its grant, the hart's
// cancel). Otherwise the request is the accepted front-end fetch (fe_valid_i) of a hart whose
// entry is idle. A front-end fetch that matches its hart's entry in ItFill or ItReady is served
// from the entry (fe_hit). C1: the fetch is served when the TCM took it in C0 or it hit its
// entry; a fetch not served makes its hart's entry wait for its word (a waiting entry takes the
// newer word), unless the entry holds or is about to hold that word, or the fetch came in the
// cycle of its hart's own unserved answer (which the front end drops). A granted read's entry
// takes the TCM's response in the next cycle (ItFill, then ItReady). wait_o[h] (registers): the
// hart's entry waits; the hart's wake follows its fall. inv_i drops the entries that hold data
// or whose data are in flight (a read granted in the cycle of inv_i reads after it and is
// kept); hart_cancel_i[h] (level) drops the hart's entry and withdraws its request. The
// request's valid sees the front end's request and registers only; the TCM's ready enters the
// entry and head registers through their last select.
module idscp_icache_itcm
  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_icache_pkg::*;
#(
    parameter int unsigned NumHarts = 4,
    // Derived, do not override
    parameter int unsigned HartSelW = (NumHarts > 1) ? $clog2(NumHarts) : 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // C0: the accepted ITCM-region fetch of a hart that is not cancelled
    input  logic                          fe_valid_i,
    input  logic           [ HartIdW-1:0] fe_hart_i,
    input  logic           [        31:3] fe_addr_i,
    // C1: the fetch accepted in the last cycle, as registered by the cache
    input  logic                          c1_valid_i,       // ITCM region, hart not cancelled
    input  logic           [ HartIdW-1:0] c1_hart_i,
    input  logic           [        31:3] c1_addr_i,
    output logic                          c1_hit_o,         // served
    output logic           [        63:0] c1_rdata_o,
    output logic                          c1_err_o,
    // Hart control and invalidation
    input  logic           [NumHarts-1:0] hart_cancel_i,
    input  logic                          inv_i,
    output logic           [NumHarts-1:0] wait_o,           // the hart's entry waits
    output logic           [NumHarts-1:0] busy_o,           // ... or its read is in flight
    // TCM requester (compute fetch port)
    output logic                          tcm_req_valid_o,
    input  logic                          tcm_req_ready_i,
    output idscp_tcm_req_t                tcm_req_o,
    input  logic                          tcm_rsp_valid_i,
    input  idscp_tcm_rsp_t                tcm_rsp_i
);

  `include "idscp_assert.svh"

  `IDSCP_PARAM_CHECK(gen_harts_check, (NumHarts >= 1) && (NumHarts <= 4),
                     "idscp_icache_itcm: NumHarts must be 1 to 4")

  itcm_state_e [NumHarts-1:0]       st_q;
  itcm_state_e [NumHarts-1:0]       st_d;
  logic        [NumHarts-1:0][31:3] addr_q;
  logic        [NumHarts-1:0][63:0] data_q;
  logic        [NumHarts-1:0]       err_q;
  logic        [NumHarts-1:0]       waiting;
  logic        [HartSelW-1:0]       head_q;
  logic        [HartSelW-1:0]       head_d;
  logic                             any_wait;
  logic        [HartSelW-1:0]       fe_h;
  logic        [HartSelW-1:0]       c1_h;
  logic                             fe_idle;
  logic                             fe_send;  // the front-end fetch goes to the TCM
  logic                             ent_send;  // the head entry's read goes to the TCM
  logic                             ent_gnt;
  logic                             fe_gnt;
  logic                             fe_hit;
  logic                             c1_fe_gnt_q;
  logic                             c1_hit_q;
  logic                             ent_rsp_q;  // the head's read was granted in the last cycle
  logic                             c1_shadow_q;  // sent in the cycle of its hart's hit = 0
  logic                             c1_miss;  // the fetch in C1 is not served
  logic                             c1_live_miss;  // ... and the front end keeps its answer
  logic                             c1_same;  // it asks for its entry's word

  // Hart numbers past NumHarts do not reach the cache (its assertion); the index is forced
  // into range so that no dynamic index leaves the arrays.
  assign fe_h = (32'(fe_hart_i) < NumHarts) ? HartSelW'(fe_hart_i) : '0;
  assign c1_h = (32'(c1_hart_i) < NumHarts) ? HartSelW'(c1_hart_i) : '0;

  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      waiting[h] = (st_q[h] == ItWait);
      busy_o[h]  = (st_q[h] == ItWait) || (st_q[h] == ItFill);
    end
  end

  assign any_wait = |waiting;
  assign wait_o = waiting;

  // ------------------------------------------------------------------------------------------
  // C0: the TCM request
  // ------------------------------------------------------------------------------------------
  // The head points at a waiting entry whenever one waits (assertion), so any_wait alone
  // selects the entry; a cancelled head withdraws its read in the cycle of the cancel.
  assign fe_idle = (st_q[fe_h] == ItIdle);
  assign ent_send = any_wait && !hart_cancel_i[head_q];
  assign fe_send = fe_valid_i && !any_wait && fe_idle;
  assign tcm_req_valid_o = ent_send || fe_send;
  assign ent_gnt = ent_send && tcm_req_ready_i;
  assign fe_gnt = fe_send && tcm_req_ready_i;
  assign fe_hit   = fe_valid_i && ((st_q[fe_h] == ItFill) || (st_q[fe_h] == ItReady)) &&
                    (addr_q[fe_h] == fe_addr_i);

  always_comb begin
    tcm_req_o          = '0;
    tcm_req_o.addr     = any_wait ? {addr_q[head_q], 3'b000} : {fe_addr_i, 3'b000};
    tcm_req_o.we       = 1'b0;
    tcm_req_o.be       = '1;
    tcm_req_o.amo      = AmoNone;
    tcm_req_o.src.kind = SrcHart;
    tcm_req_o.src.hart = any_wait ? HartIdW'(head_q) : fe_hart_i;
  end

  // ------------------------------------------------------------------------------------------
  // C1: the answer
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_fe_gnt_q <= 1'b0;
      c1_hit_q    <= 1'b0;
      ent_rsp_q   <= 1'b0;
      c1_shadow_q <= 1'b0;
    end else begin
      c1_fe_gnt_q <= fe_gnt;
      c1_hit_q    <= fe_hit;
      ent_rsp_q   <= ent_gnt;
      c1_shadow_q <= fe_valid_i && c1_live_miss && (fe_h == c1_h);
    end
  end

  // A granted front-end fetch takes the TCM's response; a hit on the entry its held word (the
  // word of an entry in ItFill at the hit is loaded at the end of that cycle, below).
  assign c1_hit_o     = c1_valid_i && (c1_fe_gnt_q || c1_hit_q);
  assign c1_rdata_o   = c1_fe_gnt_q ? tcm_rsp_i.rdata : data_q[c1_h];
  assign c1_err_o     = c1_fe_gnt_q ? (tcm_rsp_i.err || tcm_rsp_i.poison) : err_q[c1_h];

  // ------------------------------------------------------------------------------------------
  // Entries
  // ------------------------------------------------------------------------------------------
  // The fetch in C1 was not served: its entry waits for that word (a waiting entry's read
  // changes to it, keeping its turn), unless the entry holds that word or is about to (a read
  // granted in the cycle of the fetch). A fetch sent in the cycle of its hart's own unserved
  // answer is dropped by the front end (its request of that cycle is discarded), so it changes
  // no entry: else the dropped next word would take the entry from the word the hart asks for
  // again after its wake.
  assign c1_miss      = c1_valid_i && !c1_fe_gnt_q && !c1_hit_q;
  assign c1_live_miss = c1_miss && !c1_shadow_q;
  assign c1_same      = (addr_q[c1_h] == c1_addr_i);

  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      logic is_head;
      logic c1_mine;
      is_head = (32'(head_q) == h);
      c1_mine = c1_live_miss && (32'(c1_h) == h);
      st_d[h] = st_q[h];
      unique case (st_q[h])
        ItIdle: begin
          if (c1_mine) st_d[h] = ItWait;
        end
        ItWait: begin
          if (is_head && ent_gnt && !(c1_mine && !c1_same)) st_d[h] = ItFill;
        end
        ItFill, ItReady: begin
          if (c1_mine && !c1_same) begin
            st_d[h] = ItWait;
          end else if (inv_i || (fe_hit && (32'(fe_h) == h))) begin
            st_d[h] = ItIdle;
          end else begin
            st_d[h] = ItReady;
          end
        end
        default: st_d[h] = ItIdle;
      endcase
      if (hart_cancel_i[h]) st_d[h] = ItIdle;
    end
  end

  // Head: stays on its entry until its grant (or while it waits), then the next waiting entry
  // after it, or itself when no other entry waits. The other
  // entries' next states do not depend on the TCM's ready, so the round-robin pick runs in
  // parallel with the grant, which only chooses between keeping the head and the pick.
  logic [NumHarts-1:0] others_d;
  logic [HartSelW-1:0] rr_pick;

  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      others_d[h] = (st_d[h] == ItWait) && (32'(head_q) != h);
    end
  end

  always_comb begin
    rr_pick = head_q;
    for (int k = int'(NumHarts) - 1; k >= 1; k--) begin
      int unsigned idx;
      idx = 32'(head_q) + 32'(k);
      if (idx >= NumHarts) idx = idx - NumHarts;
      if (others_d[idx]) rr_pick = HartSelW'(idx);
    end
  end

  // A head granted in the cycle in which its hart's newer word arrives keeps waiting, but
  // passes the turn on like any granted head.
  assign head_d = ((st_d[head_q] == ItWait) && !ent_gnt) ? head_q : rr_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q   <= {NumHarts{ItIdle}};
      head_q <= '0;
    end else begin
      st_q   <= st_d;
      head_q <= head_d;
    end
  end

  // The word a fetch waits for; the data of a granted read (loaded in ItFill whatever the
  // next state, so that a hit taken in that cycle answers with them).
  always_ff @(posedge clk_i) begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if ((st_d[h] == ItWait) && (32'(c1_h) == h) && c1_live_miss) begin
        addr_q[h] <= c1_addr_i;
      end
      if (st_q[h] == ItFill) begin
        data_q[h] <= tcm_rsp_i.rdata;
        err_q[h]  <= tcm_rsp_i.err || tcm_rsp_i.poison;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  logic [NumHarts-1:0] filling;
  logic                unused_rsp_valid;  // implied by the grants; only checked

  assign unused_rsp_valid = tcm_rsp_valid_i;

  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) filling[h] = (st_q[h] == ItFill);
  end

  `IDSCP_ASSERT(HeadWaits, any_wait |-> waiting[head_q])
  `IDSCP_ASSERT(HeadInRange, 32'(head_q) < NumHarts)
  `IDSCP_ASSERT(OneFill, $onehot0(filling))
  `IDSCP_ASSERT(SendOneSource, !(ent_send && fe_send))
  `IDSCP_ASSERT(TcmRspWhenGranted, tcm_rsp_valid_i == (ent_rsp_q || c1_fe_gnt_q))
  `IDSCP_ASSERT(FillAfterGrant, (|filling) |-> ent_rsp_q)
  `IDSCP_ASSERT(NoHitAndGrant, !(fe_hit && fe_gnt))
  `IDSCP_ASSERT(NoReqForCancelled,
                tcm_req_valid_o |-> !hart_cancel_i[HartSelW'(tcm_req_o.src.hart)])
  // A waiting entry's read is presented in every cycle until it is granted.
  for (genvar gh = 0; gh < NumHarts; gh++) begin : gen_assert_hart
    `IDSCP_ASSERT(
        WaitUntilGranted,
        (waiting[gh] && !hart_cancel_i[gh] && !(ent_gnt && (32'(head_q) == gh))) |=> waiting[gh])
  end
  `IDSCP_ASSERT_KNOWN(TcmReqValidKnown, tcm_req_valid_o)
  `IDSCP_ASSERT_KNOWN_IF(TcmReqKnown, tcm_req_o, tcm_req_valid_o)
  `IDSCP_ASSERT_KNOWN(WaitKnown, wait_o)

endmodule
