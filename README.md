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
                 | 4 stages, voted flops, |        | banks SECDED, scrubber,      |   subordinate
                 | triggers, time-outs    |        | firewall, AMO, injection     |   (boot, regs,
                 +---+---------+----------+        +------^---------------^-------+   firewall
                     | private | uncached                 | source reader |            lock)
                     v         |      +-------------------+--+            |
  irq_src ===> +-----------+   |      | context transfer     |   +--------+--------------+
               | periph    |---+----->| queue (TMR, 16 x 32, |   | compute core: 4 harts |
               | xbar      |   |      | broadcast, loaders)  |   | RV32IMAC, 6 stages,   |
               +-----+-----+   |      +----------+-----------+   | gshare, BTB, RAS,     |
  system control, hart run    |                 | register      | triggers, parity RF   |
  controller (restart), error |                 +-- loads ----->+---+---------------+---+
  management unit, interrupt  |                                     | I-cache 16 KB | LSU +
  controller, watchdog (aon)  |                                     | 2-way parity  | D-cache
                              |     +-----------------------+       |               | SECDED
  apb ======> debug module ---+---->| AXI4 manager: 64-bit, |<------+---------------+
              (halt, step,          | 40-bit, per-hart IDs, |==> m_axi
               abstract, SBA)       | poison, 8 outstanding |
                                    +-----------------------+
```

## What works

Each item is in RTL, wired into `idscp_top` in both configurations and exercised by `make test`
(unit testbenches and top-level programs; the test plan lists them):

- **Control core**: RV32EMC with machine and user modes, 4 PMP regions (OFF, TOR, NA4, NAPOT,
  lock), precise traps, vectored interrupts and WFI, four triggers, and a programmable time-out
  on register and device accesses (the core abandons a register access that times out by its
  request tag, and the peripheral crossbar lets its later accesses to other targets go ahead,
  up to four outstanding). Every flop is one of three voted copies, each with its own voter
  cell (an asap7 majority cell behind a technology wrapper, so synthesis cannot merge the
  voters) and its own reset from a triplicated reset synchronizer with one voted output per
  copy, scrubbed on the next edge; every new disagreement of a register is counted in `mtmrerr`
  (the control-core page's counting rule) with a threshold interrupt, and a voter self-test
  flips one copy on request. `make elab` checks on the mapped netlist (`synth -flatten`) of the
  control core, the context queue, the TCM and the reset synchronizer that every voted bit has
  three flops, each through its own voter cell; dcsr has ebreakm, ebreaku, step and stepie.
- **Compute core**: four harts (two in bringup-min) with round-robin thread select, per-hart
  gshare history restored on every redirect, a BTB tagged by hart and invalidated on hart reset
  and FENCE.I, return-address stacks repaired from a committed copy, and two-entry fetch
  buffers; a six-stage pipeline with per-hart scoreboard and forwarding, register-pair loads and
  stores (Zilsd `LD`/`SD`, written with `.insn`), back-to-back memory operations of one hart, a
  two-stage multiplier, a shared divider with per-hart ownership and kill on flush, even/odd
  register-file banks with word parity that stop only the offending hart and a background
  scrubber per hart that logs an upset of a register no instruction reads (16-cycle sweep),
  parity on the BTB, the pattern table and the return-address stacks (checked at use: a bad
  entry is not used, repaired and logged), triggers, and debug halt, step (which always ends,
  also on a register-parity stop, with interrupts masked unless `dcsr.stepie`) and abstract
  register access.
- **Caches and LSU**: instruction cache with parity, invalidate-and-refetch, LRU replacement,
  same-set refills in parallel and hit-under-miss across harts; a background scrubber in each
  cache that finds upsets in lines no hart reads again, with a bounded wait (after 64 busy
  cycles it takes one lookup slot); write-through data cache with SECDED data and parity
  tags, LRU replacement, MSHRs with a next-line prefetcher, 8-byte accesses, an 8-entry merging
  store buffer with parity, per-hart LR/SC reservations broken by every TCM writer, poisoned
  loads (TCM, or RUSER from the SoC) taking a precise access fault on that hart only,
  per-hart cancel with late AXI4 responses dropped by ID; no cache relies on the read of a RAM
  word written in the same cycle (one set per instruction-cache metadata row, the data cache's
  row registers); a bounded wait for every hart on the TCMs while its replay loop stays within
  the 64-cycle turn time-out (per-hart ITCM fetch entries with a round-robin turn in the
  instruction cache, a turn among refused harts on the load-store unit's TCM port); a device access performed only for an instruction that retires it (a debug
  halt waits for it, a halt request holds new ones back).
- **TCM subsystem**: 64-bit ITCM and two-bank DTCM with SECDED, a compute hart's 8-byte DTCM
  access granted by both banks in one cycle (single-copy atomic), a background scrubber with a
  bounded wait, corrected words written back on read, error injection, protected control and
  held state, AMO unit, fixed priority for the control core, a starvation count per compute
  port and a per-bank reservation that bounds the wait of every compute port and of the
  scrubber whatever the phase of the other requesters (a compute hart's intermittent TCM
  loads against other harts' fetches, the control core's fetches or sub-word stores and the
  SoC's reads through the subordinate), the ITCM's fetch port granted in a waiting compute
  holder's place so that a hart's replayed instructions are fetched again from the ITCM while
  its TCM access waits, and a hardware firewall.
- **Context transfer queue**: 16 triplicated entries (4 in bringup-min), destination mask, word
  count, broadcast and shared modes, abort, hand-over interrupts, a source reader from the TCM
  and a per-hart register loader through the debug path.
- **Hart run controller**: per-hart reset, fetch gating and a restart sequence that quiesces the
  hart, cancels what is left after a programmable time-out, and releases it at its restart pc
  (the pc is registered with the hart's reset, so the release always starts there) or into a
  register-load hand-over, while the other harts run.
- **Watchdog** (clk_aon): per-hart heartbeats that only compute harts can set, a kick only from
  the control core's private port, windowed mode, lock, per-hart timeout interrupt and a second
  stage that requests system reset; register access through CDC handshake cells, every access
  answered (an error when the always-on side is in reset or does not answer), the crossing
  isolated from either side's reset (the always-on reset re-timed into clk_core by a
  reset-domain crossing cell, a request handed over one edge after its data is captured).
- **Error management unit**: every error event of the complex ends here; record banks with
  overflow counts, correctable counters with thresholds, firmware-first interrupt, the
  uncorrectable and fatal outputs, and one injection register per protected array.
- **Interrupt controller**: 64 level or edge sources (16 in bringup-min), 7 priorities, enables,
  thresholds and claim/complete for all five harts, per-hart timer and software interrupts.
- **Debug module**: APB4 port with its own register map behind a debug-enable input; halt,
  resume and step per hart, abstract register access, system bus access to the TCMs, the
  registers and both AXI4 windows, four triggers per hart, a non-debug-module reset with halt
  on reset, and the control core's ``dcsr`` (EBREAK to debug mode, step).
- **SoC signals**: a doorbell output, per-hart halted and sleeping outputs, a timebase input
  for ``mtime``, and the TCM zero-fill status.
- **Bus interfaces**: AXI4 manager (64-bit, 40-bit addresses through window registers, per-hart
  IDs, 8 outstanding, non-blocking responses per client, RLAST checks, compute traffic marked
  unprivileged and non-secure in AxPROT, the control core's AxPROT[0] following the privilege
  of its access) and AXI4 subordinate (bursts, narrow transfers, SLVERR
  and DECERR, a firewall with a lock bit and AxPROT rules, and a register firewall that keeps
  non-secure bursts off the registers and, after `SUB_LOCK`, the SoC off the hart run
  controller, the windows, the control core's interrupt context and the watchdog). Both ports
  stay out of ``NDMRESET``: the subordinate takes nothing while the complex is in reset and
  answers every burst it accepted, the manager completes the writes it granted and orphans its
  outstanding transactions, whose late responses reach no later transaction.
- **Supervisory path**: the peripheral crossbar's slots, order FIFO and the control core's
  response buffer, system control's lock and scrubber enables, the hart run controller's state,
  the TCM's injection and event flops and the fetch-enable synchronizer are triplicated, their
  disagreements logged once per new disagreement; a register target that does not answer is
  abandoned after a time-out, its late answer dropped by tag.

What is not built, every missed target and every known limitation are in the
[known-issues list](doc/known-issues.rst).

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
make formal     # SymbiYosys proofs of the small control blocks
make test COVERAGE=1 && make coverage   # line and branch coverage per unit folder
make mutants    # the deliberate test bugs of dv/mutants/mutants.tsv, each in a copy
```

`make run` boot-loads the TCMs over the AXI4 subordinate, lets the control core release compute
hart 0, which computes a CRC32 from the caches, and prints the control core's console lines.
`make lint`, `make formal` and `make elab` are the other CI checks (`.ci/run` runs set-up,
lint, formal, elab and test); `make bench` prints the measured figures; `make seu` runs the
SEU campaign by the time-frame method (bringup-min; per class of flops and for the arrays,
sampled (bit, frame) pairs with four faults each, P_FAIL with its 95 % interval; a fixed
sample of it runs in `make test`); `make synth` and `make pnr` run the asap7 flow (outside
CI; `make pnr` lays out bringup-min unit by unit into one table, the top level's own cells as
a unit of their own), and `make netlist-x` simulates the flow's netlist from X in Icarus
Verilog. `make coverage` does not pass yet and `make mutants` has not run in one pass; neither
is in `.ci/run` (known-issues list). `make test`
runs 885 tests, none of them a known failure; `.ci/run` on a clean clone with an empty HOME
took 24 minutes on an 8-core machine (commit `f521bbb`: 885 passed, 0 failed). The
regression runs the load-store unit, instruction-cache and top-level random tests also
against a hostile legal AXI4 memory (`+axi_hostile`: read data at AR acceptance, writes
visible at B, reordered and interleaved IDs, random latency and back-pressure) at several
seeds.

QEMU stands in for Spike: Spike is not served by any package registry this project can reach,
so `qemu-system-riscv32` is the independent instruction-set simulator whose commit stream the
cores' retirements are compared with (see the test plan). The gcc and QEMU here predate Zilsd,
so programs with register-pair loads and stores are compared with the reference model only.

Verification: every retirement of the control core and of each compute hart is compared with
the SystemVerilog reference model (`dv/model`) in the core testbenches and in every top-level
test, each hart running its own program; the compute harts' CRC32 kernels are also compared
with QEMU per hart. The unit testbenches of the hardest units have independent models.
`make seu` injects single-bit upsets into the flops of both cores and the context queue and
into the protected arrays, by the time-frame method, from copies of the golden run's process.

## Measured results

| figure | measured | target | measured by |
|---|---|---|---|
| CRC32 from cache, one hart | 0.768 IPC | 0.55 | `make bench` |
| CRC32 from cache, four harts | 1.000 IPC | 0.85 | `make bench` |
| streaming loads (register-pair kernel), 20-cycle AXI4 latency | 4.076 bytes/cycle | 4 | `make bench` |
| the same stream with word loads | 1.775 bytes/cycle | none given | `make bench` |
| 32-word context broadcast to four harts, CONFIG write to the last restart-pc fetch | 75 cycles | 200 | `make bench` |
| uncorrectable TCM error to logged record and interrupt pending at the control core | 5 cycles | 6 | `make bench` |
| hart restart request to restart-pc fetch, three harts streaming | 11 cycles | none given | `make bench` |
| interrupt pin to first handler instruction, control core / compute hart | 13 / 19 cycles | none given | `make bench` |
| SEU P_FAIL, control core (600 sampled upsets) | 0 [0, 0.0064] | no upset may change results | `make seu` (bringup-min) |
| SEU P_FAIL, compute core, before / after watchdog recovery (1,000 upsets) | 0.072 / 0.049 | none given | `make seu` (bringup-min) |

Every cycle figure is counted in clk_core cycles by the top-level testbench in server-main at
20-cycle AXI4 latency. The SEU figures carry their 95 % intervals; that campaign ran before the
cache scrubbers and ended with one data-cache upset neither logged nor rewritten; an
array-only campaign (60 upsets) after the cache and register-file scrubbers logged, saw
rewritten or found dead every upset (see the test plan and the known-issues list).
Synthesis (`make synth`, slow corner, before placement, one run each; the synthesis page has the
runs): the whole top meets the specified +250 ps setup margin in both configurations at this
release's RTL, server-main +431.1 ps (406,236 cells) and bringup-min +465.2 ps (281,298 cells),
both worst paths from the control core's memory-stage instruction register through its voter;
named there: the compute branch resolution to issue +647.9 / +747.6 ps, the load-store response
into the compute pipeline +517.7 / +559.1 ps, the data-cache lookup +556.9 / +597.3 ps
(server-main / bringup-min). Both netlists pass the triplication check and OpenSTA's
`check_setup`. Layout (`make pnr UNIT=...`, bringup-min): 17 of the 20 layout units routed at this
release's RTL with no router DRC violation, no unrouted net and no negative setup or hold slack at
WC and BC, among them the TCM subsystem (setup +163.0 ps WC, on a port-to-port path at the port
budgets); the other 3 (`idscp_ctrl_core`, `idscp_cmp_pipeline`, `idscp_lsu`) were not laid out at
this RTL. The bringup-min netlist, started from X in Icarus Verilog (`make netlist-x
SYN_CFG=bringup-min`), leaves reset with every control output known over 2,000 cycles, and the
top-level test on that netlist (`make netlist-boot`: a program boot-loaded through the AXI4
subordinate, run by the control core, its sum read back) passes.

## Documentation

reStructuredText in [doc/](doc/index.rst): architecture (memory map, interfaces), integration
guide, programmer's guide, register map, one page per unit, synthesis flow, test plan and the
known-issues list.

## Repository

`rtl/` (a folder per unit, shared packages, common cells, `rtl/idscp.f`), `dv/` (environment,
reference model, testbenches, test programs, QEMU scripts, runner), `sw/` (start-up code, linker
scripts, register header, driver), `syn/` (SDC, flow settings, asap7 RAM wrappers), `lint/`,
`doc/`, `util/` (generators of the SECDED tables and the register map).
