// Test tmr_reg: random loads of the triplicated register against a plain model register, and
// upsets: one copy (a, b or c, random) is forced to a random different value for one cycle;
// the voted output must keep the model value, mismatch_o must be high in that cycle and low
// again after the next edge, and the forced copy must hold the voted value after release
// and the next edge (scrubbed), whether or not en_i was high.
task automatic test_tmr_reg(input int unsigned num_upsets);
  bit [15:0] model;
  bit [15:0] upset;
  int unsigned copy;
  model = 16'hA5C3;  // ResetVal of the instance
  @(negedge clk);
  void'(tb_check(
      tmr_q == model && !tmr_mismatch,
      $sformatf(
          "after reset q=%04h mismatch=%0d", tmr_q, tmr_mismatch)
  ));
  for (int unsigned n = 0; n < num_upsets; n++) begin
    // A few random cycles of loads.
    repeat ($urandom_range(
        3
    )) begin
      tmr_en = ($urandom_range(1) == 1);
      tmr_d  = 16'($urandom);
      @(posedge clk);
      if (tmr_en) model = tmr_d;
      @(negedge clk);
      void'(tb_check(
          tmr_q == model && !tmr_mismatch,
          $sformatf(
              "load: q=%04h model=%04h mismatch=%0d", tmr_q, model, tmr_mismatch)
      ));
    end
    // Upset one copy for one cycle (forced between two edges, released before the next).
    tmr_en = ($urandom_range(1) == 1);
    tmr_d  = 16'($urandom);
    upset  = model ^ (16'($urandom) | 16'h1);
    copy   = $urandom_range(2);
    case (copy)
      0: force u_tmr.copy_a_q = upset;
      1: force u_tmr.copy_b_q = upset;
      default: force u_tmr.copy_c_q = upset;
    endcase
    #1;
    void'(tb_check(
        tmr_q == model,
        $sformatf(
            "upset of copy %0d changed q: %04h, model %04h", copy, tmr_q, model)
    ));
    void'(tb_check(tmr_mismatch, $sformatf("upset of copy %0d: mismatch_o low", copy)));
    case (copy)
      0: release u_tmr.copy_a_q;
      1: release u_tmr.copy_b_q;
      default: release u_tmr.copy_c_q;
    endcase
    @(posedge clk);
    if (tmr_en) model = tmr_d;
    @(negedge clk);
    void'(tb_check(
        tmr_q == model && !tmr_mismatch,
        $sformatf(
            "after scrub: q=%04h model=%04h mismatch=%0d", tmr_q, model, tmr_mismatch)
    ));
    void'(tb_check(
        u_tmr.copy_a_q == model && u_tmr.copy_b_q == model && u_tmr.copy_c_q == model,
        $sformatf(
            "copy %0d not scrubbed: %04h %04h %04h, model %04h",
            copy,
            u_tmr.copy_a_q,
            u_tmr.copy_b_q,
            u_tmr.copy_c_q,
            model)
    ));
  end
endtask
