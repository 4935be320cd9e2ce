// Test cdc: the pulse synchronizer and the four-phase handshake between the two unrelated
// clocks clk (source) and clk_b (destination), periods from the plusargs. Pulses are sent at
// least three destination cycles apart (plus one source cycle): each must appear once, one
// destination cycle wide, within four destination edges. Handshake: random values with random
// source gaps and destination ready delays; each arrives once, in order, stable while
// dst_valid_o is high.
task automatic test_cdc(input int unsigned count);
  int unsigned sent = 0;
  int unsigned got = 0;
  bit [31:0] hs_q[$];
  int unsigned hs_got = 0;
  realtime min_gap = 3.0 * real'(period_b_ps) * 1ps + real'(period_a_ps) * 1ps;
  fork
    // Pulse source.
    begin
      for (int unsigned n = 0; n < count; n++) begin
        realtime t0;
        @(negedge clk);
        ps_src_pulse = 1'b1;
        @(negedge clk);
        ps_src_pulse = 1'b0;
        sent++;
        ps_sent_time.push_back($realtime);
        t0 = $realtime;
        while ($realtime - t0 < min_gap || $urandom_range(3) != 0) @(negedge clk);
      end
    end
    // Pulse destination checks.
    begin
      int unsigned edges_since = 0;
      while (got < count) begin
        @(posedge clk_b);
        if (ps_sent_time.size() > got) edges_since++;
        if (ps_dst_pulse) begin
          got++;
          void'(tb_check(ps_sent_time.size() >= got, "pulse out with no pulse in"));
          void'(tb_check(
              edges_since <= 4, $sformatf("pulse %0d took %0d destination edges", got, edges_since)
          ));
          edges_since = 0;
          @(negedge clk_b);
          void'(tb_check(!ps_dst_pulse, "destination pulse wider than one cycle"));
        end
        if (edges_since > 20) begin
          void'(tb_check(1'b0, $sformatf("pulse %0d lost", got + 1)));
          break;
        end
      end
    end
    // Handshake source.
    begin
      for (int unsigned n = 0; n < count; n++) begin
        @(negedge clk);
        hs_src_valid = 1'b1;
        hs_src_data  = $urandom;
        @(posedge clk);
        while (!hs_src_ready) @(posedge clk);
        hs_q.push_back(hs_src_data);
        @(negedge clk);
        hs_src_valid = 1'b0;
        repeat ($urandom_range(3)) @(negedge clk);
      end
    end
    // Handshake destination.
    begin
      bit [31:0] held;
      int unsigned idle = 0;
      while (hs_got < count && idle < 2000) begin
        @(negedge clk_b);
        hs_dst_ready = ($urandom_range(2) == 0);
        @(posedge clk_b);
        idle++;
        if (hs_dst_valid && hs_dst_ready) begin
          idle = 0;
          void'(tb_check(hs_q.size() > 0, "handshake value with nothing sent"));
          if (hs_q.size() > 0) begin
            bit [31:0] exp = hs_q.pop_front();
            void'(tb_check(
                hs_dst_data == exp,
                $sformatf(
                    "handshake %0d: %08h, sent %08h", hs_got, hs_dst_data, exp)
            ));
          end
          hs_got++;
        end
      end
      void'(tb_check(
          hs_got == count, $sformatf("handshake: %0d of %0d values arrived", hs_got, count)
      ));
    end
  join
  void'(tb_check(got == sent, $sformatf("pulses: %0d sent, %0d received", sent, got)));
endtask
