// Configuration of the AXI4 memory agent: latencies, back-pressure and response gaps in
// percent per cycle, ordering, outstanding limit, error ranges and the hostile schedule.
class idscp_axi_mem_cfg;

  int unsigned data_bytes = 8;
  int unsigned read_latency = 2;  // cycles from AR acceptance to the first R beat
  int unsigned write_latency = 2;  // cycles from the last W beat (and AW) to B
  int unsigned aw_ready_pct = 100;  // probability of AWREADY in a cycle
  int unsigned w_ready_pct = 100;
  int unsigned ar_ready_pct = 100;
  int unsigned b_valid_pct = 100;  // probability of presenting a due B in a cycle
  int unsigned r_valid_pct = 100;  // probability of presenting a due R beat in a cycle
  bit reorder = 1'b1;  // responses out of order across IDs
  int unsigned max_outstanding = 16;  // per direction; AxREADY low beyond it
  // Hold the R of every read of one ID (taken, not answered) while hold_r is set.
  bit hold_r = 1'b0;
  bit [7:0] hold_r_id = '0;

  idscp_axi_err_range err_ranges[$];

  // Hostile schedule (+axi_hostile), null in the friendly mode.
  idscp_axi_mem_hostile hostile = idscp_axi_mem_hostile::from_plusargs();

  // Random back-pressure on every channel at the given ready/valid probability.
  function void set_backpressure(int unsigned pct);
    aw_ready_pct = pct;
    w_ready_pct  = pct;
    ar_ready_pct = pct;
    b_valid_pct  = pct;
    r_valid_pct  = pct;
  endfunction

  function void add_error(bit [63:0] lo, bit [63:0] hi, bit [1:0] resp, bit on_read, bit on_write,
                          bit per_beat = 1'b0);
    idscp_axi_err_range r = new(lo, hi, resp, on_read, on_write, per_beat);
    err_ranges.push_back(r);
  endfunction

  // Error of a whole transaction whose beat addresses are given (0: none).
  function bit [1:0] txn_error(bit [63:0] beat_addrs[$], bit is_write);
    foreach (err_ranges[r]) begin
      if (err_ranges[r].per_beat) continue;
      foreach (beat_addrs[b]) begin
        if (err_ranges[r].hit(beat_addrs[b], is_write)) return err_ranges[r].resp;
      end
    end
    return 2'b00;
  endfunction

  // Error of one beat from the per-beat ranges (0: none).
  function bit [1:0] beat_error(bit [63:0] beat_address, bit is_write);
    foreach (err_ranges[r]) begin
      if (err_ranges[r].per_beat && err_ranges[r].hit(beat_address, is_write)) begin
        return err_ranges[r].resp;
      end
    end
    return 2'b00;
  endfunction

endclass
