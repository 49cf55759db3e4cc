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
| Ingress with three class credit pools, legality checks, per-link class queues, a weighted deficit arbiter that charges grants beyond the deficit as debt, per-class TSB quotas and S0 reservations | built |
| Directory pipeline S0 to S7 with SECDED tags and directory, same-set hazard hold, NRU victims within class way masks | built |
| 32-entry TSB with per-line and per-set waiters, age-ordered wakeup, exact ack counting and a response sink that never stalls | built |
| Forward engine: FwdInv multicast, owner forwards split by owner, FwdRvkO, FwdWBAck | built |
| Data path with SECDED (39,32) words, per-word poison, two response links | built |
| Memory unit: 16-read tracker, eight write-back slots, AXI4 256-bit master, fills served from the write-back buffer | built |
| APB register block: class map, weights, quotas, way masks, error log with set and way, error and illegal-request counters, interrupt causes and enables | built |
| Error injection into the tag, directory and data arrays of each slice (`ERR_INJECT`) | built |
| Per-class counters of lookups, hits, misses, forwards, retries and errors, with freeze and clear | built |
| Maintenance registers (`MAINT_*`) and a walker per slice that flushes or invalidates a line range under traffic | built |
| `bbl_mesi_tu`: MESI translation with the Invalid-to-Shared fix, deferred owner forwards, write-back window, quiesce, poison in both directions | built |
| `bbl_acc_cache`: word-owning cache with write-coalescing buffer, epoch self-invalidation with background sweep, retry escalation, configuration word | built |
| `bbl_acc_cache`: owner prediction from the configuration word (FwdReqV and FwdWTfwd on the forward injection link), ReqWTfwd with re-send and escalation to ReqWT, `CTRL.FLUSH`, write errors in `STATUS.WRITE_ERROR` and on the next fence | built |
| Home atomics (ReqWTdata) on a word or an aligned pair through a two-stage ALU, ReqWTfwd with FwdWTfwd to accelerator owners | built |
| Fatal directory lines (answered poisoned, writes dropped, never a victim) and retired tag ways, both returned by INVALIDATE | built |
| Scrub of corrected data words: a four-entry queue, one scrub at a time through an internal TSB entry, re-read and written only while the error remains | built |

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
build counts as no build. Neither is ever counted as killed, and a time-out
passes the mutant step only when it is listed in `dv/known_failures.txt`. A
survivor named in `dv/mutants/equivalent.tsv` is then proved equivalent,
either by eqy at the module ports or, for a changed reset value, from reset:
both copies are reset, state without a reset starts equal in both, and abc pdr
must show that every like-named signal stays equal, with the mutated register
compared only while the guard given in the table holds. Each result line gives
the mutant's time in seconds.

Every testbench is compiled at `-O0`, because the tests run for seconds while
the builds take minutes. The system test dispatch forks each test, so that
Verilator emits every test as a function of its own rather than inlining the
whole suite into one process. Add a new system test to the dispatch in the same
way.

## Measured results

The figures from system tests were read from one `make test-sys` run of the integrated tree on this machine (eight cores shared with other builds). The per-unit timing of `bbl_ingress`, `bbl_dir_pipe`, `bbl_tsb` and `bbl_datapath` was measured on the integrated tree, that of the other units before the walk and the scrub were merged. The ten worst slice paths were measured before the atomics, counters, error injection, walk and scrub were added to the RTL.

| figure | measured | target | measured by |
| --- | --- | --- | --- |
| Shared-read hit latency, accepted to second response flit | 9 cycles | 10 | `make test-sys` (`perf_latency`) |
| Lookups per cycle of one slice, sixteen agents, all hits, 70.1% reads and 29.9% one-word writes in the window | 0.990 over 10,000 cycles | 0.85 | `make test-sys` (`perf_throughput`) |
| Class shares (CPU, CU, ACC), every class backlogged for 10,000 cycles | 4:8:4 gives 24.97%, 50.00%, 25.03%; 1:14:1 gives 6.14%, 85.53%, 8.33%; 6:6:4 gives 38.02%, 38.05%, 23.94% | within 5% of each programmed share | `make test-sys` (`class_share`), failing for the accelerator share at 1:14:1 |
| CPU 99.9th-percentile miss latency, 1,200 misses per run, eight CUs keeping slice 0's CU pool backlogged in every cycle | unloaded 55 cycles; under a hit flood 81 (1.47x); under a miss flood 61 (1.11x) | 4x | `make test-sys` (`quota_flood`) |
| ReqV progress, two MESI writers on one line | limit 2: at most 2 nacked rounds, 145 escalations; limit 8: at most 8 nacked rounds, 129 escalations | limit + 1 | `make test-sys` (`reader_progress`) |
| Back-to-back atomics to one word | one per 9.0 cycles | one per 24 cycles | `make test-sys` (`amo_rate`) |
| Atomics to different lines of one slice | 0.500 per cycle | 0.33 per cycle | `make test-sys` (`amo_rate`) |
| Protocol model, two words, three agents, one home | 4,984,199 states, no error | passes | `make model` |
| Pipeline model, one set, two ways, three lines | 963,484 states, no error | passes | `make model` |
| TSB serialization, ack counting and wake order, 4 entries | unbounded proof (abc pdr) passes | passes | `make formal` |
| Time of the TSB proof inside a CI run on 2 cores (`taskset -c 0,1`) | passed 103 s after the run started | fits in the CI time | `make ci` (`make formal`) |
| Partial CI run of a clean clone on 2 cores (`taskset -c 0,1`, `.ci/run`, empty compiler cache, machine otherwise used by a second CI run on the other six cores) | formal passed at 2 min; the system testbench, 69 system test runs (two of them listed known failures) and every unit test were done at 26.5 min; the run was stopped in the mutant stage, so the whole time was not measured. The 27 mutants of the slice unit rebuild its testbench, 120 to 580 s each on a loaded machine, so the whole run is expected to pass 60 min | 60 min for the whole run | `make ci` |
| System testbench build with 2 jobs, generated C++ at `-O0` | largest generated file 12.9 MB, down from 134 MB in one function; compiler peak 1.8 GB, down from 8.3 GB; Verilator 189 s, then 755 s of compiler time in 522 s on the shared machine, with part of the objects in the compiler cache | fits in the CI time | `make sys-build` |
| System tests before and after the forked dispatch (14 tests, among them `drf_random`, `drf_stress`, `perf_latency`, `perf_throughput`, `quota_flood`, `class_share` and `reader_progress`) | every log identical apart from Verilator's closing time lines | identical | `make sys-<test>` |
| Line (with branch) and toggle coverage of the RTL from the nine unit tests, per unit in the table below | line 96.9% (1,796 of 1,854), toggle 90.8% (114,372 of 125,990) | 90% of lines and branches | `make coverage` (unit runs only) |
| Cells of one 64 KiB slice after synthesis | 124,630 (13,850 flops, 136 register files and SRAMs) | 60,000 for one slice (40,000 for a whole-block layout) | `make -C syn synth-flow` |
| Worst setup slack per unit, slow corner, 2,604 ps, before placement | every unit meets it; the least is `bbl_acc_cache` at +239 ps | 0 | `make timing-units` |
| Mutants, 55 rows (M01 to M56, M12 retired), all in the CI set | in a CI run on six cores stopped before its end: M01 to M05, M07 to M11, M13 to M15, M17 to M19, M22 to M26, M29 to M37, M39, M42 to M44 killed, M21 and M28 proved equivalent by eqy, M20 proved equivalent from reset by abc pdr, M16 waived as equivalent, M27 surviving (listed). Run alone: M38, M40 and M45 to M56 killed, M41 killed by the `scrub_from_agent_zero` assertion of the scrub checker. M06 was retargeted to its drawn line after edits moved the nearest match and was rerun alone | 30 killed or proved equivalent, at most two waived | `make mutants-ci`, and `scripts/mutants.sh one` for single rows |

Timing figures come from synthesis with ideal clocks and no wires. No layout has been run, the fast corner and hold have not been checked, and the full-size `bbl_llc` has not been timed.

The coverage of each unit from its own and the other unit tests, measured by
`make coverage` without the system tests, is:

| unit | line | toggle |
| --- | --- | --- |
| `acc_cache` | 96.5% (544 of 564) | 87.2% (24,761 of 28,404) |
| `common` | 87.2% (82 of 94) | 93.9% (9,517 of 10,134) |
| `datapath` | 100.0% (120 of 120) | 95.4% (12,737 of 13,352) |
| `fwd_engine` | 100.0% (67 of 67) | 97.2% (5,237 of 5,388) |
| `mem_unit` | 95.1% (251 of 264) | 93.1% (14,512 of 15,582) |
| `mesi_tu` | 98.6% (216 of 219) | 80.3% (5,803 of 7,224) |
| `regs` | 100.0% (83 of 83) | 74.5% (4,436 of 5,958) |
| `slice` | 97.0% (290 of 299) | 89.5% (20,812 of 23,248) |
| `tsb` | 100.0% (93 of 93) | 99.1% (15,135 of 15,278) |
| other RTL files | 98.0% (50 of 51) | 100.0% (1,422 of 1,422) |

Every run predates the latest register block and slice changes. The tsb and
slice runs were made just before those changes were merged and the other seven
in an earlier run, and their points were merged by file and line.

Each unit is synthesized and timed alone at the layout sizes by `make timing-units`:

| unit | cells | flops | worst setup slack | worst path |
| --- | --- | --- | --- | --- |
| `bbl_ingress` (timed again with the per-link class queues and the debt-charging arbiter) | 15,139 | 2,879 | +861 ps | `s_req_flit[52]` to `illegal_pulse` |
| `bbl_dir_pipe` (timed again with the way choice and the set hazard in modules of their own) | 35,562 | 3,196 | +261 ps | `maint_tag_first[0]` to `s2_way_reg[1]` |
| `bbl_tsb` (timed again with the walk and the scrub) | 58,421 | 5,371 | +781 ps | `fill_tsb[0]` to `data_mask_reg[466]` |
| `bbl_fwd_engine` | 2,661 | 194 | +863 ps | job queue register file to `m_fwd_flit[246]` |
| `bbl_datapath` (timed again with the scrub) | 28,983 | 2,699 | +647 ps | `s4_scrub_write` to `inject_applied` |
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
| `class_share` fails at weights 1:14:1: the accelerator share is 8.33% against a band of 5.94% to 6.56% (CPU 6.14%, CU 85.53%); 4:8:4 and 6:6:4 are within band. Listed in `dv/known_failures.txt` | the compute units cannot go in about 13% of cycles and the arbiter, which never idles, gives those cycles to the classes in debt; why the compute units are blocked is not analysed yet |
| Mutant M27 survives the accelerator cache unit test and is listed in `dv/known_failures.txt`. It is equivalent in the cache by reasoning, and the `replacement_written` assertion checks the invariant that the reasoning rests on, but no proof has finished | at the `bbl_acc_array` ports the mutant differs right after reset, so a proof must include the lookup that reads the bits, and a from-reset abc pdr proof of the array with the issue, lookup and epoch units at two sets has not finished |
| `.ci/run` is not shown to finish within 60 minutes on 2 cores; the slice unit's 27 mutants each rebuild the slice testbench and dominate the time | mutant copies recompile the whole inlined slice testbench; building unit testbenches without module inlining, so a mutant recompiles only its module, has not been tried |
| M20 is proved equivalent by Yosys and abc pdr from reset, not by eqy or mcy | eqy's sequential strategy starts the mutated copy from an arbitrary state, so it cannot use the reset that makes the change invisible |
| The forwards of a maintenance walk carry requester 0, so the per-class FORWARDS counter counts them for the class of agent 0 (the CPU class after reset), as the specification states; the counter model does not model walk forwards or tag-error replays | a walk pass has no requester of its own, and the counters read the requester from the forward header |
| A ReqO to a fatal line is answered RspO but the ownership is not recorded, so the agent's later write-back is dropped with the line's other writes | follows the rule that writes to a fatal line are dropped |
| A class at the debt floor (-256) with weight 1 can wait up to 256 arbitration rounds for cycles that no other class uses; no test bounds that wait | the floor limits how far a class can fall behind, not how long it waits |
| `make pnr` has not been run. One 64 KiB slice synthesizes to 124,630 cells (13,850 flops), over the 60,000 cells that a layout here can route in 24 GB and over the 40,000 cells for a whole-block layout | after the forward-engine queue and the TSB's offered fields moved into register files, most of what is left is logic: the TSB's per-entry address compares and age matrix, the directory pipeline, the data path and ingress |
| The ten worst slice paths in the results were measured before the atomics, the forwarded write-through, the counters, the error injection, the walk and the scrub were added, and have not been repeated | the floorplan step alone takes about 37 minutes |
| `make synth` of the full-size `bbl_llc` runs without ABC and reports generic cells only; the full-size design is not timed | ABC did not finish within 50 minutes |
| `bbl_acc_cache` has a NOR2 driving 34 loads (1,071 ps before buffering) in its timing report; its +239 ps slack is before placement | no wire delay or buffering is modelled before placement |
| `bbl_dir_pipe.v` is still 1,158 lines (433 of declarations, 424 of logic and 151 of port connections) after the way choice (`bbl_dir_way_choice.v`) and the set hazard (`bbl_dir_set_hazard.v`) were split out | the S2 to S4 stages share the operation and stage registers, so a further part would take most of them as ports, and mutant rows M13, M40 and M45 to M47 name lines there |
| Coverage is measured by `make coverage` outside CI from the nine unit tests only; the system tests have not finished a coverage run, and the unit runs predate the walk, the scrub and the class arbiter | the coverage runs did not finish on the shared machine |
| The accelerator cache predicts owners only from the configuration word | a hardware owner predictor is later work |
| The accelerator cache serves one miss per line at a time | design limit, stated in the specification |
