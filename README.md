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
| Ingress with three class credit pools, legality checks, per-link class queues, a weighted deficit arbiter that charges grants beyond the deficit as debt and gives them to the class with the least debt, per-class TSB quotas and S0 reservations | built |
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
| Build options `AMO_EN` (home atomics), `ACC_EN` (word-owning accelerator caches; off, the directory keeps one owner per line in a 24-bit entry) and `PRED_EN` (owner prediction), six legal builds, a read-only `BUILD` register in `bbl_regs` and in `bbl_acc_cache` | built |

## Contents

| folder | contents |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, file lists `bbl_llc.f`, `bbl_mesi_tu.f`, `bbl_acc_cache.f`, shared definitions in `rtl/include/bbl_defs.vh` |
| `dv/` | SystemVerilog testbenches, bound SVA checkers (`dv/sva/`), unit tests (`dv/unit/`), system testbench (`dv/tb/`), covergroup monitors (`dv/cov/`), test inputs (`dv/tests/cases/`), mutant table (`dv/mutants/`) |
| `doc/` | `interface.rst` (ports, messages, protocol, registers), `microarchitecture.rst` (slice internals), `design_review.rst`, `coverage.rst` (how coverage is counted and what no test reaches) |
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
undriven and multiply driven nets), `make formal` (the TSB proof at four
entries and a bounded check of the 32-entry TSB), `make test` (unit and system
tests of the default build), the unit and system tests of the build with every
option off, and the CI sample of the mutant table, all in one pool of make jobs
that shares a ccache of the Verilator C++ objects, and closes with a line `N
passed, N failed`. Lint and elab cover `bbl_llc` in its six legal builds,
`bbl_acc_cache` with `PRED_EN` 0 and 1 and `bbl_mesi_tu`, and check that the
illegal build (`ACC_EN` 0 with `PRED_EN` 1) stops in each tool with its
message. The CI sample is the rows marked `ci` in `dv/mutants/mutants.tsv`, at
least one per unit test, chosen for a short build.

Outside CI:

| command | what it runs |
| --- | --- |
| `make mutants` | every row of the mutant table |
| `make test OPTIONS=NAME` | the unit and system tests of one build |
| `make test-options` | the release set (`dv/tb/tests_release.txt`) of the four builds that CI does not test |
| `make xinit` | every unit test and the first seed of each system test (two of `drf_random`) from random-reset seeds 11 and 23, with logs in `build/xinit/logs` |
| `make coverage` | the unit tests and one seed of each system test with line, toggle and functional coverage (covergroups are compiled only into this build), with a figure per unit and per covergroup and every bin not hit |
| `make model` | the rumur models |
| `make synth` | synthesis of the full-size `bbl_llc` |
| `make timing-units` | synthesis and timing of every unit alone |
| `make -C syn synth-flow`, `make -C syn floorplan` | the layout flow up to synthesis or the floorplan |
| `make -C syn profile` | cells and flops per module from a synthesis that keeps the hierarchy |
| `make pnr`, `make -C syn pnr-report` | one slice at 64 KiB through the OpenROAD flow for ASAP7, and its figures |

The builds that `OPTIONS` names are (`AMO_EN`, `ACC_EN`, `PRED_EN`):

| name | options | tested |
| --- | --- | --- |
| `default` | 1, 1, 1 | `make ci` |
| `off` | 0, 0, 0 | `make ci` |
| `no-amo` | 0, 1, 1 | `make test-options` |
| `no-pred` | 1, 1, 0 | `make test-options` |
| `no-amo-pred` | 0, 1, 0 | `make test-options` |
| `no-acc` | 1, 0, 0 | `make test-options` |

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
the builds take minutes. Unit testbenches are verilated without module inlining
(`-fno-inline`), so every module keeps a C++ class of its own and a mutant copy
recompiles only the classes its change touches. A change that alters a class
header, for example one that lets Verilator remove a signal that became
constant, still recompiles the whole testbench, because every generated file
includes every header. Note that the randomized cases of the `common`,
`mem_unit` and `mesi_tu` unit tests draw a different sequence without inlining,
with the same checks passing. The prerequisites of `ci-checks` list the two
system testbench builds, the unit builds and the proofs first, then the system
tests, the unit tests of the `off` build, the mutant sample, lint and elab. Note that GNU make with `-j` does not keep to that order once jobs wait
for their prerequisites. The system test dispatch forks each test, so that
Verilator emits every test as a function of its own rather than inlining the
whole suite into one process. Add a new system test to the dispatch in the same
way.

## Measured results

The figures from system tests were read from the logs of one `make ci` run of a clean clone of the final tree on six cores (`taskset -c 2-7`), in which every system test passed except the listed `tag_error_one_lookup`. The per-unit timing of `bbl_ingress` and `bbl_dir_pipe` was measured on the final RTL, that of `bbl_tsb` and `bbl_datapath` with the walk and the scrub, and that of the other units before the walk and the scrub were merged. The ten worst slice paths were measured before the atomics, counters, error injection, walk and scrub were added to the RTL.

| figure | measured | target | measured by |
| --- | --- | --- | --- |
| Shared-read hit latency, accepted to second response flit | 9 cycles | 10 | `make test-sys` (`perf_latency`) |
| Lookups per cycle of one slice, sixteen agents, all hits, 70.0% reads and 30.0% one-word writes in the window | 0.991 over 10,000 cycles | 0.85 | `make test-sys` (`perf_throughput`) |
| Class shares (CPU, CU, ACC), every class eligible at the slice arbiter for 10,000 cycles | 4:8:4 gives 24.98%, 50.02%, 24.99%; 1:14:1 gives 6.25%, 87.49%, 6.25%; 6:6:4 gives 37.50%, 37.50%, 25.00%; 1:12:3 gives 6.26%, 74.98%, 18.76%. The compute units were eligible in 99.94% of the 1:14:1 window (6 cycles held by a set in flight) and every other class in at least 99.99% | within 5% of each programmed share | `make test-sys` (`class_share`) |
| Longest wait of a class that is eligible in every cycle, in grants to the other classes | at most 22 at 1:14:1 (CPU and ACC), 21 at 1:12:3 (CPU), 6 at 4:8:4 and 6:6:4 | the bound in `doc/interface.rst` (13,148 for CPU and ACC at 1:14:1) | `make test-sys` (`class_share`) |
| CPU 99.9th-percentile miss latency, 1,200 misses per run, eight CUs keeping slice 0's CU pool backlogged in every cycle | unloaded 55 cycles; under a hit flood 81 (1.47x); under a miss flood 61 (1.11x) | 4x | `make test-sys` (`quota_flood`) |
| ReqV progress, two MESI writers on one line | limit 2: at most 2 nacked rounds, 145 escalations; limit 8: at most 8 nacked rounds, 129 escalations | limit + 1 | `make test-sys` (`reader_progress`) |
| Back-to-back atomics to one word | one per 9.0 cycles | one per 24 cycles | `make test-sys` (`amo_rate`) |
| Atomics to different lines of one slice | 0.500 per cycle | 0.33 per cycle | `make test-sys` (`amo_rate`) |
| Protocol model, two words, three agents, one home | 4,984,199 states, no error | passes | `make model` |
| Pipeline model, one set, two ways, three lines | 963,484 states, no error | passes | `make model` |
| TSB serialization, ack counting and wake order, 4 entries | unbounded proof (abc pdr) passes | passes | `make formal` |
| Time of the TSB proof inside a CI run on 2 cores (`taskset -c 0,1`) | passed 103 s after the run started | fits in the CI time | `make ci` (`make formal`) |
| CI run of a clean clone of the final tree on 6 cores (`taskset -c 2-7`, `.ci/run`, empty compiler cache and HOME, beside the 2-core run below) | passed in 1,706 s (81 checks passed, 0 failed, 1 listed known failure); formal at 287 s, lint and elab at 536 s, system testbench built at 570 s, system tests done at 723 s, mutants done at 1,705 s | 60 min on 2 cores | `make ci` |
| CI run of a clean clone of the final tree on 2 cores (`taskset -c 0,1`, `.ci/run`, empty compiler cache and HOME, beside the 6-core run above) | still running when last read at 71 min, so the whole time was not measured and is over 60 min. Formal passed at 19.5 min, every system test was done at 27 min and every unit test at 31 min; at 71 min 41 of 55 mutant rows were decided (every one killed), and lint, elab, the proof rows (M16, M20, M21, M27, M28), M06 and the last slice mutants were left | 60 min for the whole run | `make ci` |
| Testbench build and run per mutant in an earlier 2-core run, with the compiler cache of the unit builds | `slice`, 9 mutants, built in 134 s on average (677 s at most) and ran 43 s. `acc_cache`, 9 mutants, built in 48 s on average (236 s at most) and ran 7 s. `mesi_tu`, 3 mutants, built in 17 s on average (18 s at most) and ran 2 s. `regs`, 4 mutants, built in 10 s on average (12 s at most) and ran 1 s. `common`, 1 mutant, built in 18 s and ran 1 s. `mem_unit`, 1 mutant, built in 7 s and ran 0 s. | fits in the CI time | `make mutants-ci` |
| Slice unit testbench built alone with 2 jobs on the shared machine, with and without inlining | Verilator 35 to 100 s depending on load. Cold compile 284 s inlined and 469 s without inlining, measured at different loads. The unmutated testbench gives the same log both ways | fits in the CI time | `make test-unit-slice` |
| Generated C++ that a slice mutant changes (M13, M32, M38, M45, M50 and M06, Verilator only) | without inlining, M13, M32, M45 and M50 change one file of 14 to 164 kB and nothing else, against one to three files of 1.4 to 2.8 MB inlined; M38 changes 21 class headers without inlining and one header inlined, and M06 recompiled the whole testbench in both builds (395 s inlined) | a mutant recompiles only what it changes | `scripts/mutants.sh one` |
| System testbench build with 2 jobs, generated C++ at `-O0` | largest generated file 12.9 MB, down from 134 MB in one function; compiler peak 1.8 GB, down from 8.3 GB; Verilator 189 s, then 755 s of compiler time in 522 s on the shared machine, with part of the objects in the compiler cache | fits in the CI time | `make sys-build` |
| System tests before and after the forked dispatch (14 tests, among them `drf_random`, `drf_stress`, `perf_latency`, `perf_throughput`, `quota_flood`, `class_share` and `reader_progress`) | every log identical apart from Verilator's closing time lines | identical | `make sys-<test>` |
| Line and branch coverage of the RTL, nine unit tests and 49 system tests (the first seed of each of the 51 system tests, without the two that were listed known failures when this was measured), per unit in the table below | 98.6% (1,958 of 1,985 points, 12 excluded with their reason); toggle 96.9% (126,026 of 130,092); cover properties 7 of 7 | 90% of lines and branches | `make coverage` |
| Time of `make coverage` with `-j2 JOBS=2` on the shared machine (load average 17.7 on eight cores when read during the first run) | 46.8 min with a cold compiler cache, of which the system testbench build took 22.2 min; 23.6 min in a second run with the compiler cache warm (system testbench build 3.6 min), with the same figures | 30 min for the whole CI run once coverage joins it | `make coverage` |
| Cells of one 64 KiB slice after synthesis | 124,630 (13,850 flops, 136 register files and SRAMs) | 60,000 for one slice (40,000 for a whole-block layout) | `make -C syn synth-flow` |
| Worst setup slack per unit, slow corner, 2,604 ps, before placement | every unit meets it; the least is `bbl_acc_cache` at +239 ps | 0 | `make timing-units` |
| Mutants, 55 rows (M01 to M56, M12 retired), all in the CI set | in the six-core CI run of the final tree: 50 killed, M21 and M28 proved equivalent by eqy, M20 proved equivalent from reset by abc pdr, M16 surviving and waived as equivalent, M27 surviving (listed in `dv/known_failures.txt`). M41 is killed by the `scrub_from_agent_zero` assertion of the scrub checker | 30 killed or proved equivalent, at most two waived | `make mutants-ci`, and `scripts/mutants.sh one` for single rows |

Timing figures come from synthesis with ideal clocks and no wires. No layout has been run, the fast corner and hold have not been checked, and the full-size `bbl_llc` has not been timed.

The coverage of each unit from every unit test and the system tests, measured
by `make coverage`, is below. The line figure counts Verilator's line and
branch points. `class_share` and `release_during_predicted_write`, both listed
known failures when this was measured, stopped the testbench before it wrote
coverage data and are not included. The RTL has not changed since, but the
reworked `release_during_predicted_write` and the new accelerator cache unit
case have not been run with coverage. The lines and branches that no test reaches are listed with their
reasons in `doc/coverage.rst`.

| unit | line and branch | toggle | cover properties |
| --- | --- | --- | --- |
| `acc_cache` | 97.2% (620 of 638) | 98.2% (28,624 of 29,138) | none |
| `common` | 100.0% (76 of 76) | 95.8% (11,595 of 12,104) | 2 hit, 0 missed |
| `datapath` | 100.0% (141 of 141) | 99.7% (8,956 of 8,986) | none |
| `fwd_engine` | 100.0% (40 of 40) | 99.3% (2,876 of 2,896) | none |
| `mem_unit` | 100.0% (152 of 152) | 97.1% (10,848 of 11,168) | 4 hit, 0 missed |
| `mesi_tu` | 99.1% (221 of 223) | 98.6% (7,313 of 7,416) | none |
| `regs` | 100.0% (154 of 154) | 92.4% (11,742 of 12,706) | none |
| `slice` | 98.5% (446 of 453) | 97.5% (26,170 of 26,834) | 1 hit, 0 missed |
| `tsb` | 100.0% (108 of 108) | 99.6% (14,763 of 14,824) | none |
| other RTL files (`bbl_llc.v`) | no line points | 78.1% (3,139 of 4,020) | none |

Each unit is synthesized and timed alone at the layout sizes by `make timing-units`:

| unit | cells | flops | worst setup slack | worst path |
| --- | --- | --- | --- | --- |
| `bbl_ingress` (timed again with the least-debt choice of the arbiter) | 15,232 | 2,879 | +928 ps | `s_req_flit[59]` to `illegal_pulse` |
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
| `tag_error_one_lookup` fails and is listed in `dv/known_failures.txt`: none of its six rounds gets a single and a double tag flip into one set before a lookup reads them, so the case of one lookup finding both errors is not judged at the top level (the slice unit test covers it) | a tag is written by the miss's own pass, which reads the set first, so with one injection armed at a time the stimulus may be unable to reach the case |
| `mixed_soak` compares only LOOKUPS, FORWARDS and ERRORS exactly and HITS plus MISSES against LOOKUPS; it prints HITS, MISSES and RETRIES per class without checking them, and its ERRORS counters stay zero | the reference model leaves many lookups undecided under this load (for example 792 of one class's lookups in one slice), so it cannot count hits, misses and retries exactly |
| A store to a line whose write-out from the accelerator cache is still in flight waits at the head of the datapath queue and holds every younger request of that accelerator until the write and all its re-sends are acknowledged; the throughput cost is not measured | one line never has two writes outstanding, which keeps the write order per word |
| Mutant M27 survives the accelerator cache unit test and is listed in `dv/known_failures.txt`. It is equivalent in the cache by reasoning, and the `replacement_written` assertion checks the invariant that the reasoning rests on, but no proof has finished | at the `bbl_acc_array` ports the mutant differs right after reset, so a proof must include the lookup that reads the bits, and a from-reset abc pdr proof of the array with the issue, lookup and epoch units at two sets has not finished |
| `.ci/run` does not finish within 60 minutes on 2 cores. The run of the final tree had decided 41 of 55 mutant rows at 71 min, after every system and unit test had passed by 31 min | mutants that change a generated class header still recompile their whole unit testbench (M48 and M49 of `bbl_protocol.v` took 444 to 588 s each on six cores, M06 677 s in an earlier run), Verilator alone takes 35 to 100 s per slice mutant, and the unit testbenches without inlining take longer to build cold. Two attempts were made (the forked system test dispatch with small mutant copies, then unit testbenches without inlining); mutant schemata or a cheaper slice testbench for mutants are not tried |
| M20 is proved equivalent by Yosys and abc pdr from reset, not by eqy or mcy | eqy's sequential strategy starts the mutated copy from an arbitrary state, so it cannot use the reset that makes the change invisible |
| The forwards of a maintenance walk carry requester 0, so the per-class FORWARDS counter counts them for the class of agent 0 (the CPU class after reset), as the specification states; the counter model does not model walk forwards or tag-error replays | a walk pass has no requester of its own, and the counters read the requester from the forward header |
| A ReqO to a fatal line is answered RspO but the ownership is not recorded, so the agent's later write-back is dropped with the line's other writes | follows the rule that writes to a fatal line are dropped |
| `class_share` keeps every class at the slice arbiter only with a stimulus built for it. Each agent reads its own four sets, the compute units read single words, and every fourth compute-unit request is an AMOADD whose write pass holds lookups back. With whole-line reads from every class, the two response links limit the slice and the compute units are often left with requests for the full link only. With sets shared between agents, a set in flight holds their head in about one cycle in ten. Either way the CPU and accelerator shares at 1:14:1 leave their band | the arbiter is work-conserving, so a cycle in which the heavy class cannot go is given to a class in debt, and the band of a class of weight 1 at 1:14:1 is only 31 lookups in 10,000 cycles |
| `make pnr` has not been run. One 64 KiB slice synthesizes to 124,630 cells (13,850 flops), over the 60,000 cells that a layout here can route in 24 GB and over the 40,000 cells for a whole-block layout | after the forward-engine queue and the TSB's offered fields moved into register files, most of what is left is logic: the TSB's per-entry address compares and age matrix, the directory pipeline, the data path and ingress |
| The ten worst slice paths in the results were measured before the atomics, the forwarded write-through, the counters, the error injection, the walk and the scrub were added, and have not been repeated | the floorplan step alone takes about 37 minutes |
| `make synth` of the full-size `bbl_llc` runs without ABC and reports generic cells only; the full-size design is not timed | ABC did not finish within 50 minutes |
| `bbl_acc_cache` has a NOR2 driving 34 loads (1,071 ps before buffering) in its timing report; its +239 ps slack is before placement | no wire delay or buffering is modelled before placement |
| `bbl_dir_pipe.v` is still 1,158 lines (433 of declarations, 424 of logic and 151 of port connections) after the way choice (`bbl_dir_way_choice.v`) and the set hazard (`bbl_dir_set_hazard.v`) were split out | the S2 to S4 stages share the operation and stage registers, so a further part would take most of them as ports, and mutant rows M13, M40 and M45 to M47 name lines there |
| `make coverage` is not part of `make ci`. With a cold compiler cache its run alone takes longer than the half hour that the whole CI run aims at (see the results) | the coverage build of the system testbench shares no objects with the build that `make test` uses |
| The accelerator cache predicts owners only from the configuration word | a hardware owner predictor is later work |
| The accelerator cache serves one miss per line at a time | design limit, stated in the specification |
