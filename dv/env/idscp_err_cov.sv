// Coverage of the error events seen: source by severity (ECC single and double errors of each
// array, firewall, bus errors).
class idscp_err_cov;

  idscp_pkg::idscp_err_src_e src;
  idscp_pkg::idscp_err_sev_e sev;

  covergroup cg_err_event;
    cp_src: coverpoint src {
      bins itcm = {idscp_pkg::ErrSrcItcm};
      bins dtcm = {idscp_pkg::ErrSrcDtcm};
      bins dc_data = {idscp_pkg::ErrSrcDcacheData};
      bins dc_tag = {idscp_pkg::ErrSrcDcacheTag};
      bins firewall = {idscp_pkg::ErrSrcFirewall};
      bins bus_read = {idscp_pkg::ErrSrcBusRead};
      bins bus_write = {idscp_pkg::ErrSrcBusWrite};
      bins sub = {idscp_pkg::ErrSrcSubordinate};
      bins scrub = {idscp_pkg::ErrSrcScrub};
    }
    cp_sev: coverpoint sev {
      bins correctable = {idscp_pkg::SevCorrectable};
      bins uncorrectable = {idscp_pkg::SevUncorrectable};
    }
    x_src_sev: cross cp_src, cp_sev;
  endgroup

  function new();
    cg_err_event = new();
  endfunction

  function void sample (idscp_pkg::idscp_err_event_t ev);
    src = ev.src;
    sev = ev.sev;
    cg_err_event.sample();
  endfunction

endclass
