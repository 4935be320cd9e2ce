// Test fifo: three FIFOs (16 x 4 registered, 8 x 3 fall-through, 8 x 1 registered) under
// random pushes (held until accepted), random pop back-pressure and occasional flushes,
// against a queue model: pop_valid, pop_data, push_ready and count_o are checked every cycle
// before the edge, and the model is updated with the handshakes of the edge.
task automatic test_fifo(input int unsigned cycles);
  bit          [15:0] q        [3]                       [$];
  int unsigned        depth    [3] = '{4, 3, 1};
  bit                 ft       [3] = '{1'b0, 1'b1, 1'b0};
  int unsigned        push_pct;
  int unsigned        pop_pct;
  bit                 hold     [3] = '{1'b0, 1'b0, 1'b0};
  for (int unsigned c = 0; c < cycles; c++) begin
    if (c % 500 == 0) begin
      push_pct = $urandom_range(90, 10);
      pop_pct  = $urandom_range(90, 10);
    end
    @(negedge clk);
    for (int f = 0; f < 3; f++) begin
      // A push not accepted at the last edge is held with its data.
      if (!hold[f]) begin
        ff_push_valid[f] = ($urandom_range(99) < push_pct);
        ff_push_data[f]  = 16'($urandom);
      end
      ff_flush[f]     = ($urandom_range(199) == 0);
      ff_pop_ready[f] = !ff_flush[f] && ($urandom_range(99) < pop_pct);
    end
    #1;
    for (int f = 0; f < 3; f++) begin
      bit        exp_valid = (q[f].size() > 0) || (ft[f] && ff_push_valid[f]);
      bit [15:0] exp_data = (q[f].size() > 0) ? q[f][0] : ff_push_data[f];
      bit [15:0] mask = (f == 0) ? 16'hFFFF : 16'h00FF;
      void'(tb_check(
          ff_pop_valid[f] == exp_valid,
          $sformatf(
              "fifo %0d cycle %0d: pop_valid %0d, model %0d", f, c, ff_pop_valid[f], exp_valid)
      ));
      if (exp_valid) begin
        void'(tb_check(
            (ff_pop_data[f] & mask) == (exp_data & mask),
            $sformatf(
                "fifo %0d cycle %0d: pop_data %04h, model %04h", f, c, ff_pop_data[f], exp_data)
        ));
      end
      void'(tb_check(
          ff_push_ready[f] == (q[f].size() < depth[f]),
          $sformatf(
              "fifo %0d cycle %0d: push_ready %0d with %0d of %0d",
              f,
              c,
              ff_push_ready[f],
              q[f].size(),
              depth[f])
      ));
      void'(tb_check(
          ff_count[f] == q[f].size(),
          $sformatf(
              "fifo %0d cycle %0d: count %0d, model %0d", f, c, ff_count[f], q[f].size())
      ));
    end
    @(posedge clk);
    for (int f = 0; f < 3; f++) begin
      bit [15:0] mask = (f == 0) ? 16'hFFFF : 16'h00FF;
      hold[f] = ff_push_valid[f] && !ff_push_ready[f] && !ff_flush[f];
      if (ff_flush[f]) begin
        q[f].delete();
      end else begin
        bit popped = ff_pop_valid[f] && ff_pop_ready[f];
        if (ff_push_valid[f] && ff_push_ready[f]) q[f].push_back(ff_push_data[f] & mask);
        if (popped) void'(q[f].pop_front());
      end
    end
  end
endtask
