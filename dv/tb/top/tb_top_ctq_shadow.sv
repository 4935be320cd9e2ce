// Shadow of the context transfer queue's register-load hand-overs, kept from the control
// core's retirement records (stores to the queue's block at 0x0200_2000, the register map,
// section "Context transfer queue (0x2000)"). A CONFIG write with LOAD starts a hand-over to
// the present harts of HART_MASK; its COUNT words come from the model's memory at SRC_ADDR
// (CONFIG.SRC: the source reader reads the TCM on the control core's behalf) or from the
// control core's DATA pushes. The register loader of each destination hart writes word i to
// register i + 1 for i < COUNT - 1 and the last word to the pc (the queue page, "Register
// loader"); word() gives the word a loader write of register r must carry. A loader may write
// a few cycles before the control core's store of CONFIG retires (the store completes in the
// control core's MEM/WB stage after the queue has taken it), so a write belongs to the latest
// hand-over to its hart whose CONFIG record came no later than RecordLag cycles after the
// write. A CONFIG value the queue refuses is an access fault of the control core (no store
// record); software-delivery hand-overs (LOAD clear) change no register and are not kept.
class tb_top_ctq_shadow;

  localparam logic [31:0] CtqBase = 32'h0200_2000;
  localparam logic [11:0] OffConfig = 12'h000;
  localparam logic [11:0] OffData = 12'h004;
  localparam logic [11:0] OffSrcAddr = 12'h010;
  localparam int unsigned MaxWords = 32;
  localparam longint RecordLag = 8;

  int unsigned            num_harts;
  logic            [31:0] src_addr;
  // Register-load hand-overs in order: destination harts, COUNT, the control core's record
  // cycle of the CONFIG write, whether the words come from DATA pushes, the words.
  logic            [ 3:0] ho_dest   [$];
  int unsigned            ho_count  [$];
  longint                 ho_cycle  [$];
  bit                     ho_pushed [$];
  logic            [31:0] ho_words  [$] [$];
  longint unsigned        handovers;

  function new(int unsigned num_harts_i);
    num_harts = num_harts_i;
    src_addr  = '0;
    handovers = 0;
  endfunction

  function void ctrl_store(logic [31:0] addr, logic [31:0] data,
                           idscp_model_pkg::idscp_model_mem mem, longint cycle);
    logic [3:0] present;
    logic [31:0] w[$];
    int unsigned n;
    if (addr < CtqBase || addr >= CtqBase + 32'h1000) return;
    present = 4'((32'h1 << num_harts) - 1);
    n = ho_dest.size();
    unique case (addr[11:0])
      OffSrcAddr: src_addr = data & ~32'h3;
      OffData: begin
        if (n != 0 && ho_pushed[n-1] && ho_words[n-1].size() < ho_count[n-1]) begin
          ho_words[n-1].push_back(data);
        end
      end
      OffConfig: begin
        if (!data[17] || ((data[3:0] & present) == '0)) return;
        if ((32'(data[13:8]) == 0) || (32'(data[13:8]) > MaxWords)) return;
        handovers++;
        if (data[18]) begin
          for (int unsigned i = 0; i < 32'(data[13:8]); i++)
          w.push_back(mem.read(src_addr + 4 * i, 4));
        end
        ho_dest.push_back(data[3:0] & present);
        ho_count.push_back(32'(data[13:8]));
        ho_cycle.push_back(cycle);
        ho_pushed.push_back(!data[18]);
        ho_words.push_back(w);
      end
      default: ;
    endcase
  endfunction

  // The word that hart h's loader must write to register regno in a write acknowledged at
  // `cycle`; returns 0 (with why) when the shadow knows no such write.
  function bit word(int unsigned h, int unsigned regno, longint cycle, output logic [31:0] value,
                    output string why);
    int k;
    int unsigned i;
    value = '0;
    why   = "";
    k     = -1;
    foreach (ho_dest[j]) begin
      if (ho_dest[j][h] && ho_cycle[j] <= cycle + RecordLag) k = j;
    end
    if (k < 0) begin
      why = "no register-load hand-over to this hart";
      return 1'b0;
    end
    if (regno == 32) i = ho_count[k] - 1;
    else i = regno - 1;
    if (regno == 0 || (regno < 32 && i + 1 >= ho_count[k]) || regno > 32) begin
      why = $sformatf("no register %0d in a hand-over of COUNT = %0d", regno, ho_count[k]);
      return 1'b0;
    end
    if (i >= ho_words[k].size()) begin
      why = $sformatf("word %0d not pushed", i);
      return 1'b0;
    end
    value = ho_words[k][i];
    return 1'b1;
  endfunction

endclass
