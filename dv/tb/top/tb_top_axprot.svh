// Top-level testbench, included in module tb_top: AxPROT of every AR and AW at the AXI4
// manager port in top_axprot (dv/tests/cases/top_axprot_ctrl.c), against the integration
// guide ("AXI4 manager") and the AXI4 manager page ("AxPROT"). The control core's accesses
// (ID class IdClassCtrlUncached) carry 000 at the words the program accesses with user
// privilege (offsets 0x10, under mstatus.MPRV with MPP = U, and 0x20, in user mode, of the
// device-window word and the memory-window word) and 001 everywhere else (machine mode); the
// other clients their fixed values: instruction refills 110, the load-store unit's classes 010,
// the debug module 001. End check: each of the six words saw exactly one AR and one AW.
localparam logic [31:0] AxprotDev = 32'h4006_0000;
localparam logic [31:0] AxprotMem = 32'h8006_0000;
localparam longint unsigned AxprotDevWinBase = 64'h10_4000_0000;  // TOP_DEV_WIN_FIELD

int unsigned axprot_ar[6];
int unsigned axprot_aw[6];
int unsigned axprot_checked = 0;

// Index 0 to 5 of a test word (device window 0, 1, 2 then memory window 3, 4, 5, in the order
// machine mode, MPRV, user mode) at a SoC address, or -1.
function automatic int axprot_word(longint unsigned soc);
  for (int unsigned k = 0; k < 3; k++) begin
    if (soc == AxprotDevWinBase + 64'(AxprotDev & 32'h3FFF_FFFF) + 64'(16 * k)) return int'(k);
    if (soc == soc_addr(AxprotMem + 32'(16 * k))) return int'(3 + k);
  end
  return -1;
endfunction

function automatic logic [2:0] axprot_expected(logic [2:0] id_class, longint unsigned soc);
  int w = axprot_word(soc);
  unique case (id_class)
    3'(IdClassCtrlUncached): return (w >= 0 && (w % 3) != 0) ? 3'b000 : 3'b001;
    3'(IdClassIcacheRefill): return 3'b110;
    3'(IdClassDebug): return 3'b001;
    default: return 3'b010;
  endcase
endfunction

function automatic void axprot_check(string ch, logic [MgrIdW-1:0] id, longint unsigned soc,
                                     logic [2:0] prot);
  logic [2:0] want = axprot_expected(id[5:3], soc);
  axprot_checked++;
  checks++;
  if (prot != want) begin
    idscp_dv_report::error(
        "top", $sformatf(
        "axprot: %s id %02h at %010h prot %03b, expected %03b", ch, id, soc, prot, want));
  end
endfunction

always @(posedge clk_core) begin
  if (running && test_name == "top_axprot") begin
    if (m_arvalid && m_if.ar_ready) begin
      axprot_check("AR", m_arid, longint'(m_araddr), m_arprot);
      if (m_arid[5:3] == 3'(IdClassCtrlUncached) && axprot_word(longint'(m_araddr)) >= 0) begin
        axprot_ar[axprot_word(longint'(m_araddr))]++;
      end
    end
    if (m_awvalid && m_if.aw_ready) begin
      axprot_check("AW", m_awid, longint'(m_awaddr), m_awprot);
      if (m_awid[5:3] == 3'(IdClassCtrlUncached) && axprot_word(longint'(m_awaddr)) >= 0) begin
        axprot_aw[axprot_word(longint'(m_awaddr))]++;
      end
    end
  end
end

function automatic void axprot_end_checks();
  if (test_name != "top_axprot") return;
  for (int unsigned w = 0; w < 6; w++) begin
    checks++;
    if (axprot_ar[w] != 1 || axprot_aw[w] != 1) begin
      idscp_dv_report::error(
          "top", $sformatf(
          "axprot: word %0d saw %0d AR and %0d AW, expected one each", w, axprot_ar[w], axprot_aw[w]
          ));
    end
  end
  idscp_dv_report::info("top", $sformatf("axprot: %0d AR and AW checked", axprot_checked));
endfunction
