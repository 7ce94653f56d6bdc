# Cradock-TM

Cradock-TM is a shared-buffer traffic manager for the egress side of a 4x100G switch. It
admits packets from two 1,024-bit AXI4-Stream pipes, stores them in 256-byte buffers
grouped into 2 KiB nodes over sixteen memory channels, queues them on 16,384 linked-list
queues, schedules them by deficit weighted round robin, and sends them on two 1,024-bit
pipes of two ports each. The whole block runs on one 384 MHz clock.

Build D (`ctm_top_d`) drives sixteen 256-bit AXI4 channels to up to 1 GiB of external
memory. Build S (`ctm_top_s`) places a 1 MiB on-chip bank group on each channel.

## Block diagram

```
 s_axis[0] ──► ctm_ing[0] ─┐                        ┌─► ctm_rd[0] ─► ctm_egr[0] ──► m_axis[0]
                           ├─► ctm_adm ─► ctm_qm ───┤        ▲              │
 s_axis[1] ──► ctm_ing[1] ─┘      ▲      │  ▲   ▲   └─► ctm_rd[1] ─► ctm_egr[1] ──► m_axis[1]
      │                           │      │  │   │           ▲              │
      └──── staging ──► ctm_wr ◄──┼──────┘  │   └── ctm_sch ◄──────────────┤ corrections
                          │       │         │                │             │ releases
                          ▼       └── ctm_bufm ◄─────────────┼─────────────┘ node frees
                 16 AXI4 channels ─────────────────────────── read data
                 (build S: ctm_sram_chan x 16)

 APB ──► ctm_csr ◄──► ctm_ras ──► irq_o        pfc_xoff_o / pfc_pause_i
```

## Features

Built and tested in this release:

- Two 1,024-bit ingress pipes at one packet start per clock each, 64 KiB staging per
  pipe with SECDED, errored packets discarded before admission
- Admission at EOP, two decisions per clock in EOP order, dynamic per-queue thresholds
  (alpha a power of two), reserved minimums, worst-case node reservation and a lossy node
  reserve
- Lossless classes: headroom per ingress group, XOFF and XON on `pfc_xoff_o` with
  hysteresis, a node watermark, releases charged to headroom, then shared space, then
  the reserve, and ECN marking by queue depth with an LFSR per decision lane
- Free-node manager with per-channel caches, on-chip stacks and overflow stacks
  threaded through link memory, a fresh-node watermark, least-occupancy channel choice
  for two allocations per clock in different channels, and a free bitmap with SECDED
  that refuses double and out-of-range frees, whose words with a double-bit error the
  next audit rewrites
- Linked-list queue manager: 16 link-memory banks with SECDED, 2R2W tail state with a
  live-value table, two enqueues and one dequeue operation of up to 32 packets per pipe
  per clock, AMI boundary mask, cumulative length and cells per node, owner tags, drain
  decision and node release rules, normalized charges through a reciprocal table
- Write path with one INCR burst of one to eight beats per buffer, 16 outstanding bursts
  per channel, a commit reorder buffer that makes packets visible in EOP order after
  their write responses, and poisoning of packets with a write error or a staging
  double-bit error, kept as one SECDED-coded bit per buffer slot for every packet the
  block holds
- Read path with one INCR burst per packet and node, or in build D one burst over up to
  three packets of one buffer each in consecutive buffers of a node (ReadBurst register),
  the beats between them dropped before the reorder buffer, a queue and a table of 16
  bursts per channel, 256 buffers in flight per pipe, and a 512-slot reorder buffer
  banked by beat with SECDED
- DWRR per port and class over the active queues, strict or weighted classes, token
  bucket shapers per class and per port counting wire bytes, PFC pause input with a cap
  on the bytes dequeued and not yet sent, per-port credits counted in wire bytes
- Egress framing from the on-chip record, header check and strip, error EOP on read or
  write errors, aborts and header mismatch
- Containment: queue quarantine on link, owner and audit faults with a wait list behind
  the full table, queue and port flush through the egress pipe, mark-and-sweep audit
  with rebuild of a lost free stack, scrubbing of link memory and queue state, error log
  and interrupt
- APB registers with shadowed configuration applied by one commit, and per-queue
  enqueue, drop and mark counters in SECDED RAM
- Build S bank groups with SECDED and error events to the log

Not completed in this release: a layout of the whole PnR build and its gate-level test.
`make pnr` lays out the units of the PnR build one at a time, and the units laid out so
far are listed under Layout below. `make gatesim` has not run, because no netlist of the
PnR build exists (Layout below). Setup timing is not met after synthesis (below). The
known-issues list in `doc/verification.rst` carries every open weakness and missed figure.

## Measured results

The following figures were measured in clocks at 384 MHz (Gb/s on the wire counts 20
bytes of overhead per frame).

| Measure | Result | Target | Make target |
|---|---|---|---|
| Build S, use case 1, eight queues per port, 64 / 65 / 257 / 1,500 / 9,216 bytes / mix, 100,000 clocks, seeds 1 to 4 | 99.90 to 100.11 / 99.90 to 100.12 / 99.97 to 100.04 / 99.97 to 100.02 / 99.89 / 99.73 to 100.18 Gb/s per port | 100 | `make perf` |
| Build S, use case 1, one queue per port, the same sizes and seeds | 99.99 to 100.02 / 100.01 to 100.02 / 99.99 to 100.01 / 100.02 to 100.07 / 99.89 / 99.73 to 100.07 Gb/s per port | 100 | `make perf` |
| Build S, use case 1, last packet after the sources stop, the same runs | at most 449 clocks (9,216 bytes and mix), within the check of 1,000 that `+perf_check` makes | – | `make perf` |
| Build D, use case 1, 64 / 65 bytes, 100,000 clocks, seeds 1 to 4 / 1 and 2, reference memory (below) | 70.13 to 71.26 / 71.16 to 71.67 Gb/s per port, lowest 70.13 / 71.16, against a bound of about 73 | 100 (miss) | `make perf`, other seeds by `dv/top/run.sh D uc1_64 N +long +perf_check +rd_stats` |
| Build D, use case 1, 64 / 65 bytes, lowest port under the memory variants below | 65.10 / 66.32 Gb/s with reads first, 68.98 / 69.37 with the other variants | 100 (miss) | `make perf` (two variants), the others by the plusargs below |
| Build D, use case 1, eight queues per port, 257 / 1,500 / 9,216 bytes / mix, 100,000 clocks, seeds 1 to 8, reference memory | 99.64 to 99.96 / 99.83 to 100.07 / 99.60 to 99.89 / 99.40 to 100.27 Gb/s per port | 100 | `make perf` |
| Build D, use case 1, one queue per port, the same sizes, seeds and memory | 99.56 to 99.85 / 99.78 to 100.07 / 99.60 to 99.89 / 99.51 to 100.29 Gb/s per port | 100 | `make perf` |
| Build D, use case 1, last packet after the sources stop, 257 / 1,500 bytes, eight queues and one, the same runs | at most 866 and 880 / 675 and 713 clocks, within the check of 1,000 | – | `make perf` |
| Build D, use case 1, last packet after the sources stop, 9,216 bytes, eight queues and one, the same runs | at most 1,082 and 1,087 clocks, above the check of 1,000 on five of the 16 runs (listed), and up to 1,130 under the variants below | – | `make perf` (the failing entries listed xfail, one variant checked against 1,130) |
| Build D, use case 1, last packet after the sources stop, mix, eight queues and one, the same runs | at most 1,017 and 1,069 clocks, above the check of 1,000 on four of the 16 runs (listed) | – | `make perf` (the failing entries listed xfail) |
| Egress, clocks per packet back to back, 64 / 113 / 129 / 257 / 1,500 bytes | 1 / 2 / 2 / 3 / 12 | – | `make unit T=egr` |
| Enqueue, two queues on one bank index, 64 bytes | 1.74 packets per clock | 1.55 | `make unit T=qm_enq` |
| Free nodes, takes and frees at once, 20,000 clocks | 2.00 and 2.00 per clock | 1.55 | `make unit T=bufm` |
| Free nodes, drain and allocation from the stacks, build S | 2.00 and 2.00 per clock | 1.55 | `make unit T=bufm_rate` |
| Free nodes, drain past the on-chip stacks and allocation from the link-memory stacks, build D | 1.95 and 2.00 per clock | 1.55 | `make unit T=bufm_rate_d` |
| Build S, 64 bytes to 4,096 queues per port, 10,000 clocks | 99.06 to 101.00 Gb/s per port with seeds 1 to 3; below 99 on one port in the 8,000-clock window with seeds 11 and 17, and 99.94 to 100.07 over 98,000 clocks with the same seeds | 100 | `make test` (`spread_64`); other seeds by `dv/top/run.sh S spread_64 N` (`+long`) |
| Build S, 64 bytes to 4,096 queues per port, 100,000 clocks | 99.88 to 100.06 Gb/s per port (operation FIFO of four entries, before its change to eight) | 100 | `make perf` |
| Build D, 64 bytes to 4,096 queues per port, 100,000 clocks, seeds 1 to 3 | 47.76 to 48.92 Gb/s per port | 100 (miss) | `make perf` |
| Read return path, beats accepted per clock | 8.0 | 4 | `make unit T=rd` |
| Fairness, 65 vs 128-byte packets, equal quanta | 0.02 % off | 2 % | `make unit T=sch` |
| Class weights 1:4:16 | 0.03 % off | 2 % | `make unit T=sch` |
| Class shaper at 1 Gb/s, 8 queues of 64-byte frames, 10^6 clocks | 0.20 % over | 1 % | `make perf` (`shaper_many_queues`) |
| Scrub round of every RAM it walks, Scrub 0, idle block, S / D | 32,778 / 32,760 clocks | – | `make test` (`scrub_round`) |
| Initialization after reset | 4,098 clocks | 4,100 | `make test` |
| Line and branch coverage, unit tests and builds S, D and PnR | 98.4 % and 98.4 % | 90 % | `make coverage` |
| Cover points hit | 123 of 124, the miss listed (`egr_err_lost`) | all | `make coverage` |
| Mutants killed | 63 of 70, 5 proved equivalent by eqy (M24 at `ctm_qm_enq`), 2 waived (M16, M23), none listed | all | `make mutants` (each row's latest run) |
| Synthesis, build S / D (on `ed2c838`) / PnR (on `9eb79c3`): cells | 4,043,174 / 4,837,776 / 2,672,072 | – | `make synth` |
| Synthesis, build S / D / PnR: area with macros | 9.16 / 6.00 / 12.60 mm² | – | `make synth` |
| Worst setup slack before layout, slow corner, S / D / PnR, earlier constraints without reset timing | -27,680 / -39,588 / -1,466 ps | ≥ 0 (miss) | `make synth` |
| Worst setup slack after buffering (`syn/repair.tcl`), S / D, earlier constraints without reset timing | -579 / -576 ps | ≥ 0 (miss) | `make synth` |
| Build S with the present constraints (reset recovery and removal, output hold), on `e613591` | no figure, synthesis ended by signal 9 after 90 min at 9.3 GiB, no netlist | ≥ 0 (miss) | `make synth` |
| Synthesis of build PnR on `f15cfdb` | no figure, out of memory after 48 min | – | `make synth` |
| Build PnR units alone on `f15cfdb` (`ctm_sch`, `ctm_adm`, queue manager parts, `ctm_ras`, `ctm_egr`), a fifth of the period beyond every unit port: worst setup slack after buffering | no failing endpoint (`ctm_adm` -319 ps before) | ≥ 0 | `make synth SYNTH_UNITS=...` |
| Build D link memory, one of 16 banks (256 x 2 tiles): cells, area | 65,764 cells with 512 macros, 147,315 µm² | – | `make synth SYNTH_UNITS=ctm_ram_1r1w:Depth=32768,Width=120` |
| Read path in-flight count after its change, `ctm_rd` alone, build D, buffered | 632 ps worst slack (-577 ps before) | ≥ 0 | unit run (architecture, section 13.3) |

A drain figure is the clocks from the stop of the sources to the last packet of the
slowest port, the highest over the seeds of its row, and architecture section 8.3 gives
it per seed. The build D figures were measured with the testbench memory model
(`dv/top/ctm_tb_axi_mem.sv`) on every channel. Its reference settings carry the memory
of use case 1. A read burst is ready 300 clocks plus a random 0 to 31 after its address,
and each read beat is taken from a ready burst chosen at random, the oldest of each ID,
so the beats of different IDs interleave. A channel holds at most 16 bursts, reads and
writes together, and carries 0.75 beats per clock from a token bucket of four beats,
shared between R and W beats, which take turns clock by clock when both are due. A write
response comes 20 to 51 clocks after the last W beat, and ingress port p feeds egress
port p XOR 2.

Use case 1 leaves other details of the memory open, and the figures move with them. The
following table gives the lowest port at 64 and 65 bytes and the longest drain at 9,216
bytes for each memory that was run, over seeds 1 to 4 (65 bytes, seeds 1 and 2), each
100,000 clocks on the present design. A variant is set with the plusargs in its row, and
the verification plan, section 3, describes them.

| Memory | Plusargs | 64 B, Gb/s | 65 B, Gb/s | 9,216 B drain, clocks |
|---|---|---|---|---|
| Reference | none | 70.13 | 71.16 | 1,082 |
| Two-beat bucket | `+mem_bucket=2` | 69.23 | 70.42 | 1,024 |
| Write response 30 to 45 clocks, random port map | `+wr_latency=30 +wr_jitter=16 +uc1_map=perm` | 69.68 | 70.91 | 1,128 |
| Both of the above | `+mem_bucket=2 +wr_latency=30 +wr_jitter=16 +uc1_map=perm` | 69.42 | 70.14 | 1,035 |
| Both, reads first | the same and `+mem_share=read` | 65.10 | 66.32 | 1,130 |
| Both, writes first | the same and `+mem_share=write` | 68.98 | 69.37 | 984 |

The random port map draws the identity (ingress port p to egress port p) with seeds 1 and
2 and other permutations with seeds 3 and 4. The rates are those of the 98,000-clock
window, and a shorter window spreads them further. A memory that orders its read beats
otherwise, or shares its bandwidth between R and W by another rule, is not covered by
these figures.

Build D reaches line rate at 257, 1,500 and 9,216 bytes and on the mix. At 9,216 bytes
and on the mix the drain is the latency of the last jumbo frame of a port. At 64 and 65
bytes up to three packets of one buffer share a read burst, gathered by up to 16 open
bursts per pipe, and the 16 burst slots of each memory channel set the rate
(architecture, section 8.3). These misses are listed with their causes in the known
issues.

The synthesis figures are those of the netlist before layout, timed for setup with the
earlier constraints, which did not time the release of `rst_ni`. With the present
constraints the reset net to every clear pin is unbuffered before layout, so recovery is
expected to fail there (known issues). Before buffering, nets to
macro pins and nets between units carry no buffer trees and most failing endpoints are
macro inputs. After buffering, build S fails only on the read path's in-flight count,
which was changed since and meets timing in a unit run (architecture document, section
13). Build D fails on the same path and, by up to 145 ps, on the free-node manager's
event queue.

## Layout

`make pnr` runs the OpenROAD flow for ASAP7 on units of the PnR build, each with the unit
as top and one SDC for all (`syn/unit.sdc`), as described in section 13.5 of the
architecture document. A unit passes with every net routed, no DRC violation left by the
detailed router, no negative setup slack at the slow corner and no negative hold slack at
the fast corner. The following table was written by `scripts/pnr_report.py` from the
`make pnr` runs, with `PNR_UNITS` naming the unit. The cell count includes the tap cells,
clock buffers and hold buffers of the layout.

| Unit | Cells | Macros | Area (um2) | Utilization | Worst setup slack, slow | Worst hold slack, fast | DRC | Routed | Result | Commit |
|---|---|---|---|---|---|---|---|---|---|---|
| `ctm_core_rd_mux` | 5,380 | 0 | 518 | 19.8 % | -374 ps | -7 ps | 0 | yes | fail | 0bd8e85 |

The read channel mux was run with half the period on each side of every unit boundary.
It fails on its combinational paths from input to output ports (`pipe_ar_valid_i` to
`ar_o` at the slow corner, `pipe_r_ready_i` to `r_ready_o` at the fast corner). Such a
path is given half the period at each end, which leaves nothing for the mux itself, so it
is listed as a miss (known issues). The reset release passes with 975 ps of recovery
slack. The run took 31 minutes on two threads at a peak of 2.4 GB, in two parts, because
its first process was ended in detailed routing and the flow was resumed from global
routing. With a fifth of the period beyond every port, on `ce62e1d`, the same unit had
passed with 730 ps of setup and 9 ps of hold slack.

`ctm_egr` (28,123 cells after synthesis) had passed clock tree synthesis and global
routing when its run was stopped in the pin access step of detailed routing, with no
result. After global routing it held 35,321 cells, 5,686 of them hold buffers, at 48.7 %
utilization, with a worst setup slack of 263 ps and a worst hold slack of 0.45 ps over
both corners (the flow's metrics). That run and the unit synthesis runs of section 13.4
of the architecture document used the earlier unit budget, a fifth of the period beyond
every port, and have not been repeated with half the period on each side of a boundary.
No size of the PnR configuration has been reduced for layout. The other units of the PnR
build have not been laid out.

`make gatesim` has not run. The synthesis of the PnR build on `f15cfdb` ran out of
memory in Yosys's technology mapping and left no netlist (known issues).

## Repository

| Path | Content |
|---|---|
| `rtl/` | RTL, one folder per unit, and the build file lists `ctm_d.f`, `ctm_s.f`, `ctm_pnr.f` |
| `dv/` | Unit testbenches, the top-level environment and reference model, test lists, mutant table |
| `doc/` | Interface specification, architecture, design review, verification plan, protocol models |
| `model/` | Murphi models of the buffer lifecycle and the queue manager pipelines |
| `sw/` | C register header |
| `syn/` | Synthesis flow configuration, constraints, macro list and simulation models, timing script and report |

## Use

The test command is `make lint test elab coverage formal mutants`, which `.ci/run` calls
after checking that its tools are installed (Verilator 5.052 with `verilator_coverage`,
slang, Yosys with `read_slang` and `yosys-abc`, SymbiYosys with yices and bitwuzla, eqy,
Python 3, ccache). It starts
every target at once. The tests and the mutants share one slot per core, the tests
first, and formal, elab and lint run beside them. The tests run in coverage builds so that
`make coverage` only merges their data, and every Verilator compile goes through ccache.
It prints the wall time of each target and of the whole run. Other targets are `make unit T=name`, `make model`
(Murphi models, installs Debian's `rumur`) and `make perf`, which runs the long versions
of the use case 1 and shaper tests. The RTL is formatted with `verible-verilog-format`
and the flags in `lint/verible_format.flags`, and `make format` names every file the
formatter would change.

The file lists `rtl/ctm_d.f`, `rtl/ctm_s.f` and `rtl/ctm_pnr.f` select the build by its
configuration package. The PnR list builds `ctm_top_d` with 1,024 queues and 16K nodes.
`make synth` synthesizes the three builds for ASAP7 with the OpenROAD flow's synthesis
step and times them with OpenSTA (architecture document, section 13). With
`SYNTH_UNITS` it runs the named modules of the PnR build alone instead, against
`syn/unit.sdc`. `make pnr` and
`make gatesim` are described above, with their state.
