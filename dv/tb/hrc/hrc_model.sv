// Reference model of the hart run controller, written from its unit page ("Registers",
// "Access rules", "Restart sequence"). step() takes the inputs of one cycle (the request
// accepted in it, the hart status and the memory side's idle lines) and advances the model by
// the clock edge that ends the cycle; the expected outputs after that edge are then read from
// the model (out_* functions, rsp_*). Offsets, field positions and reset values are the
// register map's (idscp_reg_pkg).
class hrc_model;

  typedef enum int {
    SeqIdle    = 0,
    SeqQuiesce = 1,
    SeqReset   = 2,
    SeqHeld    = 3
  } seq_e;

  int unsigned        num_harts;

  // Registers.
  bit                 rst       [MaxHarts];
  bit                 fetch_en  [MaxHarts];
  bit                 quiesce   [MaxHarts];
  bit                 hold      [MaxHarts];
  logic        [31:0] boot_pc   [MaxHarts];
  logic        [31:0] restart_pc[MaxHarts];
  logic        [15:0] timeout;

  // Restart sequence.
  seq_e               seq       [MaxHarts];
  int unsigned        timer     [MaxHarts];
  bit                 first     [MaxHarts];
  bit                 q_timeout [MaxHarts];
  bit                 c_timeout [MaxHarts];
  int unsigned        releases  [MaxHarts];  // completed releases, for the tests

  // Response of the request of the last cycle.
  bit                 rsp_valid;
  bit                 rsp_err;
  logic        [31:0] rsp_rdata;

  function new(int unsigned num_harts);
    this.num_harts = num_harts;
    reset();
  endfunction

  function void reset();
    for (int h = 0; h < MaxHarts; h++) begin
      rst[h]        = 1'b1;
      fetch_en[h]   = 1'b0;
      quiesce[h]    = 1'b0;
      hold[h]       = 1'b0;
      boot_pc[h]    = 32'h8000_0000;
      restart_pc[h] = 32'h8000_0000;
      seq[h]        = SeqIdle;
      timer[h]      = 0;
      first[h]      = 1'b0;
      q_timeout[h]  = 1'b0;
      c_timeout[h]  = 1'b0;
      releases[h]   = 0;
    end
    timeout   = 16'h0100;
    rsp_valid = 1'b0;
    rsp_err   = 1'b0;
    rsp_rdata = '0;
  endfunction

  // Expected outputs after the last step.
  function bit out_rst(int h);
    return rst[h] || (seq[h] == SeqReset) || (seq[h] == SeqHeld);
  endfunction
  function bit out_quiesce(int h);
    return quiesce[h] || (seq[h] == SeqQuiesce);
  endfunction
  function bit out_fetch_en(int h);
    return fetch_en[h];
  endfunction
  function logic [31:0] out_boot_pc(int h);
    return ((seq[h] == SeqReset) || (seq[h] == SeqHeld)) ? restart_pc[h] : boot_pc[h];
  endfunction

  static function logic [31:0] merge(logic [31:0] cur, logic [31:0] wdata, logic [3:0] be,
                                     logic [31:0] wmask);
    logic [31:0] sel;
    sel = {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}} & wmask;
    return (cur & ~sel) | (wdata & sel);
  endfunction

  // One cycle. req_valid/req: the request presented (always accepted); status, ic_idle,
  // lsu_idle: the inputs of the cycle.
  function void step(bit req_valid, idscp_reg_req_t req, idscp_hart_status_t status[MaxHarts],
                     bit ic_idle[MaxHarts], bit lsu_idle[MaxHarts]);
    logic [11:0] off;
    int slot;
    int reg_idx;  // 0 ctrl, 1 boot pc, 2 status, 3 restart pc, 4 time-out, -1 none
    bit err;
    logic [31:0] rdata;
    bit wr;
    bit cmd[MaxHarts];
    bit hold_next[MaxHarts];
    bit quiesced[MaxHarts];
    bit mem_idle[MaxHarts];
    seq_e seq_n[MaxHarts];
    logic [31:0] ctrl_word;
    // Decode of the request.
    off     = req.addr[11:0];
    slot    = int'(off[5:4]);
    reg_idx = -1;
    if (off[11:6] == 0) begin
      case (off[3:0])
        4'h0: reg_idx = 0;
        4'h4: reg_idx = 1;
        4'h8: reg_idx = 2;
        4'hC: reg_idx = 3;
        default: reg_idx = -1;
      endcase
    end else if (off == 12'h040) begin
      reg_idx = 4;
    end
    err = !(req.src.kind inside {SrcCtrl, SrcAxiSub, SrcDebug}) || (reg_idx < 0) ||
          (req.we && (reg_idx == 2));
    wr = req_valid && req.we && !err;
    for (int h = 0; h < MaxHarts; h++) begin
      mem_idle[h] = ic_idle[h] && lsu_idle[h];
      quiesced[h] = status[h].quiesced && mem_idle[h];
      cmd[h] = wr && (reg_idx == 0) && (slot == h) && (h < num_harts) && req.be[0] && req.wdata[3];
      hold_next[h] = hold[h];
      if (wr && (reg_idx == 0) && (slot == h) && req.be[0]) hold_next[h] = req.wdata[4];
    end
    // Read data from the state before the edge.
    rdata = '0;
    if (reg_idx == 4) rdata = {16'h0, timeout};
    else if ((reg_idx >= 0) && (slot < num_harts)) begin
      case (reg_idx)
        0: rdata = {27'h0, hold[slot], 1'b0, quiesce[slot], fetch_en[slot], rst[slot]};
        1: rdata = boot_pc[slot] & 32'hFFFF_FFFE;
        2:
        rdata = {
          24'h0,
          c_timeout[slot],
          q_timeout[slot],
          2'(seq[slot]),
          status[slot].halted,
          quiesced[slot],
          status[slot].sleeping,
          status[slot].running
        };
        default: rdata = restart_pc[slot] & 32'hFFFF_FFFE;
      endcase
    end
    rsp_valid = req_valid;
    if (req_valid) begin
      rsp_err   = err;
      rsp_rdata = (err || req.we) ? '0 : rdata;
    end
    // Restart sequence of each hart.
    for (int h = 0; h < num_harts; h++) begin
      bit release_now;
      bit first_n;  // the next cycle is the first of a reset phase
      release_now = 1'b0;
      first_n     = 1'b0;
      seq_n[h]    = seq[h];
      case (seq[h])
        SeqIdle: begin
          if (cmd[h]) begin
            q_timeout[h] = 1'b0;
            c_timeout[h] = 1'b0;
            timer[h]     = 32'(timeout);
            if (rst[h]) begin
              seq_n[h] = SeqReset;
              first_n  = 1'b1;
            end else begin
              seq_n[h] = SeqQuiesce;
            end
          end
        end
        SeqQuiesce: begin
          if (quiesced[h] || (timer[h] == 0)) begin
            seq_n[h]     = SeqReset;
            first_n      = 1'b1;
            timer[h]     = 32'(timeout);
            q_timeout[h] = !quiesced[h];
          end else begin
            timer[h]--;
          end
        end
        SeqReset: begin
          if (!first[h] && (mem_idle[h] || (timer[h] == 0))) begin
            c_timeout[h] = !mem_idle[h];
            if (hold_next[h]) begin
              seq_n[h] = SeqHeld;
            end else begin
              seq_n[h]    = SeqIdle;
              release_now = 1'b1;
            end
          end else if (timer[h] != 0) begin
            timer[h]--;
          end
        end
        default: begin  // SeqHeld
          if (cmd[h]) begin
            seq_n[h]     = SeqReset;
            first_n      = 1'b1;
            timer[h]     = 32'(timeout);
            q_timeout[h] = 1'b0;
            c_timeout[h] = 1'b0;
          end else if (!hold_next[h]) begin
            seq_n[h]    = SeqIdle;
            release_now = 1'b1;
          end
        end
      endcase
      first[h] = first_n;
      if (release_now) begin
        rst[h]      = 1'b0;
        quiesce[h]  = 1'b0;
        fetch_en[h] = 1'b1;
        releases[h]++;
      end
      seq[h] = seq_n[h];
    end
    // Register writes (after a release of the same cycle).
    if (wr) begin
      if (reg_idx == 4) timeout = 16'(merge({16'h0, timeout}, req.wdata, req.be, 32'h0000_FFFF));
      else if (slot < num_harts) begin
        case (reg_idx)
          0: begin
            ctrl_word = merge(
                {
                  27'h0, hold[slot], 1'b0, quiesce[slot], fetch_en[slot], rst[slot]
                },
                req.wdata,
                req.be,
                32'h0000_0017
            );
            rst[slot] = ctrl_word[0];
            fetch_en[slot] = ctrl_word[1];
            quiesce[slot] = ctrl_word[2];
            hold[slot] = ctrl_word[4];
          end
          1: boot_pc[slot] = merge(boot_pc[slot], req.wdata, req.be, 32'hFFFF_FFFE);
          3: restart_pc[slot] = merge(restart_pc[slot], req.wdata, req.be, 32'hFFFF_FFFE);
          default: ;
        endcase
      end
    end
  endfunction

endclass
