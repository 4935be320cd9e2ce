// Trivial APB4 completer for the APB agent's self-test: 16 registers at 0x00-0x3C with byte
// strobes, random wait states, PSLVERR for any address from 0x40 up (and no register change).
module tb_apb_responder (
    idscp_apb_if apb
);

  logic        [31:0] regs      [16];
  int unsigned        wait_left;
  logic               in_access;

  assign in_access = apb.psel && apb.penable;

  initial begin
    for (int i = 0; i < 16; i++) regs[i] = '0;
    wait_left = 0;
  end

  always_comb begin
    apb.pready  = in_access && (wait_left == 0);
    apb.pslverr = apb.pready && (apb.paddr >= 32'h40);
    apb.prdata  = (apb.pready && !apb.pwrite && apb.paddr < 32'h40) ? regs[apb.paddr[5:2]] : 32'h0;
  end

  always @(posedge apb.clk_i) begin
    if (apb.psel && !apb.penable) begin
      wait_left <= $urandom_range(3) == 0 ? $urandom_range(4) : 0;
    end else if (in_access && wait_left != 0) begin
      wait_left <= wait_left - 1;
    end
    if (apb.pready && apb.pwrite && apb.paddr < 32'h40) begin
      for (int b = 0; b < 4; b++) begin
        if (apb.pstrb[b]) regs[apb.paddr[5:2]][8*b+:8] <= apb.pwdata[8*b+:8];
      end
    end
  end

endmodule
