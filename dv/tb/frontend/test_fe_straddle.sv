// fe_straddle: hart 0 alone on the straight-line kernel (32-bit instructions in parcel 3
// among them) with cache misses, ready stalls, pipeline stalls and fetch-error words behind
// straddling instructions, so that a straddling instruction completes both from the word
// behind it in the queue and through the leftover register, and its error case (fetch_tval =
// pc + 2) is taken. Every popped instruction is checked as in the other tests; the counts of
// both aligner paths are read from the design for coverage only and must both be non-zero.
task automatic test_fe_straddle();
  int unsigned n;
  int unsigned n_direct = 0;
  int unsigned n_left = 0;
  if (!$value$plusargs("pops=%d", n)) n = 20000;
  for (int h = 0; h < NumHarts; h++) begin
    prog[h] = new();
    prog[h].gen_straight(32'h8000_0000 + 32'(h * 32'h1_0000), 60);
  end
  // Error words behind two of the straddling instructions.
  begin
    int unsigned marked = 0;
    foreach (prog[0].starts[i]) begin
      bit [31:0] pc = prog[0].starts[i];
      if (marked < 2 && i > 20 && pc[2:1] == 2'd3 && prog[0].raw_at(pc) [1:0] == 2'b11) begin
        prog[0].err_word[(pc+4)&~32'h7] = 1'b1;
        marked++;
      end
    end
  end
  miss_pct       = 15;
  ready_pct      = 70;
  stale_wake_pct = 30;
  pop_pct        = 70;
  resolve_delay  = 2;
  trap_pm        = 0;
  toggles_on     = 1'b0;
  bound_start(4'h1);
  fork
    begin : count_paths
      forever begin
        @(posedge clk);
        if (u_dut.gen_hart[0].u_aligner.push && u_dut.gen_hart[0].u_aligner.straddle_direct) begin
          n_direct++;
        end
        if (u_dut.gen_hart[0].u_aligner.sel_to_lo) n_left++;
      end
    end
  join_none
  run_pops(n);
  disable count_paths;
  idscp_dv_report::info("fe_straddle", $sformatf(
                        "straddles: %0d from the next word, %0d through the leftover, %0d errors",
                        n_direct,
                        n_left,
                        n_ferr
                        ));
  void'(tb_check(n_direct > 0, "no straddling instruction completed from the word behind"));
  void'(tb_check(n_left > 0, "no straddling instruction went through the leftover register"));
  void'(tb_check(n_ferr > 0, "no fetch error behind a straddling instruction"));
endtask
