// Register-file scrubber event checks of the compute-core testbench (included in tb_cmp_core),
// written from the compute pipeline specification, "Register-file scrubber".
//
// A scrubber event is ErrSrcRegfile, SevUncorrectable, address zero, syndrome {0, hart,
// register}, requester {SrcScrub, hart}. It may name only a register whose stored word a test
// upset (rf_mark_upset: a write into the array or a completed injection) and that no write has
// rewritten since; or one rewritten at most ScrubGrace cycles before the event, whose failure
// was registered before the write (the event port answers two cycles after the read, more when
// it is busy). One upset gives at most one event; a later upset after a write of the register
// is a new one. The event never stops the hart: the tests that expect a stop count only the
// read's events (requester SrcHart). The retirement monitor calls rf_scrub_write for every
// register write of the trace.

localparam longint unsigned ScrubGrace = 5;
// Cycles from an upset to its event on err_o with the event port free: the sweep reads the
// word within 16 cycles (15 after the upset's own cycle), the check and the event are each
// registered once; the testbench flips at a falling edge, one cycle count before the DUT cycle
// in which the flipped word is first read.
localparam longint unsigned ScrubBound = 18;

bit rf_up[NumHarts][32];  // upset, not rewritten since
bit rf_up_seen[NumHarts][32];  // its event has come
bit rf_old_up[NumHarts][32];  // the word held an upset at its last write
bit rf_old_seen[NumHarts][32];  // and that upset's event had come
longint unsigned rf_wr_at[NumHarts][32];  // cycle of the last write
int unsigned scrub_events;
int unsigned scrub_count[NumHarts][32];  // events naming each register
longint unsigned scrub_last[NumHarts][32];  // cycle of the latest of them

// A test made the stored word of hart h's register r fail its check.
function automatic void rf_mark_upset(int unsigned h, int unsigned r);
  if (!rf_up[h][r]) rf_up_seen[h][r] = 1'b0;
  rf_up[h][r] = 1'b1;
endfunction

// The trace shows a write of hart h's register r: its upset, if any, is gone.
function automatic void rf_scrub_write(int unsigned h, int unsigned r);
  rf_old_up[h][r]   = rf_up[h][r];
  rf_old_seen[h][r] = rf_up_seen[h][r];
  rf_up[h][r]       = 1'b0;
  rf_up_seen[h][r]  = 1'b0;
  rf_wr_at[h][r]    = cycle;
endfunction

// One event on err_o with requester SrcScrub.
function automatic void scrub_event_check(idscp_err_event_t e);
  int unsigned h;
  int unsigned r;
  bit          recent;
  h = 32'(e.requester.hart);
  r = 32'(e.syndrome[4:0]);
  scrub_events++;
  if ((e.src != ErrSrcRegfile) || (e.sev != SevUncorrectable) || (e.addr != '0) ||
      (e.syndrome[7] != 1'b0) || (32'(e.syndrome[6:5]) != h) || (h >= run_harts) || (r == 0)) begin
    sb.error($sformatf(
             "cycle %0d: scrubber event src %0d sev %0d addr %0h syndrome %02h hart %0d malformed",
             cycle,
             e.src,
             e.sev,
             e.addr,
             e.syndrome,
             h
             ));
    return;
  end
  scrub_count[h][r]++;
  scrub_last[h][r] = cycle;
  recent = rf_old_up[h][r] && (cycle - rf_wr_at[h][r] <= ScrubGrace);
  $display("tb_cmp_core: cycle %0d: scrubber event hart %0d x%0d", cycle, h, r);
  if (recent && !rf_old_seen[h][r]) begin
    rf_old_seen[h][r] = 1'b1;
  end else if (rf_up[h][r] && !rf_up_seen[h][r]) begin
    rf_up_seen[h][r] = 1'b1;
  end else if (rf_up[h][r] || recent) begin
    sb.error($sformatf(
             "cycle %0d: second scrubber event for one upset of hart %0d x%0d", cycle, h, r));
  end else begin
    sb.error($sformatf(
             "cycle %0d: scrubber event for hart %0d x%0d, which holds no upset", cycle, h, r));
  end
endfunction
