// Test tcm_fw_low: the firewall at the lowest ITCM addresses (specification: "Firewall").
// Every compute write to the ITCM is refused, whatever its address: on cmp_d, byte, half-word,
// word and double-word stores and AMOs to each 32-bit word of ITCM 0x00-0x3C, and on cmp_if
// writes to each 64-bit word there; each is answered with err and raises one ErrSrcFirewall
// event with the request address and requester. The words keep their data (read back by the
// control core). Then compute reads of the same words are answered with their data and raise
// nothing.
task automatic test_tcm_fw_low();
  bit [7:0] be_of[4] = '{8'h01, 8'h03, 8'h0F, 8'hFF};
  int unsigned seen0;
  int unsigned n;
  init_windows();
  seen0 = err_sb.seen;
  n = 0;
  for (bit [31:0] a = ItcmBase; a < ItcmBase + 32'h40; a += 4) begin
    for (int k = 0; k < 4; k++) begin
      bit [7:0] be = be_of[k] << (a[2] ? 4 : 0);
      if (k == 3) be = 8'hFF;
      dir_q[3].push_back(mk_req(3, a, 1'b1, be, {$urandom, $urandom}, AmoNone));
      n++;
    end
    dir_q[3].push_back(mk_req(3, a, 1'b1, a[2] ? 8'hF0 : 8'h0F, {$urandom, $urandom}, AmoAdd));
    n++;
    if (!a[2]) begin
      dir_q[4].push_back(mk_req(4, a, 1'b1, 8'hFF, {$urandom, $urandom}, AmoNone));
      n++;
    end
  end
  drain();
  void'(tb_check(
      err_sb.seen == seen0 + n,
      $sformatf(
          "low ITCM compute writes: %0d events, expected %0d", err_sb.seen - seen0, n)
  ));
  // The control core reads the words back (the model checks their data); compute reads work.
  seen0 = err_sb.seen;
  for (bit [31:0] a = ItcmBase; a < ItcmBase + 32'h40; a += 8) begin
    dir_q[0].push_back(mk_req(0, a, 1'b0, 8'hFF, '0, AmoNone));
    dir_q[3].push_back(mk_req(3, a + 32'h4, 1'b0, 8'hF0, '0, AmoNone));
    dir_q[4].push_back(mk_req(4, a, 1'b0, 8'hFF, '0, AmoNone));
  end
  drain();
  void'(tb_check(
      err_sb.seen == seen0, $sformatf("low ITCM reads: %0d events, expected 0", err_sb.seen - seen0)
  ));
  void'(tb_check(last_err[3] == 1'b0, "low ITCM compute read answered with err"));
endtask
