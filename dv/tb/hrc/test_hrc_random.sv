// hrc_random: random register traffic from every allowed and refused requester kind, at
// random offsets (mapped or not), with random byte enables, including RESTART, RESTART_HOLD,
// RST, QUIESCE and small time-outs, while each hart stand-in changes its quiesce delay,
// debug halt and memory-side behaviour at random. Every output and response is compared with
// the model in every cycle. At the end the hold bits are cleared, every hart quiesces and its
// memory side goes idle, and every sequence must reach IDLE (no hang).
class test_hrc_random extends hrc_test_base;

  int unsigned n_ops;

  function new(hrc_env e, int unsigned n_ops);
    super.new("hrc_random", e);
    this.n_ops = n_ops;
  endfunction

  virtual task run();
    logic            [31:0] v;
    logic            [31:0] wdata;
    logic            [11:0] off;
    bit                     err;
    idscp_src_kind_e        kind;
    int unsigned            h;
    for (int i = 0; i < n_ops; i++) begin
      h = $urandom_range(MaxHarts - 1);
      unique case ($urandom_range(
          9
      ))
        0, 1, 2: begin
          off   = 12'(16 * h);
          wdata = 32'($urandom_range(31));
        end
        3: begin
          off   = 12'(16 * h + 8);
          wdata = $urandom();
        end
        4: begin
          off   = 12'(16 * h + 4 * $urandom_range(3));
          wdata = $urandom();
        end
        5: begin
          off   = 12'h040;
          wdata = 32'($urandom_range(12));
        end
        6: begin
          off   = 12'($urandom_range(4095));
          wdata = $urandom();
        end
        default: begin
          off   = 12'(16 * h + 8);
          wdata = '0;
        end
      endcase
      kind = (($urandom_range(19)) == 0) ?
          SrcHart : (($urandom_range(9) == 0) ? SrcDebug : SrcCtrl);
      e.access(1'($urandom_range(1)), off, wdata, v, err, 4'($urandom_range(15)), kind);
      if ($urandom_range(7) == 0) begin
        h                       = $urandom_range(e.num_harts - 1);
        e.resp[h].quiesce_delay = int'($urandom_range(12)) - 2;
        e.resp[h].cancel_delay  = int'($urandom_range(6)) - 1;
        e.resp[h].mem_busy      = ($urandom_range(3) == 0) ? -1 : int'($urandom_range(20));
        e.resp[h].halted        = ($urandom_range(4) == 0);
      end
      if ($urandom_range(3) == 0) idle($urandom_range(6));
    end
    // Drain: no hold, well-behaved harts; every sequence ends.
    for (int g = 0; g < e.num_harts; g++) begin
      e.resp[g].quiesce_delay = 1;
      e.resp[g].cancel_delay  = 1;
      e.resp[g].mem_busy      = 0;
      e.wr(12'(16 * g), 32'h2);
    end
    for (int g = 0; g < e.num_harts; g++) e.wait_state(g, 0, 100);
    for (int g = 0; g < e.num_harts; g++) begin
      idscp_dv_report::info(name, $sformatf("hart %0d: %0d releases", g, e.model.releases[g]));
      void'(check(e.model.releases[g] > 10, "too few restarts completed"));
    end
    idle(4);
  endtask

endclass
