// Shadow of the context transfer queue's register-load hand-overs, kept from the control
// core's retirement records (stores to the queue's block at 0x0200_2000, the register map,
// section "Context transfer queue (0x2000)"). A CONFIG write with LOAD starts a hand-over to
// the present harts of HART_MASK; its COUNT words come from the model's memory at SRC_ADDR
// (CONFIG.SRC: the source reader reads the TCM on the control core's behalf) or from the
// control core's DATA pushes. The register loader of each destination hart writes word i to
// register i + 1 for i < COUNT - 1 and the last word to the pc (the queue page, "Register
// loader"); word() gives the expected register and value of a hart's next loader write. A
// CONFIG value the queue refuses is an access fault of the control core (no store record);
// software-delivery hand-overs (LOAD clear) change no register and are not kept.
class tb_top_ctq_shadow;

  localparam logic [31:0] CtqBase = 32'h0200_2000;
  localparam logic [11:0] OffConfig = 12'h000;
  localparam logic [11:0] OffData = 12'h004;
  localparam logic [11:0] OffSrcAddr = 12'h010;
  localparam int unsigned MaxWords = 32;

  int unsigned            num_harts;
  logic            [31:0] src_addr;
  bit                     load_active;
  bit                     from_src;
  logic            [ 3:0] dest;
  int unsigned            count;
  logic            [31:0] words       [$];
  int unsigned            taken       [4];
  longint unsigned        handovers;

  function new(int unsigned num_harts_i);
    num_harts   = num_harts_i;
    src_addr    = '0;
    load_active = 1'b0;
    from_src    = 1'b0;
    dest        = '0;
    count       = 0;
    handovers   = 0;
    foreach (taken[h]) taken[h] = 0;
  endfunction

  function void ctrl_store(logic [31:0] addr, logic [31:0] data,
                           idscp_model_pkg::idscp_model_mem mem);
    logic [3:0] present;
    if (addr < CtqBase || addr >= CtqBase + 32'h1000) return;
    present = 4'((32'h1 << num_harts) - 1);
    unique case (addr[11:0])
      OffSrcAddr: src_addr = data & ~32'h3;
      OffData:    if (load_active && !from_src && words.size() < count) words.push_back(data);
      OffConfig: begin
        if (!data[17] || ((data[3:0] & present) == '0)) return;
        if ((32'(data[13:8]) == 0) || (32'(data[13:8]) > MaxWords)) return;
        load_active = 1'b1;
        from_src    = data[18];
        dest        = data[3:0] & present;
        count       = 32'(data[13:8]);
        handovers++;
        words.delete();
        foreach (taken[h]) taken[h] = 0;
        if (from_src) begin
          for (int unsigned i = 0; i < count; i++) words.push_back(mem.read(src_addr + 4 * i, 4));
        end
      end
      default:    ;
    endcase
  endfunction

  // Expected register and value of hart h's next loader write; returns 0 (with why) when the
  // shadow knows no such write.
  function bit word(int unsigned h, output int unsigned regno, output logic [31:0] value,
                    output string why);
    int unsigned i;
    regno = 0;
    value = '0;
    why   = "";
    if (!load_active || !dest[h]) begin
      why = "no register-load hand-over to this hart";
      return 1'b0;
    end
    i = taken[h];
    if (i >= count) begin
      why = $sformatf("more than COUNT = %0d loader writes", count);
      return 1'b0;
    end
    if (i >= words.size()) begin
      why = $sformatf("word %0d not pushed", i);
      return 1'b0;
    end
    taken[h]++;
    regno = (i + 1 < count) ? i + 1 : 32;
    value = words[i];
    return 1'b1;
  endfunction

endclass
