// Event driver of every input of the error management unit: each input carries the sources
// and severities of the unit output it stands for (the page's input map), with random
// addresses, syndromes and requesters. Per cycle it fires random events at a per-mille rate
// per input, a burst of every input at once, a storm on one input in every cycle, or
// directed events queued by a test.
class emu_event_driver extends idscp_dv_driver #(idscp_dv_transaction);

  virtual tb_emu_if vif;
  int unsigned ni;
  int unsigned nh;
  int unsigned rate_per_mille = 0;
  int storm_in = -1;
  bit burst_next = 1'b0;
  idscp_pkg::idscp_err_src_e srcs[$][$];
  bit [2:0] sevs[$];  // allowed: bit per sev
  idscp_pkg::idscp_err_event_t directed[int unsigned][$];
  int dir_in[int unsigned][$];
  idscp_pkg::idscp_err_event_t cur[48];
  int unsigned fired = 0;
  int unsigned max_per_group = 48;  // correctable events of one group in a cycle

  function new(string name, virtual tb_emu_if vif, int unsigned ni, int unsigned nh);
    super.new(name);
    this.vif = vif;
    this.ni  = ni;
    this.nh  = nh;
    build_map();
  endfunction

  // Sources and severities per input, in the page's input order; inputs past the map carry
  // the predictor and store-buffer sources and any correctable or uncorrectable source.
  function void add_in(idscp_pkg::idscp_err_src_e s[$], bit [2:0] sev);
    srcs.push_back(s);
    sevs.push_back(sev);
  endfunction

  function void build_map();
    localparam bit [2:0] C = 3'b001;
    localparam bit [2:0] U = 3'b010;
    localparam bit [2:0] F = 3'b100;
    add_in('{idscp_pkg::ErrSrcItcm}, C | U);
    add_in('{idscp_pkg::ErrSrcDtcm}, C | U);
    add_in('{idscp_pkg::ErrSrcDtcm}, C | U);
    add_in('{idscp_pkg::ErrSrcFirewall}, U);
    add_in('{idscp_pkg::ErrSrcScrub}, C | U);
    add_in('{idscp_pkg::ErrSrcCtrlVoter}, C);
    add_in('{idscp_pkg::ErrSrcCtqVoter}, C);
    add_in('{idscp_pkg::ErrSrcRegfile}, U);
    add_in('{idscp_pkg::ErrSrcIcacheTag, idscp_pkg::ErrSrcIcacheData}, C);
    add_in('{idscp_pkg::ErrSrcDcacheData}, C | U);
    add_in('{idscp_pkg::ErrSrcDcacheTag}, C);
    add_in('{idscp_pkg::ErrSrcBusWrite}, U);
    add_in('{idscp_pkg::ErrSrcBusRead}, U);
    add_in('{idscp_pkg::ErrSrcBusWrite}, U);
    add_in('{idscp_pkg::ErrSrcSubordinate}, U);
    add_in('{idscp_pkg::ErrSrcSubordinate}, U);
    for (int i = 0; i < 4; i++) add_in('{idscp_pkg::ErrSrcPeriph}, U);
    for (int i = 0; i < int'(nh); i++) add_in('{idscp_pkg::ErrSrcWatchdog}, U);
    add_in('{idscp_pkg::ErrSrcWatchdog}, F);
    while (srcs.size() < 48) begin
      add_in(
          '{
              idscp_pkg::ErrSrcBtb,
              idscp_pkg::ErrSrcStoreBuf,
              idscp_pkg::ErrSrcScrub,
              idscp_pkg::ErrSrcCtrlVoter,
              idscp_pkg::ErrSrcBusRead
          },
          C | U | F);
    end
  endfunction

  function idscp_pkg::idscp_err_event_t rand_event(int i);
    idscp_pkg::idscp_err_event_t e;
    bit [2:0] allowed = sevs[i];
    int unsigned s;
    e.valid = 1'b1;
    e.src   = srcs[i][$urandom_range(srcs[i].size()-1)];
    do s = $urandom_range(2); while (!allowed[s]);
    e.sev = idscp_pkg::idscp_err_sev_e'(s);
    e.addr = {8'($urandom), $urandom};
    e.syndrome = 8'($urandom);
    e.requester.kind = idscp_pkg::idscp_src_kind_e'($urandom_range(5));
    e.requester.hart = 2'($urandom);
    return e;
  endfunction

  // A directed event on input i in cycle at_cycle.
  function void queue_event(int unsigned at_cycle, int i, idscp_pkg::idscp_err_event_t e);
    e.valid = 1'b1;
    directed[at_cycle].push_back(e);
    dir_in[at_cycle].push_back(i);
  endfunction

  // At the falling edge: the events of this cycle.
  function void drive(longint unsigned cyc, ref int unsigned group_of[32]);
    int unsigned ncorr[8] = '{default: 0};
    for (int i = 0; i < 48; i++) cur[i] = '0;
    if (directed.exists(32'(cyc))) begin
      foreach (directed[32'(cyc)][k]) cur[dir_in[32'(cyc)][k]] = directed[32'(cyc)][k];
      directed.delete(32'(cyc));
      dir_in.delete(32'(cyc));
    end
    for (int i = 0; i < int'(ni); i++) begin
      if (cur[i].valid) continue;
      if (burst_next || (storm_in == i) || (rate_per_mille != 0 && $urandom_range(
              999
          ) < rate_per_mille)) begin
        cur[i] = rand_event(i);
      end
    end
    burst_next = 1'b0;
    for (int i = 0; i < int'(ni); i++) begin
      if (!cur[i].valid || cur[i].sev != idscp_pkg::SevCorrectable) continue;
      if (ncorr[group_of[cur[i].src]] >= max_per_group) cur[i] = '0;
      else ncorr[group_of[cur[i].src]]++;
    end
    for (int i = 0; i < 48; i++) begin
      if (i < int'(ni) && cur[i].valid) begin
        vif.err[i] = cur[i];
        fired++;
      end else begin
        vif.err[i] = '{
            valid: 1'b0,
            src: idscp_pkg::idscp_err_src_e'($urandom_range(17)),
            sev: idscp_pkg::idscp_err_sev_e'($urandom_range(2)),
            addr: {8'($urandom), $urandom},
            syndrome: 8'($urandom),
            requester: '{kind: idscp_pkg::SrcCtrl, hart: 2'($urandom)}
        };
      end
    end
  endfunction

endclass
