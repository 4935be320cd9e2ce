// rvc_exhaustive: all 49,152 compressed parcels against the reference expander, counting the
// legal, HINT-free illegal and control-transfer expansions for the log.
int unsigned rvc_checks = 0;

task automatic test_rvc_exhaustive();
  int unsigned n_legal = 0;
  int unsigned n_illegal = 0;
  int unsigned n_ctrl = 0;
  int unsigned n_bad = 0;
  bit [31:0] exp;
  for (int unsigned v = 0; v < 65536; v++) begin
    rvc = 16'(v);
    #1;
    if (rvc[1:0] == 2'b11) begin
      if ((v & 32'h3FFF) == 32'h3FFF || v == 32'h0003 || v == 32'h8003 || v == 32'h4003) begin
        rvc_checks++;
        if (insn !== 32'h0 || illegal !== 1'b0) begin
          idscp_dv_pkg::idscp_dv_report::error(
              "rvc_exhaustive", $sformatf(
              "32-bit parcel %04h: insn %08h illegal %b, expected 0 and 0", rvc, insn, illegal));
        end
      end
      continue;
    end
    exp = tb_rvc_ref_pkg::rvc_expand(rvc);
    rvc_checks++;
    if (exp == 32'h0) n_illegal++;
    else n_legal++;
    if (tb_rvc_ref_pkg::is_ctrl(exp)) n_ctrl++;
    if (insn !== exp || illegal !== (exp == 32'h0)) begin
      n_bad++;
      idscp_dv_pkg::idscp_dv_report::error("rvc_exhaustive", $sformatf(
                                           {
                                             "parcel %04h: insn %08h illegal %b, expected %08h ",
                                             "illegal %b"
                                           },
                                           rvc,
                                           insn,
                                           illegal,
                                           exp,
                                           (exp == 32'h0)
                                           ));
    end
  end
  idscp_dv_pkg::idscp_dv_report::info("rvc_exhaustive", $sformatf(
                                      {
                                        "%0d parcels: %0d legal (%0d control transfers), %0d ",
                                        "illegal, %0d mismatches"
                                      },
                                      n_legal + n_illegal,
                                      n_legal,
                                      n_ctrl,
                                      n_illegal,
                                      n_bad
                                      ));
  if (n_legal + n_illegal != 49152) begin
    idscp_dv_pkg::idscp_dv_report::error("rvc_exhaustive", "not every parcel was applied");
  end
endtask
