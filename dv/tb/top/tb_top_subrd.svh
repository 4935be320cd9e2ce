// Top-level testbench, included in module tb_top: subordinate reads requested by the program
// (program top_err_subrd). subrd_end_checks() runs at the end of every test and checks only
// the test this file names.
// Testbench devices (control-core stores in the device window, seen in the retirement trace):
//   SUBRD_ADDR  address of the next subordinate read (one 32-bit beat, INCR, ID 0)
//   SUBRD_GO    bits 2:0 the read's AxPROT, bits 5:4 the response the program expects (from the
//               AXI4 subordinate page); the requester agent performs the read, compares the
//               response, then writes the read data word into the public DTCM (SubrdDataAddr)
//               and the reply word 0x5B00_0000 | (sequence << 8) | (rresp << 4) | (ok ? 0 : 1)
//               after it (ErrReplyAddr, the word the error tests share).
// End check: top_err_subrd (every requested read answered with the expected response).

localparam logic [31:0] SubrdAddrDev = 32'h4000_0090;
localparam logic [31:0] SubrdGoDev = 32'h4000_0094;
localparam logic [31:0] SubrdDataAddr = MboxBase + 32'h108;

logic        [31:0] subrd_addr = '0;
int unsigned        subrd_reads = 0;
int unsigned        subrd_bad = 0;
int unsigned        subrd_seq = 0;

task automatic subrd_read(logic [31:0] addr, logic [31:0] go);
  idscp_axi_txn        t;
  bit           [ 1:0] rresp;
  bit           [ 1:0] wresp;
  bit           [ 1:0] expected;
  logic         [31:0] rdata;
  logic         [31:0] reply;
  t        = sub_agent.single(1'b0, 64'(addr), '0, '0);
  t.prot   = go[2:0];
  expected = go[5:4];
  sub_agent.driver.do_txn(t);
  rresp = (t.aborted || t.resp.size() == 0) ? 2'b10 : t.resp[0];
  rdata = (t.data.size() > 0) ? t.data[0][31:0] : '0;
  subrd_reads++;
  checks++;
  if (rresp != expected) begin
    subrd_bad++;
    idscp_dv_report::error(
        "top", $sformatf(
        "subordinate read %08h prot %0d: response %0d, expected %0d", addr, go[2:0], rresp, expected
        ));
  end else begin
    idscp_dv_report::info(
        "top", $sformatf(
        "subordinate read %08h prot %0d: response %0d as expected", addr, go[2:0], rresp));
  end
  sub_agent.write_word(64'(SubrdDataAddr), 64'(rdata), 8'h0F, wresp);
  if (wresp != 2'b00) begin
    idscp_dv_report::error("top", $sformatf("data write to %08h answered %0d", SubrdDataAddr, wresp
                           ));
  end
  subrd_seq++;
  reply = 32'h5B00_0000 | (subrd_seq << 8) | (32'(rresp) << 4) | 32'(rresp != expected);
  sub_agent.write_word(64'(ErrReplyAddr), 64'(reply), 8'h0F, wresp);
  if (wresp != 2'b00) begin
    idscp_dv_report::error("top", $sformatf("reply write to %08h answered %0d", ErrReplyAddr, wresp
                           ));
  end
endtask

always @(posedge clk_core) begin
  if (running && is_store(ctrl_tr)) begin
    if (ctrl_tr.mem_addr == SubrdAddrDev) subrd_addr = ctrl_tr.mem_wdata;
    if (ctrl_tr.mem_addr == SubrdGoDev) begin
      fork
        automatic logic [31:0] a = subrd_addr;
        automatic logic [31:0] g = ctrl_tr.mem_wdata;
        subrd_read(a, g);
      join_none
    end
  end
end

function automatic void subrd_end_checks();
  if (test_name.substr(0, 12) == "top_err_subrd") begin
    checks++;
    if (subrd_reads != 7 || subrd_bad != 0) begin
      idscp_dv_report::error(
          "top", $sformatf(
          "subrd: %0d subordinate reads (%0d wrong responses), expected 7", subrd_reads, subrd_bad
          ));
    end
  end
endfunction
