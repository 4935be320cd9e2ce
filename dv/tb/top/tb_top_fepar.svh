// Top-level testbench, included in module tb_top: probes and checks of the predictor parity
// test (program top_fepar, whose control core arms INJ_CTRL[13] twice: a BTB bit, then a
// pattern-table bit, while compute hart 0 runs CRC32 loops). fepar_end_checks() runs at the
// end of every test and checks only top_fepar. Read-only probes: the compute core's front-end
// event outputs at the error management unit's inputs and the unit's injection-done input.
// From the compute front end page ("Error events"): each single-bit injection gives exactly
// one event of its array (port 0 BTB, syndrome 0x01; port 1 pattern table, 0x02), of hart 0,
// correctable, source ErrSrcBtb, an index below the array's size; each injection completes
// once; and no return-stack event comes (port 2: syndrome 0x03 to 0x05, an entry below
// RasEntries, wherever one appears), since no round injects into a return stack.

// Event ports and syndromes as the compute front end page states them.
localparam int unsigned FeparNumErr = 3;
localparam int unsigned FeparBtb = 0;
localparam int unsigned FeparPht = 1;
localparam int unsigned FeparRas = 2;
localparam logic [7:0] FeparSynBtb = 8'h01;
localparam logic [7:0] FeparSynPht = 8'h02;
localparam logic [7:0] FeparSynRasSpec = 8'h03;
localparam logic [7:0] FeparSynRasCmt = 8'h05;

int unsigned fepar_events[FeparNumErr];
int unsigned fepar_bad_events = 0;
int unsigned fepar_inj_done = 0;

always @(posedge clk_core) begin
  if (running) begin
    for (int k = 0; k < FeparNumErr; k++) begin
      if (u_dut.cmp_fe_err[k].valid) begin
        automatic idscp_err_event_t e = u_dut.cmp_fe_err[k];
        automatic int unsigned size;
        automatic bit syn_ok;
        // Only top_fepar confines the events to hart 0; elsewhere (the SEU sample's predictor
        // upsets) any hart that reads the bad entry reports it.
        automatic bit hart_ok = (e.requester.hart == '0) || (test_name.substr(0, 8) != "top_fepar");
        if (k == FeparBtb) begin
          size   = Cfg.BtbEntries;
          syn_ok = (e.syndrome == FeparSynBtb);
        end else if (k == FeparPht) begin
          size   = Cfg.GshareEntries / 4;
          syn_ok = (e.syndrome == FeparSynPht);
        end else begin
          size   = Cfg.RasEntries;
          syn_ok = (e.syndrome >= FeparSynRasSpec) && (e.syndrome <= FeparSynRasCmt);
        end
        fepar_events[k]++;
        if (e.src != ErrSrcBtb || e.sev != SevCorrectable || e.requester.kind != SrcHart ||
            !hart_ok || e.addr >= 40'(size) || !syn_ok) begin
          fepar_bad_events++;
          idscp_dv_report::error("top", $sformatf(
                                 {
                                   "predictor event %0d: src %0d sev %0d hart %0d ",
                                   "addr %0h syndrome %02h"
                                 },
                                 k,
                                 e.src,
                                 e.sev,
                                 e.requester.hart,
                                 e.addr,
                                 e.syndrome
                                 ));
        end
      end
    end
    if (u_dut.inj_done[InjBtb]) fepar_inj_done++;
  end
end

function automatic void fepar_end_checks();
  if (test_name.substr(0, 8) == "top_fepar") begin
    checks++;
    if (fepar_events[FeparBtb] != 1 || fepar_events[FeparPht] != 1 ||
        fepar_events[FeparRas] != 0 || fepar_bad_events != 0 || fepar_inj_done != 2) begin
      idscp_dv_report::error("top", $sformatf(
                             {
                               "predictor parity: %0d BTB, %0d pattern-table and %0d ",
                               "return-stack events (%0d wrong), ",
                               "%0d injections done; expected one, one, none, none, two"
                             },
                             fepar_events[FeparBtb],
                             fepar_events[FeparPht],
                             fepar_events[FeparRas],
                             fepar_bad_events,
                             fepar_inj_done
                             ));
    end else begin
      idscp_dv_report::info(
          "top", {"predictor parity: one BTB and one pattern-table ", "event, two injections"});
    end
  end
endfunction
