// A random but legal RV32IC program for tb_frontend, and its control flow.
//
// gen() lays out n instructions from base, mixing 16- and 32-bit ones (so 32-bit instructions
// straddle 8-byte fetch words): ALU, load and store instructions, conditional branches (32-bit
// and C.BEQZ/C.BNEZ), JAL, C.J, C.JAL, returns (JALR x0, 0(x1) and C.JR x1) and indirect jumps
// and calls through x6 (JALR, C.JR, C.JALR). Branch and jump targets are instruction starts
// in range; the last instruction jumps back to base. The true outcome of each instruction is
// deterministic: a backward conditional branch is taken trip - 1 times and then falls through,
// a forward one is taken or not by a fixed choice per pc, a return goes to the model's return
// address (or the table when its call stack is empty), an indirect jump to the next entry of a
// small table of instruction starts. A few fetch words can be marked as fetch errors.
class tb_fe_prog;

  bit [31:0] base;
  bit [31:0] starts[$];  // instruction start addresses in order
  bit [15:0] half[bit [31:0]];  // program halfwords
  int unsigned trip[bit [31:0]];  // backward conditional branch: taken trip - 1 times
  bit fwd_taken[bit [31:0]];
  bit [31:0] jalr_tab[$];
  bit err_word[bit [31:0]];  // 8-byte aligned fetch words answered with err

  // Contents of any address: the program, or a fixed pattern outside it.
  function bit [15:0] read_half(bit [31:0] addr);
    bit [31:0] h;
    addr[0] = 1'b0;
    if (half.exists(addr)) return half[addr];
    h = addr ^ 32'h9E37_79B9;
    h = h ^ (h >> 15);
    h = h * 32'h2C1B_3C6D;
    h = h ^ (h >> 12);
    return h[15:0];
  endfunction

  function bit [63:0] read_word(bit [31:0] addr);
    addr[2:0] = '0;
    return {read_half(addr + 6), read_half(addr + 4), read_half(addr + 2), read_half(addr)};
  endfunction

  function bit is_err(bit [31:0] addr);
    addr[2:0] = '0;
    return err_word.exists(addr);
  endfunction

  // Raw instruction at pc: a compressed one in bits 15:0 (upper half zero).
  function bit [31:0] raw_at(bit [31:0] pc);
    bit [15:0] lo = read_half(pc);
    if (lo[1:0] != 2'b11) return {16'h0, lo};
    return {read_half(pc + 2), lo};
  endfunction

  function bit [31:0] random_start();
    return starts[$urandom_range(starts.size()-1)];
  endfunction

  // A legal 32-bit instruction that does not change control flow.
  function bit [31:0] alu32();
    bit [ 4:0] rd = 5'($urandom);
    bit [ 4:0] rs1 = 5'($urandom);
    bit [ 4:0] rs2 = 5'($urandom);
    bit [ 2:0] f3;
    bit [11:0] imm = 12'($urandom);
    case ($urandom_range(
        4
    ))
      0: begin
        f3 = 3'($urandom_range(7));
        if (f3 == 3'b001) imm[11:5] = 7'b0;
        if (f3 == 3'b101) imm[11:5] = $urandom_range(1) ? 7'b0100000 : 7'b0;
        return {imm, rs1, f3, rd, 7'b0010011};
      end
      1: begin
        f3 = 3'($urandom_range(7));
        return {
          ($urandom_range(1) ? 7'b0000001 : ((f3 == 0 || f3 == 5) ? 7'b0100000 : 7'b0)),
          rs2,
          rs1,
          f3,
          rd,
          7'b0110011
        };
      end
      2: return {20'($urandom), rd, ($urandom_range(1) ? 7'b0110111 : 7'b0010111)};
      3: begin
        bit [2:0] ld[5] = '{3'd0, 3'd1, 3'd2, 3'd4, 3'd5};
        return {imm, rs1, ld[$urandom_range(4)], rd, 7'b0000011};
      end
      default: return {imm[11:5], rs2, rs1, 3'($urandom_range(2)), imm[4:0], 7'b0100011};
    endcase
  endfunction

  // A compressed parcel that does not change control flow (a few illegal ones included).
  function bit [15:0] alu16();
    bit [15:0] p;
    bit [31:0] e;
    bit        want_illegal = ($urandom_range(99) < 3);
    forever begin
      p = 16'($urandom);
      if (p[1:0] == 2'b11) continue;
      e = tb_rvc_ref_pkg::rvc_expand(p);
      if (want_illegal) begin
        if (e == 0) return p;
        continue;
      end
      if (e != 0 && !tb_rvc_ref_pkg::is_ctrl(e) && e != 32'h0010_0073) return p;
    end
  endfunction

  typedef enum int {
    KAlu32,
    KAlu16,
    KBr32,
    KBr16,
    KJal,
    KCj,
    KCall32,
    KCall16,
    KRet32,
    KRet16,
    KInd32,
    KIndCall32,
    KInd16,
    KIndCall16,
    KBack
  } kind_e;

  function int unsigned ksize(kind_e k);
    return (k inside {KAlu16, KBr16, KCj, KCall16, KRet16, KInd16, KIndCall16}) ? 2 : 4;
  endfunction

  function void put(bit [31:0] a, bit [31:0] insn, int unsigned size);
    half[a] = insn[15:0];
    if (size == 4) half[a+2] = insn[31:16];
  endfunction

  // Index of a target instruction for the one at i: backward (loop) or forward, within range.
  function int pick_target(int i, int n, int unsigned range, bit backward);
    int j;
    for (int tries = 0; tries < 20; tries++) begin
      if (backward) j = i - $urandom_range(12, 1);
      else j = i + $urandom_range(24, 2);
      if (j < 0) j = 0;
      if (j > n - 1) j = n - 1;
      if (j == i || j == i + 1) continue;
      if (starts[j] > starts[i] && starts[j] - starts[i] >= range) continue;
      if (starts[j] < starts[i] && starts[i] - starts[j] > range) continue;
      return j;
    end
    return -1;
  endfunction

  function void gen(bit [31:0] base, int n, bit loop_heavy, int n_err);
    kind_e        kinds[$];
    bit    [31:0] a;
    this.base = base;
    a = base;
    for (int i = 0; i < n; i++) begin
      int unsigned r = $urandom_range(99);
      kind_e k;
      if (i == n - 1) k = KBack;
      else if (loop_heavy) begin
        if (r < 60) k = r[0] ? KAlu16 : KAlu32;
        else if (r < 80) k = r[0] ? KBr16 : KBr32;
        else if (r < 88) k = r[0] ? KCj : KJal;
        else if (r < 92) k = r[0] ? KCall16 : KCall32;
        else if (r < 96) k = r[0] ? KRet16 : KRet32;
        else k = KAlu32;
      end else begin
        if (r < 62) k = r[0] ? KAlu16 : KAlu32;
        else if (r < 74) k = r[0] ? KBr16 : KBr32;
        else if (r < 80) k = r[0] ? KCj : KJal;
        else if (r < 85) k = r[0] ? KCall16 : KCall32;
        else if (r < 90) k = r[0] ? KRet16 : KRet32;
        else if (r < 93) k = r[0] ? KInd16 : KInd32;
        else if (r < 96) k = r[0] ? KIndCall16 : KIndCall32;
        else k = KAlu32;
      end
      kinds.push_back(k);
      starts.push_back(a);
      a += ksize(k);
    end
    for (int t = 0; t < 6; t++) jalr_tab.push_back(starts[$urandom_range(n-2)]);
    for (int i = 0; i < n; i++) begin
      bit    [31:0] pc = starts[i];
      int           j;
      bit           back;
      bit    [31:0] off;
      kind_e        k = kinds[i];
      case (k)
        KAlu32: put(pc, alu32(), 4);
        KAlu16: put(pc, {16'h0, alu16()}, 2);
        KBr32, KBr16: begin
          back = loop_heavy ? ($urandom_range(99) < 70) : ($urandom_range(99) < 40);
          j = pick_target(i, n, (k == KBr16) ? 256 : 4096, back);
          if (j < 0) j = pick_target(i, n, (k == KBr16) ? 256 : 4096, 1'b0);
          if (j < 0) begin
            kinds[i] = (k == KBr16) ? KAlu16 : KAlu32;
            put(pc, (k == KBr16) ? {16'h0, alu16()} : alu32(), ksize(k));
            continue;
          end
          off = starts[j] - pc;
          if (starts[j] < pc) trip[pc] = $urandom_range(6, 2);
          else fwd_taken[pc] = $urandom_range(1);
          if (k == KBr32) begin
            put(pc, tb_rvc_ref_pkg::fmt_b(
                off[12:0], 5'($urandom), 5'($urandom), ($urandom_range(1) ? 3'b000 : 3'b101)), 4);
          end else begin
            put(pc, {
                16'h0,
                ($urandom_range(1) ? 3'b110 : 3'b111),
                off[8],
                off[4:3],
                3'($urandom),
                off[7:6],
                off[2:1],
                off[5],
                2'b01
                }, 2);
          end
        end
        KJal, KCj, KCall32, KCall16, KBack: begin
          if (k == KBack) j = 0;
          else j = pick_target(i, n, (ksize(k) == 2) ? 2048 : 1 << 20, 1'b0);
          // A compressed jump reaches 2 KB only: fall back to a backward or a near target.
          if (j < 0) j = pick_target(i, n, (ksize(k) == 2) ? 2048 : 1 << 20, 1'b1);
          if (j < 0) j = (i + 2 < n) ? i + 2 : i - 1;
          off = starts[j] - pc;
          if (ksize(k) == 4) begin
            put(pc, tb_rvc_ref_pkg::fmt_j(off[20:0], (k == KCall32) ? 5'd1 : 5'd0), 4);
          end else begin
            put(pc, {
                16'h0,
                (k == KCall16) ? 3'b001 : 3'b101,
                off[11],
                off[4],
                off[9:8],
                off[10],
                off[6],
                off[7],
                off[3:1],
                off[5],
                2'b01
                }, 2);
          end
        end
        KRet32: put(pc, tb_rvc_ref_pkg::fmt_i(12'h0, 5'd1, 3'b000, 5'd0, 7'b1100111), 4);
        KRet16: put(pc, {16'h0, 3'b100, 1'b0, 5'd1, 5'd0, 2'b10}, 2);
        KInd32: put(pc, tb_rvc_ref_pkg::fmt_i(12'h0, 5'd6, 3'b000, 5'd0, 7'b1100111), 4);
        KIndCall32: put(pc, tb_rvc_ref_pkg::fmt_i(12'h0, 5'd6, 3'b000, 5'd1, 7'b1100111), 4);
        KInd16: put(pc, {16'h0, 3'b100, 1'b0, 5'd6, 5'd0, 2'b10}, 2);
        default: put(pc, {16'h0, 3'b100, 1'b1, 5'd6, 5'd0, 2'b10}, 2);  // C.JALR x6
      endcase
      // Generator self-check: the encoded target decodes back to the chosen one.
      if (k inside {KBr32, KBr16, KJal, KCj, KCall32, KCall16, KBack} && kinds[i] == k) begin
        bit [31:0] t;
        bit        is_br;
        t = static_target(pc, is_br);
        if (t != starts[j]) $fatal(1, "tb_fe_prog: target encoding of %08h", pc);
      end
    end
    for (int e = 0; e < n_err; e++) begin
      bit [31:0] w = starts[$urandom_range(n-1, n/4)];
      w[2:0] = '0;
      err_word[w] = 1'b1;
    end
  endfunction

  // Directed kernels for the bound tests (fe_rate, fe_accuracy). Each instruction is given by
  // its size and encoding; targets are instruction indices resolved after layout.
  //  * straight: n - 1 ALU instructions (16- and 32-bit, in runs so that 32-bit ones also
  //    straddle words) and a JAL back to the first;
  //  * loop: a call to a leaf function (a few ALU instructions and a return through x1),
  //    an inner loop of body ALU instructions closed by a backward BNE taken trip - 1 times,
  //    one ALU instruction and a JAL back to the first instruction.
  // exit_pc is the pc of the loop-closing branch, back_pc the pc of the final JAL.
  bit [31:0] exit_pc;
  bit [31:0] back_pc;
  int unsigned n_straddle;  // 32-bit instructions of the kernel that start in parcel 3

  function void put_alu(ref bit [31:0] a, input bit rvc);
    if (!rvc && a[2:1] == 2'd3) n_straddle++;
    starts.push_back(a);
    if (rvc) begin
      put(a, {16'h0, alu16()}, 2);
      a += 2;
    end else begin
      put(a, alu32(), 4);
      a += 4;
    end
  endfunction

  function void put_jal(ref bit [31:0] a, input bit [31:0] target, input bit [4:0] rd);
    bit [31:0] off = target - a;
    if (a[2:1] == 2'd3) n_straddle++;
    starts.push_back(a);
    put(a, tb_rvc_ref_pkg::fmt_j(off[20:0], rd), 4);
    a += 4;
  endfunction

  function void gen_straight(bit [31:0] base, int n);
    bit [31:0] a = base;
    this.base = base;
    // Runs of four 32-bit instructions and one compressed one shift the parcel by one each
    // run, so that 32-bit instructions also start in parcel 3 and straddle two words.
    for (int i = 0; i < n - 1; i++) put_alu(a, (i % 5) == 4);
    back_pc = a;
    put_jal(a, base, 5'd0);
    jalr_tab.push_back(base);
  endfunction

  function void gen_loop(bit [31:0] base, int body, int trip_count);
    bit [31:0] a = base;
    bit [31:0] call_pc;
    bit [31:0] inner;
    bit [31:0] func;
    bit [31:0] off;
    this.base = base;
    put_alu(a, 1'b0);
    call_pc = a;
    put_jal(a, 32'h0, 5'd1);  // target patched below
    inner = a;
    for (int i = 0; i < body; i++) put_alu(a, i[0]);
    exit_pc = a;
    off = inner - a;
    starts.push_back(a);
    put(a, tb_rvc_ref_pkg::fmt_b(off[12:0], 5'd9, 5'd8, 3'b001), 4);
    trip[a] = trip_count;
    a += 4;
    put_alu(a, 1'b1);
    back_pc = a;
    put_jal(a, base, 5'd0);
    func = a;
    put_alu(a, 1'b0);
    put_alu(a, 1'b1);
    starts.push_back(a);
    put(a, {16'h0, 3'b100, 1'b0, 5'd1, 5'd0, 2'b10}, 2);  // C.JR x1: return
    a += 2;
    off = func - call_pc;
    put(call_pc, tb_rvc_ref_pkg::fmt_j(off[20:0], 5'd1), 4);
    jalr_tab.push_back(base);
  endfunction

  // Nested calls for the return-stack tests (fe_ras_parity), with no conditional branch, so
  // that a trained pass has no mispredict: an ALU instruction, a call to f1, body ALU
  // instructions and a JAL back to the first; f1 is an ALU instruction, a call to f2, an ALU
  // instruction and a return; f2 (the leaf) two ALU instructions and a return. The return
  // stack is two entries deep in f2. call1_pc/call2_pc are the two calls, ret1_pc/ret2_pc the
  // returns of f1 and f2, f2_pc the first instruction of f2.
  bit [31:0] call1_pc;
  bit [31:0] call2_pc;
  bit [31:0] ret1_pc;
  bit [31:0] ret2_pc;
  bit [31:0] f2_pc;

  function void gen_nested(bit [31:0] base, int body);
    bit [31:0] a = base;
    bit [31:0] f1;
    bit [31:0] off;
    this.base = base;
    put_alu(a, 1'b0);
    call1_pc = a;
    put_jal(a, 32'h0, 5'd1);  // target patched below
    for (int i = 0; i < body; i++) put_alu(a, i[0]);
    back_pc = a;
    put_jal(a, base, 5'd0);
    f1 = a;
    put_alu(a, 1'b0);
    call2_pc = a;
    put_jal(a, 32'h0, 5'd1);  // target patched below
    put_alu(a, 1'b1);
    ret1_pc = a;
    starts.push_back(a);
    put(a, {16'h0, 3'b100, 1'b0, 5'd1, 5'd0, 2'b10}, 2);  // C.JR x1: return
    a += 2;
    f2_pc = a;
    put_alu(a, 1'b0);
    put_alu(a, 1'b1);
    ret2_pc = a;
    starts.push_back(a);
    put(a, {16'h0, 3'b100, 1'b0, 5'd1, 5'd0, 2'b10}, 2);  // C.JR x1: return
    a += 2;
    off = f1 - call1_pc;
    put(call1_pc, tb_rvc_ref_pkg::fmt_j(off[20:0], 5'd1), 4);
    off = f2_pc - call2_pc;
    put(call2_pc, tb_rvc_ref_pkg::fmt_j(off[20:0], 5'd1), 4);
    jalr_tab.push_back(base);
  endfunction

  // The 32-bit form of the instruction at pc.
  function bit [31:0] insn32(bit [31:0] pc);
    bit [31:0] raw = raw_at(pc);
    if (raw[1:0] != 2'b11) return tb_rvc_ref_pkg::rvc_expand(raw[15:0]);
    return raw;
  endfunction

  // Target of a JAL or conditional branch at pc; is_br tells a conditional branch.
  function bit [31:0] static_target(bit [31:0] pc, output bit is_br);
    bit [31:0] w = insn32(pc);
    is_br = (w[6:0] == 7'b1100011);
    if (is_br) return pc + {{19{w[31]}}, w[31], w[7], w[30:25], w[11:8], 1'b0};
    return pc + {{11{w[31]}}, w[31], w[19:12], w[20], w[30:21], 1'b0};
  endfunction

endclass
