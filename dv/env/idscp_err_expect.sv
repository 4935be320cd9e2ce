// One expected error event for the error-event scoreboard: source, severity, address (the
// bits set in addr_mask are compared), optionally the requester, and the cycle by which it
// must have been seen.
class idscp_err_expect;

  idscp_pkg::idscp_err_src_e src;
  idscp_pkg::idscp_err_sev_e sev;
  bit [39:0] addr;
  bit [39:0] addr_mask = '1;
  bit check_requester = 1'b0;
  idscp_pkg::idscp_src_t requester;
  longint unsigned deadline;
  bit check_syndrome = 1'b0;
  bit [7:0] syndrome;
  bit optional = 1'b0;  // may be absent (a race the test cannot order)
  bit matched = 1'b0;
  string what;

  function bit match_event(idscp_pkg::idscp_err_event_t ev);
    if (ev.src != src || ev.sev != sev) return 1'b0;
    if (((ev.addr ^ addr) & addr_mask) != 0) return 1'b0;
    if (check_requester && ev.requester != requester) return 1'b0;
    if (check_syndrome && ev.syndrome != syndrome) return 1'b0;
    return 1'b1;
  endfunction

  function string convert2string();
    return $sformatf(
        "%s sev=%s addr=%0h syn=%0h%s %s",
        src.name(),
        sev.name(),
        addr,
        syndrome,
        check_requester ? $sformatf(
            " req=%0d/%0d", requester.kind, requester.hart
        ) : "",
        what
    );
  endfunction

endclass
