// What the debugger on the APB4 debug port changes in the architectural state, learnt from the
// APB agent's monitor (register offsets and fields from the register map, section "Debug port
// registers (APB)"), for the retirement scoreboard:
// * abstract register writes (ABS_DATA, then ABS_CMD with WRITE): applied to the context's
//   model when the debugger's next ABS_STATUS read shows the command done without error
//   (a command to a running hart, or to a register the hart lacks, is refused and changes
//   nothing); GPRs, the resume pc and the standard CSRs 34 to 41;
// * triggers (TRIG_ADDR, TRIG_CTRL of context c, trigger t): the control-core model holds its
//   trigger registers (set_trigger); for a compute hart the scoreboard arms the
//   breakpoint-exception triggers (ACTION 1); an enter-debug trigger only halts;
// * RESUME: no trigger fires on the first instruction after a resume (trig_skip);
// * system bus writes (SB_ADDR, SB_DATA, SB_CMD with WRITE) into the memory window, applied to
//   the model's memory when the next SB_STATUS read shows them done without error.
// Halts and single steps change no commit stream, so they are not followed.
class tb_top_dbg_shadow;

  localparam logic [11:0] OffResume = 12'h014;
  localparam logic [11:0] OffAbsCmd = 12'h020;
  localparam logic [11:0] OffAbsData = 12'h024;
  localparam logic [11:0] OffAbsStatus = 12'h028;
  localparam logic [11:0] OffSbAddr = 12'h040;
  localparam logic [11:0] OffSbData = 12'h044;
  localparam logic [11:0] OffSbCmd = 12'h048;
  localparam logic [11:0] OffSbStatus = 12'h04C;
  localparam logic [11:0] OffTrigFirst = 12'h100;

  tb_top_retire_sb        sb;
  logic            [31:0] abs_data;
  bit                     abs_pending;
  int unsigned            abs_ctx;
  int unsigned            abs_reg;
  logic            [31:0] abs_value;
  logic            [31:0] sb_addr;
  logic            [31:0] sb_data;
  bit                     sb_pending;
  logic            [31:0] sb_wr_addr;
  logic            [31:0] sb_wr_data;
  int unsigned            sb_wr_bytes;
  bit                     sb_inc;
  bit                     sb_cmd_pending;
  logic            [31:0] trig_addr      [8][4];
  logic            [31:0] trig_ctrl      [8][4];
  longint unsigned        abs_writes;
  longint unsigned        sb_writes;

  function new(tb_top_retire_sb sb_i);
    sb             = sb_i;
    abs_data       = '0;
    abs_pending    = 1'b0;
    sb_addr        = '0;
    sb_data        = '0;
    sb_pending     = 1'b0;
    sb_inc         = 1'b0;
    sb_cmd_pending = 1'b0;
    abs_writes     = 0;
    sb_writes      = 0;
    foreach (trig_addr[c, t]) begin
      trig_addr[c][t] = '0;
      trig_ctrl[c][t] = '0;
    end
  endfunction

  function void trig_update(int unsigned c, int unsigned t);
    logic [31:0] v = trig_ctrl[c][t];
    if (c > sb.num_harts) return;
    if (c == 0) sb.cpx.ctrl.set_trigger(t, trig_addr[c][t], v);
    else sb.trig_set(c, t, trig_addr[c][t], v[2:0], v[4] && (v[2:0] != 3'b000));
  endfunction

  function void apb(idscp_apb_txn t);
    logic [11:0] a = t.addr[11:0];
    if (t.slverr) return;
    if (t.write) begin
      if (a == OffAbsData) abs_data = t.wdata;
      if (a == OffAbsCmd) begin
        abs_pending = t.wdata[8];
        abs_ctx     = 32'(t.wdata[14:12]);
        abs_reg     = 32'(t.wdata[5:0]);
        abs_value   = abs_data;
      end
      if (a == OffResume) begin
        for (int unsigned c = 0; c <= sb.num_harts; c++) begin
          idscp_model_pkg::idscp_model_hart m;
          m = sb.hart_of(c);
          if (t.wdata[c]) m.trig_skip = 1'b1;
        end
      end
      if (a == OffSbAddr) sb_addr = t.wdata;
      if (a == OffSbData) sb_data = t.wdata;
      if (a == OffSbCmd) begin
        sb_pending     = t.wdata[4];
        sb_wr_addr     = sb_addr;
        sb_wr_data     = sb_data;
        sb_wr_bytes    = 32'(1) << t.wdata[1:0];
        sb_inc         = t.wdata[8];
        sb_cmd_pending = 1'b1;
      end
      if (a >= OffTrigFirst && a < OffTrigFirst + 12'h100) begin
        int unsigned c = 32'(a[7:5]);
        int unsigned k = 32'(a[4:3]);
        if (a[2]) trig_ctrl[c][k] = t.wdata;
        else trig_addr[c][k] = t.wdata;
        trig_update(c, k);
      end
    end else begin
      if (a == OffAbsStatus && !t.rdata[0]) begin
        if (abs_pending && !t.rdata[1] && abs_ctx <= sb.num_harts) begin
          sb.reg_write(abs_ctx, abs_reg, abs_value, "debug module");
          abs_writes++;
        end
        abs_pending = 1'b0;
      end
      if (a == OffSbStatus && !t.rdata[0]) begin
        // A successful access with INC moves the address.
        if (sb_cmd_pending && sb_inc && !t.rdata[1]) sb_addr = sb_addr + 32'(sb_wr_bytes);
        sb_cmd_pending = 1'b0;
        if (sb_pending && !t.rdata[1] && sb.cpx.mem.region(
                sb_wr_addr
            ) == idscp_pkg::RegionMem) begin
          sb.cpx.mem.write(sb_wr_addr, sb_wr_bytes, sb_wr_data);
          sb_writes++;
        end
        sb_pending = 1'b0;
      end
    end
  endfunction

endclass
