// Shadow of the hart run controller's per-hart registers, kept from the control core's
// retirement records (stores to the controller's block at 0x0200_1000, the register map,
// section "Hart run controller (0x1000)"): HART_BOOT_PC, HART_RESTART_PC (bit 0 reads zero,
// reset 0x8000_0000) and the RESTART bit of HART_CTRL. It gives the pc a hart starts at when
// it is released (the hart run controller page, "Restart sequence"): HART_RESTART_PC after a
// restart sequence, HART_BOOT_PC after a release by HART_CTRL.RST. A store that the
// controller refuses is an access fault of the control core, not a store record, so it never
// reaches the shadow. Slots past the configuration's hart count ignore writes.
class tb_top_hrc_shadow;

  localparam logic [31:0] HrcBase = 32'h0200_1000;
  localparam logic [31:0] PcReset = 32'h8000_0000;

  int unsigned            num_harts;
  logic            [31:0] boot_pc    [4];
  logic            [31:0] restart_pc [4];
  bit                     restart_seq[4];  // a RESTART write since the hart's last start
  longint unsigned        restarts   [4];

  function new(int unsigned num_harts_i);
    num_harts = num_harts_i;
    for (int h = 0; h < 4; h++) begin
      boot_pc[h]     = PcReset;
      restart_pc[h]  = PcReset;
      restart_seq[h] = 1'b0;
      restarts[h]    = 0;
    end
  endfunction

  // Byte-enable merge of a store of nbytes at addr (data in the low bytes) into old.
  static function logic [31:0] merge(logic [31:0] old, logic [31:0] addr, logic [31:0] data,
                                     int unsigned nbytes);
    logic [31:0] v = old;
    for (int unsigned i = 0; i < nbytes && 32'(addr[1:0]) + i < 4; i++) begin
      v[8*(32'(addr[1:0])+i)+:8] = data[8*i+:8];
    end
    return v;
  endfunction

  function void ctrl_store(logic [31:0] addr, logic [31:0] data, int unsigned nbytes);
    int unsigned h;
    logic [31:0] lane;
    if (addr < HrcBase || addr >= HrcBase + 32'h40) return;
    h = 32'(addr[5:4]);
    if (h >= num_harts) return;
    unique case (addr[3:2])
      2'd0: begin
        lane = merge('0, addr, data, nbytes);
        if (addr[1:0] == 2'b00 && lane[3]) begin
          restart_seq[h] = 1'b1;
          restarts[h]++;
        end
      end
      2'd1: boot_pc[h] = merge(boot_pc[h], addr, data, nbytes) & ~32'h1;
      2'd3: restart_pc[h] = merge(restart_pc[h], addr, data, nbytes) & ~32'h1;
      default: ;  // HART_STATUS is read only (a write faults)
    endcase
  endfunction

  // The pc of hart h's next start, as the registers written so far give it.
  function logic [31:0] release_pc(int unsigned h);
    return restart_seq[h] ? restart_pc[h] : boot_pc[h];
  endfunction

  // The pc of hart h's start after its latest release; called at the hart's first record.
  function logic [31:0] take_release_pc(int unsigned h);
    logic [31:0] pc;
    pc = restart_seq[h] ? restart_pc[h] : boot_pc[h];
    restart_seq[h] = 1'b0;
    return pc;
  endfunction

endclass
