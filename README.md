# Idaho-SCP

Idaho-SCP is a heterogeneous RISC-V system control complex for the management island of a
server SoC, delivered as synthesizable SystemVerilog. A fully triplicated RV32EMC control core
runs the firmware that must never fail and supervises a fine-grained multithreaded RV32IMAC
compute core that is fast but protected only at its arrays. The split follows the full/partial
heterogeneous protection scheme of *A RISC-V Fault-Tolerant Soft-Processor Based on
Full/Partial Heterogeneous Dual-Core Protection* (section III).

```
                 +------------------------+        +------------------------------+
  boot_addr ---->| control core (TMR)     |--if--->| TCM subsystem                |<== s_axi
  fetch_en       | RV32EMC, M/U, 4 PMP,   |--d---->| ITCM 64-bit SECDED, DTCM two |   AXI4
                 | 4 stages, voted flops  |        | banks SECDED, firewall, AMO, |   subordinate
                 +---+---------+----------+        | arbiter, anti-starvation,    |   (boot, regs)
                     | private | uncached          | reset-time initialization    |
                     v         |                   +---------------^--------------+
                 +--------+    |      +----------------------------+---------------+
                 | periph |<---+------| compute core: 4 harts RV32IMAC (2 in        |
                 | xbar   |    |      | bringup-min); thread select, gshare, BTB,  |
                 +--+-----+    |      | RAS, fetch buffers; 6 stages, scoreboard,  |
     system control,|          |      | forwarding, 2-stage multiplier, shared div |
     hart run ctrl  |          |      +------+--------------------------+----------+
                    |          |        I-cache 16 KB 2-way     LSU + D-cache 16 KB 2-way
                    |          |        parity, hit-under-miss  SECDED, 4 MSHRs, store buf
                    |          v             v                          v
                    |    +-----------------------------------------------------------+
                    |    | AXI4 manager: 64-bit data, 40-bit address, windows, IDs,  |==> m_axi
                    |    | 8 outstanding, SLVERR/DECERR error events                 |
                    |    +-----------------------------------------------------------+
```

## What works

Each item is in RTL, wired into `idscp_top` and exercised by `make test`:

- **Control core**: RV32EMC with machine and user modes, 4 PMP regions (OFF, TOR, NA4, NAPOT,
  lock), precise traps, vectored interrupts and WFI, debug halt, resume, single step and
  abstract register access (the debug module that drives it is not built yet, so no test
  exercises these). Every flop is one of three voted copies that are scrubbed on the next
  edge; disagreements are counted in the `mtmrerr` CSR and reported as error events. `make
  elab` checks that all 6,624 flop bits of the core are triplicated copies.
- **Compute core**: four harts (two in bringup-min) with round-robin thread select, per-hart
  gshare history, a BTB tagged by hart, return-address stacks and two-entry fetch buffers; a
  six-stage pipeline with per-hart scoreboard and forwarding, a two-stage multiplier, a shared
  divider with per-hart ownership and kill on flush, and register files with word parity that
  stop only the offending hart.
- **Caches and LSU**: instruction cache with parity, invalidate-and-refetch and hit-under-miss
  across harts; write-through data cache with SECDED data and parity tags, MSHRs with
  hit-under-miss and secondary-miss merging, an 8-entry merging store buffer, per-hart LR/SC
  reservations, poisoned loads taking a precise access fault on that hart only.
- **TCM subsystem**: 64-bit ITCM and two-bank DTCM with SECDED, read-modify-write for partial
  writes, AMO unit, fixed priority for the control core with an anti-starvation counter for the
  compute core, and a hardware firewall that keeps compute harts from writing the ITCM or
  touching the control core's private DTCM window.
- **Bus interfaces**: AXI4 manager (64-bit, 40-bit addresses through window registers, per-hart
  IDs, 8 outstanding) and AXI4 subordinate (INCR, WRAP and FIXED bursts, narrow transfers,
  SLVERR and DECERR, error answers to malformed bursts) for boot loading and register access.
- **Register blocks**: system control (AXI windows, TCM settings, cache invalidation) and the
  hart run controller's per-hart reset, fetch enable, boot pc and status registers.

Specified but not yet built: context transfer queue, watchdog, error management unit, interrupt
controller, debug module, hart restart sequencing and the TCM scrubber. See the
[known-issues list](doc/known-issues.rst) for these and every other open item.

## Configurations

| | server-main (`Config = 0`) | bringup-min (`Config = 1`) |
|---|---|---|
| compute harts | 4 | 2 |
| ITCM / DTCM | 64 KB / 128 KB | 4 KB / 4 KB |
| I-cache / D-cache | 16 KB 2-way | 1 KB direct-mapped |
| gshare / BTB / RAS | 512 / 32 / 4 | 128 / 8 / 4 |
| context queue / MSHRs / error banks | 16 / 4 / 8 | 4 / 2 / 2 |
| interrupt sources | 64 | 16 |

Target: asap7, clk_core 400 MHz, clk_aon 100 MHz.

## Getting started

On a Debian machine with Verilator 5, slang, Verible and Yosys on PATH (the project's rtl-flow
machine image):

```
make setup      # installs gcc-riscv64-unknown-elf, picolibc and qemu-system-riscv
make run        # boots server-main and runs the demonstration program
make test       # all self-checking tests; ends with "N passed, N failed"
```

`make run` boot-loads the TCMs over the AXI4 subordinate, lets the control core release compute
hart 0, which computes a CRC32 from the caches, and prints the control core's console lines.
`make lint` and `make elab` are the other two CI checks; `make bench` prints the measured
figures; `make synth` and `make pnr` run the asap7 flow (outside CI).

QEMU stands in for Spike: Spike is not served by any package registry this project can reach,
so `qemu-system-riscv32` is the independent instruction-set simulator whose commit stream the
cores' retirements are compared with (see the test plan).

## Measured results

| figure | measured | target | measured by |
|---|---|---|---|
| CRC32 from cache, one hart | 0.712 IPC | 0.55 | `make bench` |
| CRC32 from cache, four harts | 1.000 IPC | 0.85 | `make bench` |
| streaming loads, 20-cycle AXI4 latency | 2.126 bytes/cycle | 4 | `make bench` (missed, see known issues) |
| 32-word context broadcast to four harts | not measured | 200 cycles | context transfer queue not built |
| uncorrectable TCM error to logged record | not measured | 6 cycles | error management unit not built |
| worst setup slack, server-main, slow corner, before placement | -28.7 ps | >= 0 | `make synth` (missed, see known issues) |

The synthesis figure is from Yosys and OpenSTA without placement or wires; no layout has been
run.

## Documentation

reStructuredText in [doc/](doc/index.rst): architecture (memory map, interfaces), integration
guide, register map, one page per unit, synthesis flow, test plan and the known-issues list.

## Repository

`rtl/` (a folder per unit, shared packages, common cells, `rtl/idscp.f`), `dv/` (environment,
reference model, testbenches, test programs, QEMU scripts, runner), `sw/` (start-up code, linker
scripts, register header, driver), `syn/` (SDC, flow settings, asap7 RAM wrappers), `lint/`,
`doc/`, `util/` (generators of the SECDED tables and the register map).
