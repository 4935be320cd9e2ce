// Behavioural simulation model of the asap7 1R1W register-file macro fakeregfile_32x46.
//
// 32 words of 46 bits. Write port: on a rising wclk edge with wen_in high, the bits of
// wdata_in selected by wmask_in are written at waddr_in. Read port: on a rising rclk edge with
// ren_in high, raddr_in is read into rdata_out (old data when the same word is being written);
// rdata_out holds otherwise. Contents are not initialised. For simulation only.
module fakeregfile_32x46 (
    // Write port
    input  logic        wclk,      // write clock
    input  logic        wen_in,    // write enable
    input  logic [ 4:0] waddr_in,  // write word address
    input  logic [45:0] wdata_in,  // write data
    input  logic [45:0] wmask_in,  // bit write mask
    // Read port
    input  logic        rclk,      // read clock
    input  logic        ren_in,    // read enable
    input  logic [ 4:0] raddr_in,  // read word address
    output logic [45:0] rdata_out  // read data, one cycle after the read
);

  logic [45:0] mem_q[32];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end
  end

endmodule
