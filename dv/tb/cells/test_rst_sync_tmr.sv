// Test rst_sync_tmr: the triplicated reset synchronizer (specification: the common cells page,
// idscp_rst_sync_tmr). Timing, as for idscp_rst_sync: the reset input is asserted and released
// at random times, unaligned to the clock; rst_no falls at once with the input, stays low
// through the first rising edge after the release and is high after the second; in test mode
// it follows the input. Voting: in each round, one chain is forced wrong for one clock cycle
// (its output flop or its first flop, picked at random): released early while the reset is
// held, or dropped back to reset while the domain runs; rst_no must not move. Then two chains
// forced wrong together must move it (the output is a majority, not an OR or an AND of the
// chains), and after the forces are released and one edge has passed, it is back. The three
// outputs (one per copy of the domain's triplicated registers) move together in all of this.
// Per-copy voters: while the domain runs, one voter's output is forced low (a transient in
// that voter); exactly that output bit falls and the other two stay high.
task automatic rst_tmr_force(int c, bit out_flop, bit v);
  case ({
    c[1:0], out_flop
  })
    3'b000:  force u_rst_sync_tmr.gen_chain[0].rst_meta_q = v;
    3'b001:  force u_rst_sync_tmr.gen_chain[0].rst_out_q = v;
    3'b010:  force u_rst_sync_tmr.gen_chain[1].rst_meta_q = v;
    3'b011:  force u_rst_sync_tmr.gen_chain[1].rst_out_q = v;
    3'b100:  force u_rst_sync_tmr.gen_chain[2].rst_meta_q = v;
    default: force u_rst_sync_tmr.gen_chain[2].rst_out_q = v;
  endcase
endtask

task automatic rst_tmr_release_all();
  release u_rst_sync_tmr.gen_chain[0].rst_meta_q;
  release u_rst_sync_tmr.gen_chain[0].rst_out_q;
  release u_rst_sync_tmr.gen_chain[1].rst_meta_q;
  release u_rst_sync_tmr.gen_chain[1].rst_out_q;
  release u_rst_sync_tmr.gen_chain[2].rst_meta_q;
  release u_rst_sync_tmr.gen_chain[2].rst_out_q;
endtask

// One chain forced to v for one cycle (from just after an edge to just after the next): the
// output must hold exp throughout.
task automatic rst_tmr_upset_one(bit v, bit exp, string what);
  int c = $urandom_range(2);
  bit out_flop = 1'($urandom_range(1));
  @(posedge clk);
  #10ps;
  rst_tmr_force(c, out_flop, v);
  #10ps;
  void'(tb_check(
      rt_rst_tmr_no == {3{exp}},
      $sformatf(
          "%s: chain %0d (%s flop) forced to %0b moved rst_no",
          what,
          c,
          out_flop ? "output" : "first",
          v)
  ));
  @(posedge clk);
  #10ps;
  void'(tb_check(
      rt_rst_tmr_no == {3{exp}},
      $sformatf(
          "%s: chain %0d forced, rst_no moved at the edge", what, c)
  ));
  rst_tmr_release_all();
  @(posedge clk);
  @(posedge clk);
  #10ps;
  void'(tb_check(rt_rst_tmr_no == {3{exp}}, $sformatf("%s: rst_no moved after the force", what)));
endtask

// A transient in one of the three output voters: only the output of that voter moves.
task automatic rst_tmr_voter_upset();
  int v = $urandom_range(2);
  logic [2:0] exp = 3'b111 & ~(3'b001 << v);
  @(posedge clk);
  #10ps;
  // The forced output breaks the voter's own agreement checks on purpose: they are off for the
  // 20 ps of the force and on again before the next edge.
  $assertoff;
  case (v)
    0: force u_rst_sync_tmr.gen_vote[0].u_vote.y_o = 1'b0;
    1: force u_rst_sync_tmr.gen_vote[1].u_vote.y_o = 1'b0;
    default: force u_rst_sync_tmr.gen_vote[2].u_vote.y_o = 1'b0;
  endcase
  #10ps;
  void'(tb_check(
      rt_rst_tmr_no == exp,
      $sformatf(
          "voter %0d forced low: outputs %03b, expected %03b", v, rt_rst_tmr_no, exp)
  ));
  release u_rst_sync_tmr.gen_vote[0].u_vote.y_o;
  release u_rst_sync_tmr.gen_vote[1].u_vote.y_o;
  release u_rst_sync_tmr.gen_vote[2].u_vote.y_o;
  #10ps;
  $asserton;
  void'(tb_check(rt_rst_tmr_no == 3'b111, "voter force released: outputs not all high"));
endtask

task automatic test_rst_sync_tmr(input int unsigned count);
  for (int unsigned n = 0; n < count; n++) begin
    rt_test_mode = (n % 4 == 3);
    #($urandom_range(4000, 100) * 1ps);
    rt_rst_n = 1'b0;
    #1ps;
    void'(tb_check(rt_rst_tmr_no == {3{1'b0}}, "reset output not low at once after assertion"));
    if (!rt_test_mode && (n % 4 == 1)) begin
      // A chain released early while the reset is held is outvoted.
      rst_tmr_upset_one(1'b1, 1'b0, "reset held");
    end
    #($urandom_range(9000, 10) * 1ps);
    rt_rst_n = 1'b1;
    #1ps;
    if (rt_test_mode) begin
      void'(tb_check(
          rt_rst_tmr_no == {3{1'b1}}, "test mode: reset output does not follow the input"
      ));
      continue;
    end
    void'(tb_check(rt_rst_tmr_no == {3{1'b0}}, "reset output released asynchronously"));
    @(posedge clk);
    #1ps;
    void'(tb_check(rt_rst_tmr_no == {3{1'b0}}, "reset output released after one edge"));
    @(posedge clk);
    #1ps;
    void'(tb_check(rt_rst_tmr_no == {3{1'b1}}, "reset output still low after two edges"));
    if (n % 4 == 2) begin
      // A chain dropped to reset while the domain runs is outvoted; two are not.
      rst_tmr_upset_one(1'b0, 1'b1, "domain running");
      @(posedge clk);
      #10ps;
      force u_rst_sync_tmr.gen_chain[0].rst_out_q = 1'b0;
      force u_rst_sync_tmr.gen_chain[2].rst_out_q = 1'b0;
      #10ps;
      void'(tb_check(rt_rst_tmr_no == {3{1'b0}}, "two chains in reset: rst_no not asserted"));
      rst_tmr_release_all();
      @(posedge clk);
      #10ps;
      void'(tb_check(
          rt_rst_tmr_no == {3{1'b1}}, "two chains released by the force: rst_no still low"
      ));
      rst_tmr_voter_upset();
    end
  end
endtask
