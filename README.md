# Idaho-SCP

Idaho-SCP is a heterogeneous RISC-V system control complex for the management island of a
server SoC, delivered as synthesizable SystemVerilog. A fully triplicated RV32EMC control core
runs the firmware that must never fail and supervises a four-hart fine-grained multithreaded
RV32IMAC compute core that is fast but protected only at its arrays, following the full/partial
heterogeneous protection scheme of *A RISC-V Fault-Tolerant Soft-Processor Based on
Full/Partial Heterogeneous Dual-Core Protection*.

```
            +---------------------+      +---------------------------+
 boot ----->| control core (TMR)  |----->| TCM subsystem             |<---- s_axi (boot, regs)
            | RV32EMC, M/U, PMP   |      | ITCM / DTCM, SECDED,      |        AXI4 subordinate
            +----+-----------+----+      | firewall, AMO, arbiter    |
                 |priv       |uncached   +-------------^-------------+
                 v           |                         |
            +---------+      |       +-----------------+-----------------+
            | periph  |<-----+-------| compute core: 4 harts RV32IMAC    |
            | xbar    |      |       | thread select, gshare, BTB, RAS,  |
            +--+------+      |       | 6-stage pipeline, mul, shared div |
   sysctrl, hart run ctrl,   |       +------+-------------------+--------+
   (CTQ, WDT, EMU, INTC)     |         I-cache 16 KB      LSU + D-cache 16 KB
                             v              |                   |
                      +--------------------------------------------------+
                      | AXI4 manager: 64-bit, 40-bit address, 8 outstanding |=====> m_axi
                      +--------------------------------------------------+
```

## Status

This README claims only what the checks below show. The list of what is missing, failing or
below target is [doc/known-issues.rst](doc/known-issues.rst).

## Configurations

| | server-main | bringup-min |
|---|---|---|
| compute harts | 4 | 2 |
| ITCM / DTCM | 64 KB / 128 KB | 4 KB / 4 KB |
| I-cache / D-cache | 16 KB 2-way | 1 KB direct-mapped |
| gshare / BTB | 512 / 32 | 128 / 8 |
| context queue / MSHRs / error banks | 16 / 4 / 8 | 4 / 2 / 2 |
| interrupt sources | 64 | 16 |

Target: asap7, clk_core 400 MHz, clk_aon 100 MHz.

## Getting started

On a fresh Debian machine of the rtl-flow kind (Verilator, slang, Verible and Yosys on PATH):

```
make setup      # installs gcc-riscv64-unknown-elf, picolibc and qemu-system-riscv
make run        # boots the default configuration and runs the demonstration program
make test       # all self-checking tests; ends with "N passed, N failed"
```

`make lint` and `make elab` are the other two CI checks.

Spike is not served by any package registry this project can reach, so QEMU's `spike` machine
(`qemu-system-riscv32`) stands in for it as the independent instruction-set simulator whose
commit stream each hart's retirements are compared with.

## Documentation

reStructuredText in [doc/](doc/index.rst): architecture, integration, registers, one page per
unit, the test plan and the known-issues list.
