// Top-level testbench, included in module tb_top: the cache scrubbers' test top_scrub (program
// dv/tests/cases/top_scrub_ctrl.c). scrub_end_checks() runs at the end of every test and
// checks only top_scrub.
// Testbench device (a control-core store in the device window, seen in the retirement trace):
//   SCRUB_PLANT  0x4000_0060: the testbench inverts bit 5 of data word 1 of the first valid line
//                of way 0 of the instruction cache and tag bit 0 of the first valid entry of
//                way 0 of the data cache (RAM models, hierarchical reference), then writes the
//                addresses the scrubbers' events must carry (unit pages, "Background
//                scrubber") into the public DTCM: the 8-byte word {1, tag, set, 1, 000} of the
//                instruction line, {tag with bit 0 inverted, set, 00000} of the data line, then
//                the ready word 0x5C5C_0001 (mailbox base + 0x180, 0x184, 0x188).
// End check: exactly one ErrSrcIcacheData event with that address, syndrome bits 1:0 = 01 and
// bit 4 = 0 (way 0), and exactly one ErrSrcDcacheTag event with that address and syndrome 01,
// both correctable with requester {SrcScrub, 0}, at the error management unit's inputs, and no
// other cache event.

localparam logic [31:0] ScrubPlantDev = 32'h4000_0060;
localparam logic [31:0] ScrubExpIc = MboxBase + 32'h180;
localparam logic [31:0] ScrubExpDc = MboxBase + 32'h184;
localparam logic [31:0] ScrubReadyAddr = MboxBase + 32'h188;
localparam int unsigned ScrIcSets = Cfg.IcacheBytes / (Cfg.IcacheWays * Cfg.LineBytes);
localparam int unsigned ScrIcTagLsb = 5 + $clog2(ScrIcSets);
localparam int unsigned ScrIcTagW = 31 - ScrIcTagLsb;
localparam int unsigned ScrIcMetaW = ScrIcTagW + 2 + 8;  // {data parity, parity, valid, tag}
localparam int unsigned ScrDcSets = Cfg.DcacheBytes / (Cfg.DcacheWays * Cfg.LineBytes);
localparam int unsigned ScrDcTagW = 32 - 5 - $clog2(ScrDcSets);

bit                 scrub_planted = 1'b0;
logic        [31:0] scrub_exp_ic;
logic        [31:0] scrub_exp_dc;
int unsigned        scrub_n_ic = 0;
int unsigned        scrub_n_dc = 0;
int unsigned        scrub_n_other = 0;

task automatic scrub_plant();
  int                    ic_set = -1;
  int                    dc_set = -1;
  logic [ScrIcMetaW-1:0] meta;
  logic [ ScrDcTagW+1:0] dtag;
  bit   [           1:0] resp;
  @(negedge clk_core);
  for (int s = 0; s < ScrIcSets && ic_set < 0; s++) begin
    meta = u_dut.u_icache.gen_way[0].u_way.u_meta_ram.u_ram.mem_q[s];
    if (meta[ScrIcTagW] && !(^meta[ScrIcTagW+1:0])) begin
      ic_set = s;
      scrub_exp_ic = {1'b1, meta[ScrIcTagW-1:0], ScrIcTagLsb'(s << 5)} | 32'h8;
      u_dut.u_icache.gen_way[0].u_way.u_data_ram.u_ram.mem_q[s*4+1][5] =
          ~u_dut.u_icache.gen_way[0].u_way.u_data_ram.u_ram.mem_q[s*4+1][5];
    end
  end
  for (int s = 0; s < ScrDcSets && dc_set < 0; s++) begin
    dtag = u_dut.u_lsu.u_mem.u_dcache.gen_way[0].u_way.u_tag_ram.u_ram.mem_q[s];
    if (dtag[ScrDcTagW] && !(^dtag)) begin
      dc_set = s;
      scrub_exp_dc = {dtag[ScrDcTagW-1:0] ^ ScrDcTagW'(1), (32 - ScrDcTagW)'(s << 5)};
      u_dut.u_lsu.u_mem.u_dcache.gen_way[0].u_way.u_tag_ram.u_ram.mem_q[s][0] =
          ~u_dut.u_lsu.u_mem.u_dcache.gen_way[0].u_way.u_tag_ram.u_ram.mem_q[s][0];
    end
  end
  checks++;
  if (ic_set < 0 || dc_set < 0) begin
    idscp_dv_report::error(
        "top", $sformatf(
        "scrub: no valid line to plant in (I-cache set %0d, D-cache set %0d)", ic_set, dc_set));
    return;
  end
  scrub_planted = 1'b1;
  idscp_dv_report::info("top", $sformatf(
                        {
                          "scrub: upsets planted at cycle %0d: I-cache set %0d (event %08h), ",
                          "D-cache set %0d (event %08h)"
                        },
                        cycle,
                        ic_set,
                        scrub_exp_ic,
                        dc_set,
                        scrub_exp_dc
                        ));
  sub_agent.write_word(64'(ScrubExpIc), 64'(scrub_exp_ic), 8'h0F, resp);
  if (rsb != null) rsb.cpx.mem.write(ScrubExpIc, 4, scrub_exp_ic);
  sub_agent.write_word(64'(ScrubExpDc), 64'(scrub_exp_dc), 8'h0F, resp);
  if (rsb != null) rsb.cpx.mem.write(ScrubExpDc, 4, scrub_exp_dc);
  if (rsb != null) rsb.cpx.mem.write(ScrubReadyAddr, 4, 32'h5C5C_0001);
  sub_agent.write_word(64'(ScrubReadyAddr), 64'h5C5C_0001, 8'h0F, resp);
endtask

always @(posedge clk_core) begin
  if (running && test_name == "top_scrub" && is_store(
          ctrl_tr
      ) && ctrl_tr.mem_addr == ScrubPlantDev) begin
    fork
      scrub_plant();
    join_none
  end
end

// Cache events at the error management unit's inputs after the plant.
always @(posedge clk_core) begin
  if (running && scrub_planted) begin
    for (int i = 0; i < $size(u_dut.emu_err_in); i++) begin
      automatic idscp_err_event_t ev = u_dut.emu_err_in[i];
      automatic bit scrub_req = ev.requester.kind == SrcScrub && ev.requester.hart == '0;
      if (!ev.valid || !(ev.src inside {ErrSrcIcacheTag, ErrSrcIcacheData, ErrSrcDcacheTag,
                                         ErrSrcDcacheData})) begin
        continue;
      end
      if (ev.src == ErrSrcIcacheData && scrub_req && ev.sev == SevCorrectable &&
          ev.addr == PhysAddrW'(scrub_exp_ic) && ev.syndrome[4:0] == 5'b00001) begin
        scrub_n_ic++;
      end else if (ev.src == ErrSrcDcacheTag && scrub_req && ev.sev == SevCorrectable &&
                   ev.addr == PhysAddrW'(scrub_exp_dc) && ev.syndrome == 8'h01) begin
        scrub_n_dc++;
      end else begin
        scrub_n_other++;
        idscp_dv_report::error("top", $sformatf(
                               "scrub: unexpected cache event %s addr %010h syndrome %02h kind %0d",
                               ev.src.name(),
                               ev.addr,
                               ev.syndrome,
                               ev.requester.kind
                               ));
      end
    end
  end
end

function automatic void scrub_end_checks();
  if (test_name != "top_scrub") return;
  checks++;
  if (!scrub_planted) begin
    idscp_dv_report::error("top", "scrub: the program never asked for the upsets");
  end else if (scrub_n_ic != 1 || scrub_n_dc != 1 || scrub_n_other != 0) begin
    idscp_dv_report::error("top", $sformatf(
                           "scrub: %0d I-cache and %0d D-cache scrubber events, %0d others",
                           scrub_n_ic,
                           scrub_n_dc,
                           scrub_n_other
                           ));
  end else begin
    idscp_dv_report::info("top", "scrub: each planted upset logged once by its scrubber");
  end
endfunction
