// Retirement scoreboard of one core testbench: steps the hart's reference model on every
// DUT retirement record, compares the two records, writes the DUT's record to trace.log (trace
// format of the test plan) and follows the program's end-of-test write to tohost.
//
// An interrupt record (trap with cause bit 31) is checked for legality against the lines the
// DUT could have seen (the testbench passes the lines of the last cycles, since the core
// registers them before use) and then entered in the model. Records whose values the model
// took from the DUT are counted as flagged.
class core_scoreboard;

  localparam int unsigned MaxReported = 10;

  idscp_model_pkg::idscp_model_complex cpx;
  int                                  fd;
  int unsigned                         records;
  int unsigned                         mismatches;
  int unsigned                         flagged;
  int unsigned                         interrupts;
  string                               first_error;

  function new(idscp_model_pkg::idscp_model_complex cpx_i, string trace_path);
    cpx         = cpx_i;
    fd          = $fopen(trace_path, "w");
    records     = 0;
    mismatches  = 0;
    flagged     = 0;
    interrupts  = 0;
    first_error = "";
  endfunction

  function void error(string msg);
    mismatches++;
    if (first_error == "") first_error = msg;
    if (mismatches <= MaxReported) $display("[scoreboard] MISMATCH %s", msg);
  endfunction

  // Returns 1 when the record is the program's write of tohost's high word.
  function bit check(idscp_model_pkg::idscp_model_hart hart, idscp_pkg::idscp_trace_t dut,
                     idscp_pkg::idscp_irq_t recent_lines, logic [31:0] tohost,
                     longint unsigned cycle);
    idscp_pkg::idscp_trace_t exp;
    idscp_pkg::idscp_irq_t   lines;
    string                   why;
    records++;
    $fdisplay(fd, "%s", idscp_model_pkg::idscp_model_retire::line(hart.core_name, hart.hartid, dut
              ));
    if (dut.trap && dut.cause[31]) begin
      interrupts++;
      lines = hart.irq_lines;
      hart.irq_lines = recent_lines;
      if (!hart.interrupt(dut.cause, exp)) begin
        error($sformatf(
              "cycle %0d hart %0d pc %08h: interrupt cause %08h not enabled and pending",
              cycle,
              hart.hartid,
              dut.pc,
              dut.cause
              ));
      end
      hart.irq_lines = lines;
    end else begin
      hart.step(dut, exp);
      if (hart.from_dut) flagged++;
    end
    if (!idscp_model_pkg::idscp_model_retire::compare(dut, exp, why)) begin
      error($sformatf(
            "cycle %0d hart %0d pc %08h insn %08h (dut/model):%s",
            cycle,
            hart.hartid,
            dut.pc,
            dut.insn,
            why
            ));
      $display("[scoreboard]   dut   %s", idscp_model_pkg::idscp_model_retire::line(
               hart.core_name, hart.hartid, dut));
      $display("[scoreboard]   model %s", idscp_model_pkg::idscp_model_retire::line(
               hart.core_name, hart.hartid, exp));
    end
    return !dut.trap && dut.mem_valid && dut.mem_we && (dut.mem_addr == tohost + 4);
  endfunction

  function void close();
    $fclose(fd);
  endfunction

  // The testbench's cycle watchdog: past max_cycles the test fails and ends.
  function void watchdog(longint unsigned cycle, longint unsigned max_cycles);
    if (cycle < max_cycles) return;
    $display("TEST FAILED: watchdog: no end of test after %0d cycles (%0d retirements)", cycle,
             records);
    close();
    $finish;
  endfunction

endclass
