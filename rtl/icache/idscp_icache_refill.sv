// Refill engines of the instruction cache: one per hart, AXI4 read channels, data writes.
//
// alloc_i[h] (from the lookup stage) starts engine h on line alloc_line_i into way
// alloc_way_i. Each engine invalidates the victim's tag (tag_req_o until tag_gnt_i), requests
// the shared AXI4 read address register (round-robin; the register holds AR stable until
// ar_ready), receives four 64-bit INCR beats routed by ID index = hart and writes each into the
// data RAM of its way (data_we_o, at most one beat per cycle), keeping each beat's parity
// (beat_par_i) for the line's metadata word (eng_dpar_o), then writes the tag valid (tag_req_o
// with tag_wr_valid_o) and spends one cycle in Done with its line still busy. A beat
// with SLVERR, DECERR or RUSER poison fails the refill: the tag is not validated and fail_o[h]
// pulses with the engine's line still on eng_line_o. RLAST is checked: a burst that ends early
// or runs past four beats fails the refill as well (surplus beats are taken and not written, so
// the engine leaves Data only with the beat carrying RLAST) and raises err_o. inv_i
// (invalidate all) stops every active refill from validating its line. cancel_i[h] drops engine
// h before its AR is sent; once sent, the engine is orphaned: it keeps its ID busy until the
// burst's last beat, writes nothing valid and raises no failure. r_ready is always high; AW and
// W are never used.
module idscp_icache_refill
  import idscp_axi_pkg::*;
  import idscp_icache_pkg::*;
#(
    parameter int unsigned NumHarts = 4,
    parameter int unsigned Ways     = 2,
    parameter int unsigned Sets     = 256,
    // Derived, do not override
    parameter int unsigned IdxW     = $clog2(Sets),
    parameter int unsigned WayW     = (Ways > 1) ? $clog2(Ways) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    // Allocation from the lookup stage
    input logic [NumHarts-1:0] alloc_i,
    input logic [31:LineOffW] alloc_line_i,
    input logic [WayW-1:0] alloc_way_i,
    input logic inv_i,  // invalidate-all pulse
    input logic [NumHarts-1:0] cancel_i,  // hart restart: drop or orphan the hart's engine
    // Engine status
    output logic [NumHarts-1:0] eng_busy_o,
    output logic [NumHarts-1:0][31:LineOffW] eng_line_o,
    output logic [NumHarts-1:0][WayW-1:0] eng_way_o,
    output logic [NumHarts-1:0] eng_orphan_o,  // busy only until a cancelled burst ends
    output logic [NumHarts-1:0] fail_o,  // refill ended with a bus error
    // Tag writes (Inval: invalid, Valid: valid)
    output logic [NumHarts-1:0] tag_req_o,
    output logic [NumHarts-1:0] tag_wr_valid_o,
    input logic [NumHarts-1:0] tag_gnt_i,
    // Data RAM write
    output logic data_we_o,
    output logic [WayW-1:0] data_way_o,
    output logic [IdxW+WordSelW-1:0] data_addr_o,
    output logic [63:0] data_o,
    input logic [DataParW-1:0] beat_par_i,  // parity of the beat written in this cycle
    output logic [NumHarts-1:0][LineParW-1:0] eng_dpar_o,  // data parity of the line filled
    // Burst length violation (ErrSrcBusRead, registered)
    output idscp_pkg::idscp_err_event_t err_o,
    // AXI4 client port
    output axi_mgr_req_t axi_req_o,
    input axi_mgr_rsp_t axi_rsp_i
);

  `include "idscp_assert.svh"

  localparam int unsigned EngW = (NumHarts > 1) ? $clog2(NumHarts) : 1;
  localparam logic [2:0] ArSizeWord = 3'd3;  // 8 bytes per beat
  localparam logic [7:0] ArLenLine = 8'd3;  // four beats per line
  localparam logic [2:0] ArProtInsn = 3'b100;  // instruction, secure, unprivileged
  localparam logic [WordSelW-1:0] LastBeat = WordSelW'(BeatsPerLine - 1);

  `IDSCP_PARAM_CHECK(gen_harts_check, (NumHarts >= 1) && (NumHarts <= 4),
                     "idscp_icache_refill: NumHarts must be 1 to 4")
  `IDSCP_PARAM_CHECK(gen_ways_check, (Ways == 1) || (Ways == 2),
                     "idscp_icache_refill: Ways must be 1 or 2")

  // ------------------------------------------------------------------------------------------
  // Read address register, shared by the engines
  // ------------------------------------------------------------------------------------------
  logic                ar_valid_q;
  logic [    EngW-1:0] ar_eng_q;
  logic [ 31:LineOffW] ar_line_q;
  logic                ar_free;  // the register can take a new address this cycle
  logic [NumHarts-1:0] ar_req;  // engines in Addr
  logic [NumHarts-1:0] ar_gnt;
  logic [    EngW-1:0] ar_gnt_idx;
  logic                ar_load;
  logic [ 31:LineOffW] ar_gnt_line;

  assign ar_free = !ar_valid_q || axi_rsp_i.ar_ready;
  assign ar_load = ar_free && (|ar_req);

  idscp_arb_rr #(
      .N(NumHarts)
  ) u_ar_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ar_req),
      .advance_i(ar_load),
      .gnt_o    (ar_gnt),
      .gnt_idx_o(ar_gnt_idx)
  );

  always_comb begin
    ar_gnt_line = '0;
    for (int unsigned e = 0; e < NumHarts; e++) begin
      if (ar_gnt[e]) begin
        ar_gnt_line = ar_gnt_line | eng_line_o[e];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_eng_q   <= '0;
    end else if (ar_free) begin
      ar_valid_q <= ar_load;
      if (ar_load) begin
        ar_eng_q <= ar_gnt_idx;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      ar_line_q <= ar_gnt_line;
    end
  end

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar_valid = ar_valid_q;
    axi_req_o.ar.id    = '{class_: IdClassIcacheRefill, index: 3'(ar_eng_q)};
    axi_req_o.ar.addr  = MgrAddrW'({ar_line_q, {LineOffW{1'b0}}});
    axi_req_o.ar.len   = ArLenLine;
    axi_req_o.ar.size  = ArSizeWord;
    axi_req_o.ar.burst = BurstIncr;
    axi_req_o.ar.cache = CacheWbRwAlloc;
    axi_req_o.ar.prot  = ArProtInsn;
    axi_req_o.r_ready  = 1'b1;
    axi_req_o.b_ready  = 1'b1;  // no writes are issued; a stray response is not held
  end

  // ------------------------------------------------------------------------------------------
  // Read data routing
  // ------------------------------------------------------------------------------------------
  logic                r_beat;
  logic [NumHarts-1:0] r_beat_eng;
  logic                r_beat_err;

  assign r_beat = axi_rsp_i.r_valid && (axi_rsp_i.r.id.class_ == IdClassIcacheRefill);
  assign r_beat_err = (axi_rsp_i.r.resp == RespSlvErr) || (axi_rsp_i.r.resp == RespDecErr) ||
                      axi_rsp_i.r.user[RUserPoison];

  always_comb begin
    for (int unsigned e = 0; e < NumHarts; e++) begin
      r_beat_eng[e] = r_beat && (32'(axi_rsp_i.r.id.index) == e);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Engines
  // ------------------------------------------------------------------------------------------
  rf_state_e [NumHarts-1:0]               eng_state;
  logic      [NumHarts-1:0][WordSelW-1:0] eng_beat;
  logic      [NumHarts-1:0]               eng_drain;  // surplus beats: taken, not written
  logic      [NumHarts-1:0]               eng_short;  // this beat ends the burst early
  logic      [NumHarts-1:0]               eng_long;  // the fourth beat lacks RLAST

  for (genvar ge = 0; ge < NumHarts; ge++) begin : gen_eng
    rf_state_e                state_q;
    rf_state_e                state_d;
    logic      [WordSelW-1:0] beat_q;
    logic                     fail;
    logic                     err_q;  // a beat of this refill had an error
    logic                     err_d;
    logic                     no_valid_q;  // an invalidation arrived: do not validate
    logic                     no_valid_d;
    logic                     orphan_q;  // the hart was cancelled after the AR was sent
    logic                     orphan_d;
    logic                     drain_q;  // four beats in, RLAST not yet seen
    logic                     drain_d;
    logic      [WordSelW-1:0] beat_d;
    logic                     beat_last;
    logic                     burst_end;
    logic      [ 31:LineOffW] line_q;
    logic      [    WayW-1:0] way_q;
    logic      [LineParW-1:0] dpar_q;  // parity of the beats written so far

    assign beat_last = r_beat_eng[ge] && (beat_q == LastBeat) && !drain_q;
    assign burst_end = r_beat_eng[ge] && axi_rsp_i.r.last;

    always_comb begin
      state_d    = state_q;
      err_d      = err_q;
      no_valid_d = no_valid_q || (inv_i && (state_q != RfIdle)) || cancel_i[ge];
      orphan_d   = orphan_q;
      drain_d    = drain_q;
      beat_d     = beat_q;
      fail       = 1'b0;
      unique case (state_q)
        // Free: a miss of this hart allocates it.
        RfIdle: begin
          no_valid_d = no_valid_q;
          if (alloc_i[ge]) begin
            state_d    = RfInval;
            err_d      = 1'b0;
            no_valid_d = inv_i;
            orphan_d   = 1'b0;
            drain_d    = 1'b0;
            beat_d     = '0;
          end
        end
        // Victim tag invalid before any data beat can reach the way. A cancel drops the
        // engine; the victim stays invalid, which is harmless.
        RfInval: begin
          if (cancel_i[ge]) begin
            state_d = RfIdle;
          end else if (tag_gnt_i[ge]) begin
            state_d = RfAddr;
          end
        end
        // Waiting for the read address register (not requested while cancelled).
        RfAddr: begin
          if (cancel_i[ge]) begin
            state_d = RfIdle;
          end else if (ar_load && ar_gnt[ge]) begin
            state_d = RfData;
          end
        end
        // Beats in order of address; the beat with RLAST ends the data phase. RLAST before the
        // fourth beat, or a fourth beat without it, is an error; beats past the fourth are
        // drained.
        RfData: begin
          orphan_d = orphan_q || cancel_i[ge];
          if (r_beat_eng[ge]) begin
            beat_d = beat_q + 1'b1;
            err_d  = err_q || r_beat_err || eng_short[ge] || eng_long[ge];
            if (beat_last && !burst_end) begin
              drain_d = 1'b1;
            end
            if (burst_end) begin
              if (orphan_d) begin
                state_d = RfDone;
              end else if (err_d) begin
                fail    = 1'b1;
                state_d = RfDone;
              end else if (no_valid_d) begin
                state_d = RfDone;
              end else begin
                state_d = RfValid;
              end
            end
          end
        end
        // Tag valid, unless an invalidation or a cancel arrived meanwhile.
        RfValid: begin
          if (no_valid_q || tag_gnt_i[ge]) begin
            state_d = RfDone;
          end
        end
        // The validated tag is visible to every lookup from the next cycle on.
        RfDone: begin
          state_d = RfIdle;
        end
        default: begin
          state_d = RfIdle;
        end
      endcase
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q    <= RfIdle;
        err_q      <= 1'b0;
        no_valid_q <= 1'b0;
        orphan_q   <= 1'b0;
        drain_q    <= 1'b0;
        beat_q     <= '0;
      end else begin
        state_q    <= state_d;
        err_q      <= err_d;
        no_valid_q <= no_valid_d;
        orphan_q   <= orphan_d;
        drain_q    <= drain_d;
        beat_q     <= beat_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if ((state_q == RfIdle) && alloc_i[ge]) begin
        line_q <= alloc_line_i;
        way_q  <= alloc_way_i;
      end
    end

    // Data parity of each written beat, stored with the tag at validation.
    always_ff @(posedge clk_i) begin
      if (r_beat_eng[ge] && !drain_q) begin
        dpar_q[beat_q*DataParW+:DataParW] <= beat_par_i;
      end
    end

    assign eng_state[ge] = state_q;
    assign eng_beat[ge] = beat_q;
    assign eng_drain[ge] = drain_q;
    assign eng_short[ge] = r_beat_eng[ge] && axi_rsp_i.r.last && (beat_q != LastBeat) && !drain_q;
    assign eng_long[ge] = beat_last && !axi_rsp_i.r.last;
    assign fail_o[ge] = fail;
    assign eng_busy_o[ge] = (state_q != RfIdle);
    assign eng_orphan_o[ge] = orphan_q && (state_q != RfIdle);
    assign eng_line_o[ge] = line_q;
    assign eng_way_o[ge] = way_q;
    assign eng_dpar_o[ge] = dpar_q;
    assign ar_req[ge] = (state_q == RfAddr) && !cancel_i[ge];
    assign tag_req_o[ge] = (state_q == RfInval) || ((state_q == RfValid) && !no_valid_q);
    assign tag_wr_valid_o[ge] = (state_q == RfValid);
  end

  // ------------------------------------------------------------------------------------------
  // Burst length violations: at most one R beat per cycle, so one event per cycle.
  // ------------------------------------------------------------------------------------------
  idscp_pkg::idscp_err_event_t err_d;
  idscp_pkg::idscp_err_event_t err_q;

  always_comb begin
    err_d                = idscp_pkg::ErrEventNone;
    err_d.src            = idscp_pkg::ErrSrcBusRead;
    err_d.sev            = idscp_pkg::SevUncorrectable;
    err_d.requester.kind = idscp_pkg::SrcHart;
    for (int unsigned e = 0; e < NumHarts; e++) begin
      if (eng_short[e] || eng_long[e]) begin
        err_d.valid                    = 1'b1;
        err_d.addr                     = idscp_pkg::PhysAddrW'({eng_line_o[e], {LineOffW{1'b0}}});
        err_d.syndrome[RefillSynShort] = eng_short[e];
        err_d.syndrome[RefillSynLong]  = eng_long[e];
        err_d.requester.hart           = idscp_pkg::HartIdW'(e);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= idscp_pkg::ErrEventNone;
    end else begin
      err_q <= err_d;
    end
  end

  assign err_o = err_q;

  // ------------------------------------------------------------------------------------------
  // Data RAM write: the beat goes to its engine's way at set and beat index.
  // ------------------------------------------------------------------------------------------
  always_comb begin
    data_way_o  = '0;
    data_addr_o = '0;
    for (int unsigned e = 0; e < NumHarts; e++) begin
      if (r_beat_eng[e] && !eng_drain[e]) begin
        data_way_o  = data_way_o | eng_way_o[e];
        data_addr_o = data_addr_o | {eng_line_o[e][LineOffW+:IdxW], eng_beat[e]};
      end
    end
  end

  assign data_we_o = |(r_beat_eng & ~eng_drain);
  assign data_o    = axi_rsp_i.r.data;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  logic unused_axi;

  assign unused_axi = ^{axi_rsp_i.aw_ready, axi_rsp_i.w_ready, axi_rsp_i.b, axi_rsp_i.b_valid,
                        axi_rsp_i.r.id.index[2]};

  for (genvar ge = 0; ge < NumHarts; ge++) begin : gen_eng_assert
    `IDSCP_ASSERT(AllocOnlyIdle, alloc_i[ge] |-> (eng_state[ge] == RfIdle))
    `IDSCP_ASSERT(BeatOnlyInData, r_beat_eng[ge] |-> (eng_state[ge] == RfData))
    `IDSCP_ASSERT(NoArWhileCancelled, (ar_load && ar_gnt[ge]) |-> !cancel_i[ge])
    `IDSCP_ASSERT(GntOnlyReq, tag_gnt_i[ge] |-> tag_req_o[ge])
  end

  `IDSCP_ASSERT(AllocOneHot, $onehot0(alloc_i))
  `IDSCP_ASSERT(ArGntOneHot, $onehot0(ar_gnt))
  `IDSCP_ASSERT(ArHeld, (ar_valid_q && !axi_rsp_i.ar_ready) |=> (ar_valid_q && $stable(ar_line_q)
                        && $stable(ar_eng_q)))
  `IDSCP_ASSERT(RBeatEngInRange, r_beat |-> (32'(axi_rsp_i.r.id.index) < NumHarts))
  `IDSCP_ASSERT(RBeatOneHot, $onehot0(r_beat_eng))
  `IDSCP_ASSERT_KNOWN(ArValidKnown, axi_req_o.ar_valid)
  `IDSCP_ASSERT_KNOWN_IF(ArKnown, axi_req_o.ar, axi_req_o.ar_valid)
  `IDSCP_ASSERT_KNOWN(RReadyKnown, axi_req_o.r_ready)
  `IDSCP_ASSERT_KNOWN(EngBusyKnown, eng_busy_o)
  `IDSCP_ASSERT_KNOWN(TagReqKnown, tag_req_o)
  `IDSCP_ASSERT_KNOWN(DataWeKnown, data_we_o)
  `IDSCP_ASSERT_KNOWN(ErrValidKnown, err_o.valid)
  `IDSCP_ASSERT_KNOWN_IF(ErrKnown, err_o, err_o.valid)

endmodule
