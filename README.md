# Babbler-LLC

Babbler-LLC is a four-slice, 2 MiB, 16-way shared last-level cache and home
node. It keeps sixteen agents coherent at 32-bit word granularity across three
coherence styles: MESI CPU clusters behind a translation unit, write-through
compute units, and word-owning accelerators with their own cache. The
protocol is the heterogeneous protocol of "Hardware Implementation and
Evaluation of the Spandex Cache Coherence Protocol" with this project's own
encodings.

```
            request plane (3 class pools)      forward plane      response plane
                     |                              ^               |        ^ x2
  +------------------v------------------------------+---------------v--------+--------+
  | bbl_slice x4                                                                      |
  |  ingress --> directory pipeline S0..S4 --> data path S5..S7 --> response links   |
  |    ^  ^          |        |       |                                               |
  |    |  +-- TSB <--+        |       +--> forward engine --> forward link            |
  |    |      (32 entries,    |                                                       |
  |    |       response sink) +--> memory unit (read tracker, write-back buffer)      |
  |    +--- completions, wakeups                    |                                 |
  +-------------------------------------------------+---------------------------------+
                                                    v AXI4 256-bit, one per slice
  bbl_regs (APB4): class map, weights, quotas, way masks, error log, counters

  agent side:  MESI L2 <--> bbl_mesi_tu <--> NoC      accelerator <--> bbl_acc_cache <--> NoC
```

## Features

| feature | state |
| --- | --- |
| Four slices, 512 KiB and 16 ways each, 64-byte lines, line interleave on address bits 7:6 | built |
| Home protocol for ReqV, ReqS, ReqWT, ReqO, ReqOdata and ReqWB, hit and miss, in every line state | built |
| Ingress with three class credit pools, legality checks, weighted deficit arbiter, per-class TSB quotas and S0 reservations | built |
| Directory pipeline S0 to S7 with SECDED tags and directory, same-set hazard hold, NRU victims within class way masks | built |
| 32-entry TSB with per-line and per-set waiters, age-ordered wakeup, exact ack counting and a response sink that never stalls | built |
| Forward engine: FwdInv multicast, owner forwards split by owner, FwdRvkO, FwdWBAck | built |
| Data path with SECDED (39,32) words, per-word poison, two response links | built |
| Memory unit: 16-read tracker, eight write-back slots, AXI4 256-bit master, fills served from the write-back buffer | built |
| APB register block: class map, weights, quotas, way masks, error log with set and way, error and illegal-request counters, interrupt causes and enables | built |
| Error injection into the tag, directory and data arrays of each slice (`ERR_INJECT`) | built |
| Per-class counters of lookups, hits, misses, forwards, retries and errors, with freeze and clear | built |
| Maintenance registers (`MAINT_*`) and the slice's walk ports | built; the walk itself is not |
| `bbl_mesi_tu`: MESI translation with the Invalid-to-Shared fix, deferred owner forwards, write-back window, quiesce, poison in both directions | built |
| `bbl_acc_cache`: word-owning cache with write-coalescing buffer, epoch self-invalidation with background sweep, retry escalation, configuration word | built |
| `bbl_acc_cache`: owner prediction from the configuration word (FwdReqV and FwdWTfwd on the forward injection link), ReqWTfwd with re-send and escalation to ReqWT, `CTRL.FLUSH`, write errors in `STATUS.WRITE_ERROR` and on the next fence | built |
| Home atomics (ReqWTdata) on a word or an aligned pair through a two-stage ALU, ReqWTfwd with FwdWTfwd to accelerator owners | built |
| Maintenance walk, scrub of corrected words, fatal directory lines and retired tag ways | not built |

## Contents

| folder | contents |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, file lists `bbl_llc.f`, `bbl_mesi_tu.f`, `bbl_acc_cache.f`, shared definitions in `rtl/include/bbl_defs.vh` |
| `dv/` | SystemVerilog testbenches, bound SVA checkers (`dv/sva/`), unit tests (`dv/unit/`), system testbench (`dv/tb/`), test inputs (`dv/tests/cases/`), mutant table (`dv/mutants/`) |
| `doc/` | `interface.rst` (ports, messages, protocol, registers), `microarchitecture.rst` (slice internals), `design_review.rst` |
| `model/` | rumur models of the protocol and of the directory pipeline |
| `formal/` | SymbiYosys proofs |
| `syn/` | ASAP7 synthesis and layout set-up |
| `sw/` | C register headers |

## Use

The test command, which `.ci/run` calls:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on each shipped build),
`make elab` (Yosys elaboration, failing on latches, combinational loops,
undriven and multiply driven nets), `make formal` (the TSB proof), `make test`
(unit and system tests) and the mutants of the units whose own tests pass, all
in one pool of make jobs that shares a ccache of the Verilator C++ objects,
and closes with a line `N passed, N failed`. Outside CI, `make coverage`
builds the unit tests and one seed of each system test with Verilator line,
toggle and user coverage and prints a figure per unit, `make model` runs the
rumur models, `make synth` synthesizes the full-size `bbl_llc`, `make
timing-units` times every unit alone, `make -C syn synth-flow` and `make -C
syn floorplan` stop the layout flow after synthesis and after the floorplan,
and `make pnr` takes one slice at 64 KiB through the OpenROAD flow for ASAP7.

You need Verilator 5.052, slang, Verible, Yosys with `read_slang`, SymbiYosys,
ccache (installed by `.ci/run` when missing) and, for `make model`, the Debian
package rumur.

A mutant's unit test stops at its first failing check, which kills the mutant.
A mutant whose test runs past 300 s counts as timed out and one that does not
build counts as no build. Neither is ever counted as killed. Every testbench is
compiled at `-O0`, because the tests run for seconds while the builds take
minutes.

## Measured results

The figures from system tests were read from one run of `.ci/run` on the integrated tree (eight cores). The ten worst paths of the slice floorplan were measured before the atomics, counters and error injection were added to the RTL. Cell counts and per-unit timing come from the current RTL.

| figure | measured | target | measured by |
| --- | --- | --- | --- |
| Shared-read hit latency, accepted to second response flit | 9 cycles | 10 | `make test-sys` (`perf_latency`) |
| Lookups per cycle of one slice, sixteen agents, all hits, 70.1% reads and 29.9% one-word writes in the window | 0.982 over 10,000 cycles | 0.85 | `make test-sys` (`perf_throughput`) |
| Class shares, every class backlogged for 10,000 cycles | 4:8:4 gives 26.4%, 46.7%, 26.9%; 1:14:1 gives 10.9%, 75.9%, 13.2%; 6:6:4 gives 36.9%, 36.5%, 26.6% | within 5% of each programmed share | `make test-sys` (`class_share`), failing |
| CPU 99.9th-percentile miss latency, 1,200 misses per run, eight CUs keeping slice 0's CU pool backlogged in every cycle | unloaded 55 cycles; under a hit flood 75 (1.36x); under a miss flood 63 (1.15x) | 4x | `make test-sys` (`quota_flood`) |
| ReqV progress, two MESI writers on one line | limit 2: at most 2 nacked rounds, 145 escalations; limit 8: at most 8 nacked rounds, 131 escalations | limit + 1 | `make test-sys` (`reader_progress`) |
| Back-to-back atomics to one word | one per 9.0 cycles | one per 24 cycles | `make test-sys` (`amo_rate`) |
| Atomics to different lines of one slice | 0.500 per cycle | 0.33 per cycle | `make test-sys` (`amo_rate`) |
| Protocol model, two words, three agents, one home | 4,984,199 states, no error | passes | `make model` |
| Pipeline model, one set, two ways, three lines | 963,484 states, no error | passes | `make model` |
| TSB serialization, ack counting and wake order, 4 entries | unbounded proof (abc pdr) passes | passes | `make formal` |
| Time of the TSB proof inside a CI run on 2 cores (`taskset -c 0,1`) | passed 103 s after the run started | fits in the CI time | `make ci` (`make formal`) |
| Partial CI run of a clean clone on 2 cores (`taskset -c 0,1`, `.ci/run`) | lint, elab and formal done after 4 min; system testbench built in 512 s; all 32 system tests passed by 14 min (406 s of test time); unit tests passed by 15 min; stopped at 26 min with the mutants unfinished | 30 min for the whole run | `make ci` |
| Line (with branch) and toggle coverage of the RTL from six unit tests (acc_cache, common, datapath, fwd_engine, mem_unit, mesi_tu) | line 96.7% (1,013 of 1,048), toggle 90.4% (57,273 of 63,346) | 90% of lines and branches | `make coverage` (unit runs only) |
| Cells of one 64 KiB slice after synthesis | 124,630 (13,850 flops, 136 register files and SRAMs) | 60,000 for one slice (40,000 for a whole-block layout) | `make -C syn synth-flow` |
| Worst setup slack per unit, slow corner, 2,604 ps, before placement | every unit meets it; the least is `bbl_acc_cache` at +239 ps | 0 | `make timing-units` |
| Mutants, 30 rows | in the CI set of 28: 23 killed (M15 rerun alone after the accelerator cache's last change), M21 and M28 proved equivalent by eqy, M16 waived as equivalent, M20 and M27 survive (listed in `dv/known_failures.txt`); M06 and M13 of the slice unit are not in the CI set and were not run | 30 killed or proved equivalent, at most two waived | `make mutants-ci` |

Timing figures come from synthesis with ideal clocks and no wires. No layout has been run, the fast corner and hold have not been checked, and the full-size `bbl_llc` has not been timed.

Each unit is synthesized and timed alone at the layout sizes by `make timing-units`:

| unit | cells | flops | worst setup slack | worst path |
| --- | --- | --- | --- | --- |
| `bbl_ingress` | 14,081 | 2,762 | +932 ps | `s_req_flit[5]` to `illegal_pulse` |
| `bbl_dir_pipe` | 24,038 | 2,141 | +550 ps | `ways_cu[14]` to `s2_way_reg[2]` |
| `bbl_tsb` | 58,541 | 5,339 | +759 ps | `s1_lookup_addr[27]` to `tsb_match_idx[3]` |
| `bbl_fwd_engine` | 2,661 | 194 | +863 ps | job queue register file to `m_fwd_flit[246]` |
| `bbl_datapath` | 27,275 | 2,610 | +1,302 ps | `inject_word[0]` to `inject_applied` |
| `bbl_mem_unit` | 11,214 | 1,583 | +681 ps | `s4_wb_addr[18]` to `u_wb_buffer.rd_slot_reg[2]` |
| `bbl_mesi_tu` | 42,806 | 8,263 | +1,130 ps | `u_mshr` entry 3 `state_reg[2]` to entry 2 `def_reg[19]` |
| `bbl_acc_cache` | 129,993 | 20,788 | +239 ps | `rsp_flit_reg[70]` to `dpq.status_reg[6][1]` |

The whole 64 KiB slice, synthesized and floorplanned by the layout flow and timed before placement by `make -C syn floorplan`, has these ten worst endpoints:

| startpoint | endpoint | setup slack |
| --- | --- | --- |
| `dir_pipe.s4_op_reg[21]` | `mem_unit.u_wb_buffer.rd_half_reg` | +344 ps |
| `dir_pipe.s4_op_reg[21]` | `mem_unit.u_wb_buffer.rd_slot_reg[0]` | +379 ps |
| `dir_pipe.s4_op_reg[21]` | `mem_unit.u_wb_buffer.rd_slot_reg[1]` | +379 ps |
| `dir_pipe.s4_op_reg[21]` | `mem_unit.u_wb_buffer.rd_slot_reg[2]` | +398 ps |
| `dir_pipe.s1_op_reg[21]` | `dir_pipe.s2_way_reg[1]` | +426 ps |
| `dir_pipe.s1_op_reg[23]` | `dir_pipe.s2_way_reg[0]` | +437 ps |
| `dir_pipe.s1_op_reg[21]` | `raddr_in[1]` of directory register file row 0, column 0 | +503 ps |
| `dir_pipe.s1_op_reg[21]` | `raddr_in[1]` of directory register file row 0, column 1 | +503 ps |
| `dir_pipe.s1_op_reg[21]` | `raddr_in[1]` of directory register file row 1, column 0 | +503 ps |
| `dir_pipe.s1_op_reg[21]` | `raddr_in[1]` of directory register file row 1, column 1 | +503 ps |

## Known issues

| issue | reason |
| --- | --- |
| Maintenance walk not built: each slice answers a `MAINT_CMD` start with `DONE` one cycle later and keeps `BUSY` low, so FLUSH and INVALIDATE change nothing in the arrays | later work inside the slice; the registers, ports and `MAINT_DONE` cause are in place |
| An uncorrectable directory entry raises FATAL and is logged with its set, way and line, but the line is not marked fatal: later requests use the uncorrected entry, are not answered poisoned, and their writes are not dropped. An uncorrectable tag is reported again at every lookup of its set, and the way is not retired | not built yet |
| A corrected data word is not written back (no scrub), so every later read of it counts it again in `CE_COUNT` | not built yet |
| The system tests of injected errors, scrub, fatal entries, per-class counters, maintenance under traffic and poison through a MESI L2 (`dv/tb/tb_sys_errors.svh`) are written but not listed in `dv/tb/tests.txt`, so CI does not run them | they were not run on the integrated tree before it was committed |
| Four system tests fail and are listed in `dv/known_failures.txt`: `class_share` (shares outside 5% of the programmed share), `model_wb_copy_predicted_read` (the compute-unit model sends predicted forwards that the reference model forbids), `model_wtfwd_during_writeback` and `release_during_predicted_write` (their stimulus never produces the case they judge) | not analysed yet |
| The write pass of an atomic is given an S0 slot for every pass of a legal atomic, including passes that then wait or miss, and such a slot is lost | the slot is asked for before S3 decides, so that the write pass meets the ALU result |
| `make pnr` has not been run. One 64 KiB slice synthesizes to 124,630 cells (13,850 flops), over the 60,000 cells that a layout here can route in 24 GB and over the 40,000 cells for a whole-block layout | the forward engine's jobs and the TSB's offered request fields and atomic operands are in register files, and most of what remains is logic rather than storage. The TSB alone is 58,541 cells, mostly the compares of every entry against the S1 lookup and the retired entry, the age matrix and the sink's entry selects, and the directory pipeline, data path and ingress are 65,394 cells as units |
| The slice floorplan timing in the results was measured before the atomics, the forwarded write-through, the counters and the error injection were merged, and has not been repeated | the layout runs came before those units were added |
| `make synth` of the full-size `bbl_llc` runs without ABC and reports generic cells only; the full-size design is not timed | ABC did not finish within 50 minutes |
| The time of `.ci/run` on a 2-core machine has not been measured on the final tree, so the 60-minute limit on 2 cores is not shown to hold. One run on eight cores took 13 minutes 54 seconds with the ccache of an earlier, unfinished run; the system testbench's largest generated C++ file (134 MB) alone takes about 12 minutes to compile on one core | the measurement could not run while the team's builds shared the machine |
| `bbl_dir_pipe.v` is past 900 lines, about half of them declarations | not split yet |
| Mutants M20 and M27 survive their unit tests and are listed in `dv/known_failures.txt`; both are equivalent by reasoning but not proved | not analysed yet |
| Coverage is measured by `make coverage` outside CI, and only six unit tests have a recorded figure; the tsb and slice unit tests and the system tests have not finished a coverage run | the coverage runs did not finish on the shared machine |
| The accelerator cache predicts owners only from the configuration word | a hardware owner predictor is later work |
| The accelerator cache serves one miss per line at a time | design limit, stated in the specification |
