// Directed test lsu_snoop, written from doc/units/lsu.rst ("LR/SC and AMOs"): a DTCM write of the
// control core (through the TCM subsystem's control-core data port, whose write snoop feeds the
// load-store unit) breaks every hart's reservation of that word and no other. Each round: the
// harts take LR reservations, some on one shared word A, the others on words of their own;
// the control core writes A; then every hart's SC: those on A fail (rdata 1) and leave A as the
// control core wrote it, the others succeed. Responses and the DTCM contents are checked
// against lsu_model, which applies the control core's write and its reservation breaks.

// One control-core write of a DTCM word through the TCM port (valid until ready).
task automatic ctrl_dtcm_write(bit [31:0] a, bit [31:0] d);
  @(negedge clk);
  ctrl_d_valid     = 1'b1;
  ctrl_d_req       = '0;
  ctrl_d_req.addr  = {a[31:2], 2'b00};
  ctrl_d_req.we    = 1'b1;
  ctrl_d_req.be    = a[2] ? 8'hF0 : 8'h0F;
  ctrl_d_req.wdata = {d, d};
  ctrl_d_req.amo   = AmoNone;
  ctrl_d_req.src   = '{kind: SrcCtrl, hart: '0};
  do @(posedge clk); while (ctrl_d_ready !== 1'b1);
  @(negedge clk);
  ctrl_d_valid = 1'b0;
  model.write(a, d, 4);
  foreach (model.resv_valid[h]) begin
    if (model.resv_addr[h][31:2] == a[31:2]) model.resv_valid[h] = 1'b0;
  end
endtask

task automatic test_lsu_snoop();
  bit [31:0] base = DtcmBase + Cfg.DtcmBytes / 4 + 32'h40;
  for (int r = 0; r < 16; r++) begin
    bit [31:0] a = base + 32'(r * 16);
    bit        on_a                   [4];
    bit [31:0] v = $urandom;
    for (int h = 0; h < NumHarts; h++) begin
      on_a[h] = (h == 0) || ($urandom_range(1) == 1);
      hart_op[h].push_back(mk(h, LsuLr, on_a[h] ? a : a + 32'(4 + 4 * h) + 32'h400, LsuSizeWord, '0
                           ));
    end
    for (int h = 0; h < NumHarts; h++) wait_hart_done(h);
    ctrl_dtcm_write(a, v);
    repeat (2) @(posedge clk);
    for (int h = 0; h < NumHarts; h++) begin
      hart_op[h].push_back(
          mk(h, LsuSc, on_a[h] ? a : a + 32'(4 + 4 * h) + 32'h400, LsuSizeWord, $urandom));
    end
    for (int h = 0; h < NumHarts; h++) begin
      wait_hart_done(h);
      void'(tb_check(
          done_rdata[h] == (on_a[h] ? 32'd1 : 32'd0),
          $sformatf(
              "round %0d hart %0d SC %s the control core's write: rdata %0d",
              r,
              h,
              on_a[h] ? "on the word of" : "beside",
              done_rdata[h])
      ));
    end
    // The word holds the control core's value.
    hart_op[0].push_back(mk(0, LsuLoad, a, LsuSizeWord, '0));
    wait_hart_done(0);
    void'(tb_check(
        done_rdata[0] == v,
        $sformatf(
            "round %0d: word %08h is %08h, written %08h", r, a, done_rdata[0], v)
    ));
  end
endtask
