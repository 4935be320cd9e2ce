// Top-level test on the synthesized netlist (dv/tb/netlist/tb_netlist_boot.sv), control core,
// RV32E, loaded at the ITCM's address 0 (boot_addr_i): sums 1 to 10, stores the sum into the
// DTCM at 0x00100800 (above the control core's private quarter) and rings the system control
// DOORBELL (0x02000040) only when the sum is 55; then waits in a loop.
  .section .text
  .globl _start
_start:
  li   a0, 0  // sum
  li   a1, 1  // i
  li   a2, 11
loop:
  add  a0, a0, a1
  addi a1, a1, 1
  bne  a1, a2, loop
  li   t0, 0x00100800  // DTCM, above the private quarter
  sw   a0, 0(t0)
  li   t1, 55
  bne  a0, t1, done
  li   t0, 0x02000040  // system control DOORBELL
  li   t1, 1
  sw   t1, 0(t0)
done:
  j    done
