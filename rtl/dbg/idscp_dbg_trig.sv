// Debug module trigger registers of one hart: four TRIG_ADDR / TRIG_CTRL pairs.
//
// The configuration goes to the hart as levels from flops (trig_o); the hart matches and
// reports each trigger that fired with a one-cycle pulse on trig_hit_i, which sets the
// trigger's HIT bit (a hit wins over a clear of HIT in the same cycle). Writes come from the
// APB port for the trigger instances Base .. Base + 3 of the group (index 4 * hart + t).
module idscp_dbg_trig
  import idscp_pkg::*;
  import idscp_dbg_pkg::*;
#(
    parameter int unsigned Base = 0  // group index of trigger 0 of this hart
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Register writes from the APB port
    input  dbg_wr_t                             wr_i,
    // Registers for the read multiplexer
    output logic            [NumTrig-1:0][31:0] addr_o,     // TRIG_ADDR
    output logic            [NumTrig-1:0][31:0] ctrl_o,     // TRIG_CTRL
    // Hart
    output idscp_dbg_trig_t                     trig_o,
    input  logic            [NumTrig-1:0]       trig_hit_i
);

  `include "idscp_assert.svh"
  import idscp_reg_pkg::*;

  localparam logic [31:0] CtrlCfgMask = DbgTrigCtrlExecMask | DbgTrigCtrlLoadMask |
                                        DbgTrigCtrlStoreMask | DbgTrigCtrlActionMask;

  for (genvar t = 0; t < NumTrig; t++) begin : gen_trig
    logic        sel;
    logic        addr_we;
    logic        ctrl_we;
    logic [31:0] addr_q;
    logic [31:0] cfg_q;  // EXEC, LOAD, STORE, ACTION at their bit positions
    logic        hit_q;
    logic        hit_d;

    assign sel     = wr_i.valid && (32'(wr_i.trig) == (Base + t));
    assign addr_we = sel && (wr_i.sel == SelTrigAddr);
    assign ctrl_we = sel && (wr_i.sel == SelTrigCtrl);

    always_comb begin : p_hit
      hit_d = hit_q;
      if (ctrl_we && wr_i.be_bits[DbgTrigCtrlHitLsb] && wr_i.data[DbgTrigCtrlHitLsb]) begin
        hit_d = 1'b0;
      end
      if (trig_hit_i[t]) begin
        hit_d = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : p_hit_reg
      if (!rst_ni) begin
        hit_q <= 1'b0;
      end else begin
        hit_q <= hit_d;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : p_addr_reg
      if (!rst_ni) begin
        addr_q <= '0;
      end else if (addr_we) begin
        addr_q <= reg_write_masked(addr_q, wr_i.data, wr_i.be_bits, DbgTrigAddrWrMask);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : p_cfg_reg
      if (!rst_ni) begin
        cfg_q <= '0;
      end else if (ctrl_we) begin
        cfg_q <= reg_write_masked(cfg_q, wr_i.data, wr_i.be_bits, CtrlCfgMask);
      end
    end

    assign addr_o[t]            = addr_q;
    assign ctrl_o[t]            = cfg_q | (32'(hit_q) << DbgTrigCtrlHitLsb);
    assign trig_o.addr[t]       = addr_q;
    assign trig_o.exec_en[t]    = cfg_q[DbgTrigCtrlExecLsb];
    assign trig_o.load_en[t]    = cfg_q[DbgTrigCtrlLoadLsb];
    assign trig_o.store_en[t]   = cfg_q[DbgTrigCtrlStoreLsb];
    assign trig_o.action_exc[t] = cfg_q[DbgTrigCtrlActionLsb];
  end

  `IDSCP_ASSERT_KNOWN(TrigKnown, trig_o)

endmodule
