// hrc_access: register access rules of the unit page ("Registers", "Access rules"): reset
// values of every register, byte-enabled writes, RESTART reading zero, HART_STATUS read-only
// (a write answers err and changes nothing), offsets 0x044, 0x100 and 0xFFC and a misaligned
// offset answering err, a compute hart's access answering err without effect, slots of harts
// past the configuration reading zero and ignoring writes without err, and RESTART_TIMEOUT
// keeping its 16 bits. Besides the values checked here, every response and output is compared
// with the model in every cycle.
class test_hrc_access extends hrc_test_base;

  function new(hrc_env e);
    super.new("hrc_access", e);
  endfunction

  virtual task run();
    logic [31:0] v;
    bit          err;
    for (int h = 0; h < MaxHarts; h++) begin
      e.rd(12'(16 * h), v);
      void'(check(
          v == ((h < e.num_harts) ? 32'h1 : 32'h0), $sformatf("HART_CTRL[%0d] %08h", h, v)
      ));
      e.rd(12'(16 * h + 4), v);
      void'(check(v == ((h < e.num_harts) ? 32'h8000_0000 : 32'h0), "HART_BOOT_PC reset"));
      e.rd(12'(16 * h + 12), v);
      void'(check(v == ((h < e.num_harts) ? 32'h8000_0000 : 32'h0), "HART_RESTART_PC reset"));
    end
    e.rd(12'h040, v);
    void'(check(v == 32'h100, "RESTART_TIMEOUT reset"));
    // Byte enables, bit 0 of the pcs, the time-out's width.
    e.access(1'b1, 12'h004, 32'h1234_5679, v, err, 4'b0011);
    e.rd(12'h004, v);
    void'(check(v == 32'h8000_5678, $sformatf("HART_BOOT_PC byte write %08h", v)));
    e.wr(12'h00C, 32'hFFFF_FFFF);
    e.rd(12'h00C, v);
    void'(check(v == 32'hFFFF_FFFE, "HART_RESTART_PC bit 0"));
    e.wr(12'h040, 32'hABCD_1234);
    e.rd(12'h040, v);
    void'(check(v == 32'h0000_1234, "RESTART_TIMEOUT width"));
    // HART_CTRL: RESTART_HOLD and the other bits read back, RESTART reads zero (with RST set,
    // a RESTART runs the reset phase; the model follows it).
    e.wr(12'h010, 32'h0000_0017);
    e.rd(12'h010, v);
    void'(check(v == ((e.num_harts > 1) ? 32'h17 : 32'h0), "HART_CTRL[1] read back"));
    e.wr(12'h010, 32'h0000_0001);
    // Errors.
    e.access(1'b1, 12'h008, 32'hFFFF_FFFF, v, err);
    void'(check(err, "HART_STATUS write without err"));
    for (int i = 0; i < 4; i++) begin
      logic [11:0] off;
      off = (i == 0) ? 12'h044 : (i == 1) ? 12'h100 : (i == 2) ? 12'hFFC : 12'h002;
      e.access(1'b0, off, '0, v, err);
      void'(check(err && (v == 0), $sformatf("read of %03h without err", off)));
      e.access(1'b1, off, 32'hFFFF_FFFF, v, err);
      void'(check(err, $sformatf("write of %03h without err", off)));
    end
    e.access(1'b1, 12'h000, 32'h0000_0002, v, err, 4'hF, SrcHart);
    void'(check(err, "compute hart write without err"));
    e.access(1'b0, 12'h000, '0, v, err, 4'hF, SrcHart);
    void'(check(err && (v == 0), "compute hart read without err"));
    e.access(1'b0, 12'h000, '0, v, err, 4'hF, SrcScrub);
    void'(check(err, "scrubber read without err"));
    e.rd(12'h000, v);
    void'(check(v == 32'h1, "HART_CTRL changed by a refused write"));
    // Unbuilt slots: reads zero, writes ignored, no err.
    for (int h = e.num_harts; h < MaxHarts; h++) begin
      e.wr(12'(16 * h), 32'h0000_000F);
      e.rd(12'(16 * h), v);
      void'(check(v == 0, "unbuilt slot read"));
      e.rd(12'(16 * h + 8), v);
      void'(check(v == 0, "unbuilt slot status"));
    end
    e.access(1'b0, 12'h040, '0, v, err, 4'hF, SrcDebug);
    void'(check(!err, "debug module read refused"));
    e.access(1'b0, 12'h040, '0, v, err, 4'hF, SrcAxiSub);
    void'(check(!err, "AXI4 subordinate read refused"));
    idle(4);
  endtask

endclass
