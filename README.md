# Babbler-LLC

Babbler-LLC is a four-slice, 2 MiB, 16-way shared last-level cache and home
node. It keeps sixteen agents coherent at 32-bit word granularity across three
coherence styles: MESI CPU clusters behind a translation unit, write-through
compute units, and word-owning accelerators with their own cache. The
protocol is the heterogeneous protocol of "Hardware Implementation and
Evaluation of the Spandex Cache Coherence Protocol" with this project's own
encodings. This is release 1.0, which the `BUILD` register of `bbl_regs` and
of `bbl_acc_cache` reports. Release 1.0 has not yet passed the layout and the
netlist checks that a release needs (see Known issues).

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
| 32-entry TSB with per-line and per-set waiters, age-ordered wakeup through a registered wake pick, exact ack counting and a response sink that never stalls | built |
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
| Every output of `bbl_llc`, `bbl_slice`, `bbl_mesi_tu` and `bbl_acc_cache` driven from a flop, the link ready levels included; a partner's ready level is registered before it gates a send or a credit | built |
| Arrays of eight entries or fewer in flops, larger ones in ASAP7 register files and SRAMs behind the RAM wrappers; the accelerator cache queues request headers with a buffer index, not whole flits | built |
| Build options `AMO_EN` (home atomics), `ACC_EN` (word-owning accelerator caches; off, the directory keeps one owner per line in a 24-bit entry) and `PRED_EN` (owner prediction), six legal builds, a read-only `BUILD` register in `bbl_regs` and in `bbl_acc_cache` | built |

## Contents

| folder | contents |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, file lists `bbl_llc.f`, `bbl_mesi_tu.f`, `bbl_acc_cache.f`, shared definitions in `rtl/include/bbl_defs.vh` |
| `dv/` | SystemVerilog testbenches, bound SVA checkers (`dv/sva/`), unit tests (`dv/unit/`), system testbench (`dv/tb/`), netlist tests (`dv/gate/`), covergroup monitors (`dv/cov/`), test inputs (`dv/tests/cases/`), mutant table (`dv/mutants/`) |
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
undriven and multiply driven nets), `make formal-ci` (the unbounded TSB proof
at four entries), `make test` (unit and system tests of the default build), the
unit and system tests of the build with every option off, and every row of the
mutant table, all in one pool of make jobs that shares a ccache of the
Verilator C++ objects, and closes with a line `N passed, N failed`. The system
testbench binds every checker of `dv/sva` to every instance (233 checkers in
the default build, 145 in `off`), and it and the slice unit testbench build the
arrays from the project's macro models (`dv/unit/common/fake*.sv`), which give
random read data in a cycle after no read. Lint and elab cover `bbl_llc` in its six legal builds,
`bbl_acc_cache` with `PRED_EN` 0 and 1 and `bbl_mesi_tu`, and check that the
illegal build (`ACC_EN` 0 with `PRED_EN` 1) stops in each tool with its
message.

The bounded check of the 32-entry TSB (`formal/tsb/bbl_tsb_bmc.sby`) is left
out of CI to keep a 2-core run within its hour, because it takes about four
minutes of one core. Run `make formal` for both proofs. Its last result is in
the table of measured results: it passed at depth 12 in 239 s of one core.

Outside CI:

| command | what it runs |
| --- | --- |
| `make test OPTIONS=NAME` | the unit and system tests of one build |
| `make test-options` | the release set (`dv/tb/tests_release.txt`) of the four builds that CI does not test |
| `make xinit` | every unit test and the first seed of each system test (two of `drf_random`) of the default and `off` builds from random-reset seeds 11 and 23, with logs in `build/xinit/logs` |
| `make coverage` | the unit tests and one seed of each system test with line, toggle and functional coverage (covergroups are compiled only into this build), with a figure per unit and per covergroup and every bin not hit |
| `make model` | the rumur models |
| `make synth` | synthesis of the full-size `bbl_llc` in the layout flow, timed before placement |
| `make gate` | the flow's netlists of `bbl_llc` (64 KiB slices), `bbl_mesi_tu` and `bbl_acc_cache`: one system test on the netlists in Verilator, and a reset check from unknown state in Icarus |
| `make timing-units` | synthesis and timing of every unit alone |
| `make -C syn synth-flow`, `make -C syn floorplan` | the layout flow up to synthesis or the floorplan |
| `make -C syn profile` | cells and flops per module from a synthesis that keeps the hierarchy |
| `make pnr`, `make -C syn pnr-report` | the layout, unit by unit, through the OpenROAD flow for ASAP7, and one row of figures per unit |
| `make -C syn floorplan` | the whole 64 KiB slice and the whole accelerator cache, floorplanned and timed before placement |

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

### Mutants

The mutant table `dv/mutants/mutants.tsv` lists one-line faults planted on
purpose to show that the tests find them. `make mutants` runs every row, and
`make ci` runs it too. The rows of one unit test share one copy of the tree
under `build/mutants`. `scripts/mutants_apply.py` writes the statement that
holds each row's line into that copy twice, as drawn and as mutated, and
selects one at run time by the environment variable `BBL_MUTANT` (read through
Verilator's `$c`). The copy is built once and must pass its unit test with no
row selected before any of its rows runs. A row whose change the select cannot
carry gets a copy and a build of its own; today that is M79, which changes a
generate condition. The product's files are never changed.

A row runs its unit test, which stops at its first failing check, and that
check kills the row. A row may name the unit test of another build, such as
`off/unit/slice` for logic that only the `off` build generates. A row whose
test runs past 300 s counts as timed out, and one whose copy does not build
counts as no build. Neither is ever counted as killed. Every row named in
`dv/mutants/equivalent.tsv` also has a proof. It runs on a copy of the tree of
its own with that row applied (`build/mutants/proof-ID`) and needs no
testbench, so CI starts the proofs first, in the order of that file. A row
counts as proved equivalent only when its test passes and its proof passes.
The proofs are:

- eqy at the module ports, for a combinational change.
- A proof from reset, for a changed reset value. Both copies are reset, state
  without a reset starts at zero in both, and abc (`dprove`, then `pdr`) must
  show that every like-named signal stays equal, with the mutated register
  compared only while the guard given in the table holds, bit by bit when the
  guard is as wide as the register.
- A SymbiYosys proof in `formal/mutants/`, which is copied into the proof's
  copy of the tree and reads the mutated RTL there.

Rows M84 to M86 put back three faults that earlier versions of the table held
and then replaced. The first M12 turned `s4_data_en && !s4_data_we` into `||`
in the data path's S5 read capture and was waived as equivalent; when that
line was rewritten for the atomics, the row was redrawn as a different fault on
the new line, which is M31. M84 is the first M12's mutated condition on the
line that now does the capture, and it is proved equivalent. The first M38
(the walk's way pick takes retired ways when the command is not an
invalidate) and the first M40 (the victim choice no longer treats fatal ways
as broken) were replaced by hand with the faults that are M38 and M40 today.
M85 and M86 are those first faults on the lines that now do those jobs, and
both are killed. A second M38, on an `index >= start_way` term of the pick,
was killed while it was in the table, and that term left the design when the
pick was changed to one way per pass, so it has no line to return to. Other
rows kept their fault when their line was rewritten (M35, M71 and M72) or
reformatted (M39 and M69), and rows drawn on parallel branches were
renumbered when those branches merged (the scrub rows to M41 to M49, the
arbiter and link-queue rows to M50 to M56, and later rows to M75 to M78).

`dv/mutants/waived.tsv` may waive at most two survivors, each with its reason.
A survivor passes only when it is waived or listed in `dv/known_failures.txt`,
and a time-out only when it is listed there. The step closes with one line per row and a count of
rows killed, proved, waived, listed and not run.

Every testbench is compiled at `-O0`, because the tests run for seconds while
the builds take minutes. The one exception is the shared mutant copy of a unit
test with more than twenty rows (today the slice's), whose evaluation code is
compiled at `-O1`: on the tree before the macro models, its build took 565 s
of CPU in a 2-core CI run against 227 s for the unit build at `-O0`, the slice
unit test ran in 3.0 s of CPU instead of 62 s, and its 36 guarded rows ran in
106 s together. Unit testbenches are verilated without module inlining
(`-fno-inline`). A shared copy takes from the compiler cache only the objects
whose class headers its select leaves unchanged, because every generated file
includes every header through the precompiled header, so a shared copy does
not wait for the product's build of its test. Note that the randomized cases
of the `common`, `mem_unit` and `mesi_tu` unit tests draw a different sequence
without inlining, with the same checks passing.

Each testbench is compiled in a few large units (`--output-groups`: 16 for the
system testbench, 32 for the slice's unit testbench and 8 for the others). The
fast precompiled header is built first, so its slow twin, the same command at
`-O0`, comes from the cache with the same bytes.

The prerequisites of `ci-checks` start the longest jobs first: the proof of
M59, the two system testbench builds and the slice's shared copy, then the
other proofs, the unit builds, the `off` build's units, the TSB proof and the
other shared copies, then the system tests that run for minutes (`SYS_LONG` in
the Makefile), the mutant rows, the other system tests, lint and elab. Note
that GNU make with `-j` does not keep to that order once jobs wait for their
prerequisites. Every target is secondary (`.SECONDARY`), and GNU make 4.4
starts a missing secondary target made by a pattern rule only after the
explicit ones, so `.NOTINTERMEDIATE` lists every pattern target that must
start early. The system test dispatch forks each test, so that
Verilator emits every test as a function of its own rather than inlining the
whole suite into one process. Add a new system test to the dispatch in the same
way.

## Measured results

The figures from system tests were read from the logs of the 4-core `.ci/run` of a clean clone of the final tree in the table below, in which every check passed and the one failure was the listed `tag_error_one_lookup`. Figures that a row marks as measured on an earlier tree were not repeated on the final one.

| figure | measured | target | measured by |
| --- | --- | --- | --- |
| Shared-read hit latency, accepted to second response flit | 9 cycles | 10 | `make test-sys` (`perf_latency`) |
| Lookups per cycle of one slice, sixteen agents, all hits, 70.0% reads and 30.0% one-word writes in the window | 0.991 over 10,000 cycles | 0.85 | `make test-sys` (`perf_throughput`) |
| Class shares (CPU, CU, ACC), every class eligible at the slice arbiter for 10,000 cycles | 4:8:4 gives 25.01%, 50.00%, 24.99%; 1:14:1 gives 6.25%, 87.50%, 6.25%; 6:6:4 gives 37.51%, 37.51%, 24.99%; 1:12:3 gives 6.26%, 74.99%, 18.75%. The compute units were eligible in 99.93% of the 1:14:1 and 1:12:3 windows (7 cycles held by a set in flight) and every other class in at least 99.99% | within 5% of each programmed share | `make test-sys` (`class_share`) |
| Longest wait of a class that is eligible in every cycle, in grants to the other classes | at most 25 at 1:14:1 (CPU and ACC), 18 at 1:12:3 (CPU), 6 at 4:8:4 and 6:6:4 | the bound in `doc/interface.rst` (13,148 for CPU and ACC at 1:14:1) | `make test-sys` (`class_share`) |
| CPU 99.9th-percentile miss latency, 1,200 misses per run, eight CUs keeping slice 0's CU pool backlogged in every cycle | unloaded 55 cycles; under a hit flood 81 (1.47x); under a miss flood 61 (1.11x) | 4x | `make test-sys` (`quota_flood`) |
| ReqV progress, four MESI writers on one line and accelerator 12 reading it | default build: limit 2, at most 2 nacked rounds and 144 escalations over 144 reads; limit 8, at most 8 nacked rounds and 146 escalations over 146 reads. `off` build, write-through reader escalating to ReqS: limit 2, at most 2 nacked rounds and 114 escalations over 150 reads; limit 8, at most 8 nacked rounds and 49 escalations over 150 reads | limit + 1 | `make test-sys`, `make test OPTIONS=off` (`reader_progress`) |
| Back-to-back atomics to one word | one per 9.0 cycles | one per 24 cycles | `make test-sys` (`amo_rate`) |
| Atomics to different lines of one slice | 0.500 per cycle | 0.33 per cycle | `make test-sys` (`amo_rate`) |
| Protocol model, two words, three agents, one home | 4,984,199 states, no error | passes | `make model` |
| Pipeline model, one set, two ways, three lines | 963,484 states, no error | passes | `make model` |
| TSB serialization, ack counting and wake order, 4 entries | unbounded proof (abc pdr) passes | passes | `make formal` (`formal/tsb/bbl_tsb.sby`) |
| The same properties on the 32-entry TSB | bounded check passes at depth 12, in 239 s of one core in the 4-core CI run; the bound of six cycles on a DONE offer is not reached within 12 steps, so that property is vacuous at this depth | passes | `make formal` (`formal/tsb/bbl_tsb_bmc.sby`) |
| Time of the proofs inside a CI run on 2 cores (`taskset -c 0,1`), when CI still ran both | the four-entry proof took 108 s and the bounded 32-entry check 253 s; both had passed 1,620 s after the run started. CI now runs the four-entry proof only | fits in the CI time | `make formal-ci`, `make formal` |
| CI run of a clean clone of the final tree on 4 cores (`taskset -c 2-5`, `.ci/run`, empty compiler cache and HOME, beside the 2-core run below, a layout run on two other cores and, for its first 30 minutes, testbench builds and system tests on the same cores) | passed in 3,680 s (124 checks passed, 0 failed, 1 listed known failure), with the whole mutant table: proofs done at 1,723 s, system testbench built at 1,973 s, `off` system testbench at 1,964 s, unit tests at 2,152 s, system tests at 3,001 s, lint and elab at 3,409 s, `off` tests at 3,544 s, mutant table at 3,678 s | 60 min on 2 cores | `make ci` |
| CI run of a clean clone of the final tree on 2 cores (`taskset -c 0,1`, `.ci/run`, empty compiler cache and HOME, beside the 4-core run above and a layout run) | not finished when these figures were taken: after 70 minutes both system testbenches and every default unit testbench were built (2,044 s and 632 s for the slice), 95 checks had passed and the mutant copies of the slice were still to build | 60 min on 2 cores | `make ci` |
| Slice unit testbench built alone with 2 jobs on the shared machine, with and without inlining | Verilator 35 to 100 s depending on load. Cold compile 284 s inlined and 469 s without inlining, measured at different loads. The unmutated testbench gives the same log both ways | fits in the CI time | `make test-unit-slice` |
| System testbench build with 2 jobs, generated C++ at `-O0` | largest generated file 12.9 MB, down from 134 MB in one function; compiler peak 1.8 GB, down from 8.3 GB; Verilator 189 s, then 755 s of compiler time in 522 s on the shared machine, with part of the objects in the compiler cache | fits in the CI time | `make sys-build` |
| System tests before and after the forked dispatch (14 tests, among them `drf_random`, `drf_stress`, `perf_latency`, `perf_throughput`, `quota_flood`, `class_share` and `reader_progress`) | every log identical apart from Verilator's closing time lines | identical | `make sys-<test>` |
| Line and branch coverage of the final RTL before the release number, the flush fix and the load queue's response match, nine unit tests and the first seed of each system test with `mixed_soak` 103 (67 of 70 runs: the listed `tag_error_one_lookup` writes no data, and `reader_progress` and `flush_under_traffic` reached the 1,200 s limit of a run) | 98.5% (2,022 of 2,053 points, 12 excluded with their reason); toggle 97.1% (136,987 of 141,126); cover properties 7 of 7 | 90% of lines and branches | `make coverage` |
| Covergroup bins of the same runs (16 covergroups on home decisions, the TSB, errors, walks, atomics, the translation unit and the accelerator cache) | 449 of 523 hit; every bin not hit is listed with its reason in `doc/coverage.rst`. Four more (`invalidate_x_fatal_x_held` and three `reserved_x_open`) were hit by `walk_fatal_held` and `tsb_reserved` in a coverage build of their own and are not counted | every bin hit or listed | `make coverage` |
| Time of `make coverage` with `-j2 JOBS=2` on the shared machine (load average 17 to 32 on eight cores) | 5,939 s with a cold compiler cache, of which the system testbench build took 2,040 s, at a peak of 2.85 GB | 30 min for the whole CI run once coverage joins it | `make coverage` |
| Cells of one 64 KiB slice of the default build after synthesis | 84,135 (9,614 flops, 139 register files and SRAMs); 108,562 before the area work on the TSB, ingress, data path and directory pipeline, and 141,186 before any area work | 70,000, the size that routes flat in 24 GB | `make -C syn synth-flow` |
| One 64 KiB slice of the default and the `off` build | default 84,135 cells, 9,614 flops, 139 macros, directory 110,592 bits (1,024 x 108); `off` 74,596 cells, 8,792 flops, 116 macros, directory 30,720 bits (1,024 x 30). Synthesis took 1,471 s and 1,614 s on the shared machine, at a peak of 0.51 GB and 0.48 GB | none | `make -C syn synth-flow` with the options in `VERILOG_TOP_PARAMS` |
| Worst setup slack per unit, slow corner, 2,604 ps, before placement | every unit meets it; the least is `bbl_acc_cache` at +289 ps and `bbl_dir_pipe` at +353 ps | 0 | `make timing-units` |
| Cells of the agent units | `bbl_acc_cache` 59,461 (7,120 flops), `bbl_mesi_tu` 19,578 (3,375 flops) | 70,000 and 25,000 | `make timing-units` |
| Mutants, 85 rows (M01 to M86; M12 unused since its row became M31) | In `make -j4 mutants` on the final tree, with the unit builds already in the compiler cache, on the shared machine: 76 killed, 8 proved equivalent (M16, M20 and M67 from reset by abc dprove; M21 and M28 by eqy; M27, M59 and M84 by SymbiYosys), M62 surviving and waived, none timed out or not run, in 28.5 min and 4,260 s of CPU; the M59 proof alone took 683 s. M58 is killed by the walk checker's `drain_mask_live`, M85 and M86 by the slice unit test, M83 by the `off` build's slice unit test and M79 in a copy of its own. The 4-core CI run gave the same counts. | every row killed or proved equivalent, at most two waived | `make mutants`, run by `make ci` |
| Unit and system tests of the default and `off` builds from random-reset seeds 11 and 23, final RTL before the release number, the flush fix and the longer `flush_under_traffic` | whole run finished in 5,167 s with `-j2` after the two system testbenches were built one after the other (853 s and 867 s). Unit runs: 22 judged, 20 pass; the slice unit test fails at seed 11 in both builds and passes at seeds 7 and 23. System runs: default 56 judged and 54 pass at each seed, `off` 10 judged and 8 pass at each seed. The system failures (`tag_error_one_lookup` and `flush_under_traffic` in the default build, `reader_progress` and `flush_under_traffic` in `off`) fail the same way at the default reset seed. The last three were testbench faults, since fixed (the second walk of `flush_under_traffic` waited for a phase that never came, and the progress model joined two reads of one word by a write-through agent into one chain); those runs were not repeated from random reset | every run passes | `make xinit` |
| Release set of the four builds that CI does not test (`drf_random` 1, `illegal_requests`, `registers`, `error_single` in `no-amo`, `no-pred`, `no-amo-pred` and `no-acc`), final RTL before the release number and the flush fix | 16 of 16 pass; each system testbench was built alone with 2 jobs on the shared machine, in 1,246 s (`no-amo`), 1,294 s (`no-pred`), 1,440 s (`no-amo-pred`) and 971 s (`no-acc`), and the whole run took 5,085 s | every test passes | `make JOBS=2 test-options` |
| Layout of one 64 KiB slice of the final RTL (84,135 cells), flat, 2,604 ps, 4 um macro halo, under a 15 GB memory limit on two cores, beside the CI runs above | reached the timing repair after global routing: global placement 28 min at 2.6 GB, clock tree synthesis 37 min at 2.2 GB, after which 199 endpoints still failed setup and 5,400 failed hold; global routing cleared its overflow, and its timing repair stood at -388 ps worst setup slack, at output ports (`m_axi_araddr`, `data_err_addr`), when these figures were taken. Detailed routing, DRC and the corner report were not reached | every net routed, no DRC violations, no negative slack | `make pnr` |
| Layout of one 64 KiB slice of the final RTL without the generate blocks of the atomic logic and the load queue's response match (84,853 cells), flat, 2,604 ps, 4 um macro halo, under a 15 GB memory limit on two cores | reached global routing: synthesis 9 min, floorplan with macro placement and power grid 12 min, global placement 22 min at 2.6 GB, resizing and detailed placement 8 min at 1.8 GB, clock tree synthesis 53 min at 2.3 GB. After detailed placement 247 endpoints failed setup (worst -262 ps, from the TSB's retire register file through the wake compares to `tsb.fields_bypass_reg`). After clock tree synthesis and repair, setup -109 ps (176 endpoints, worst at `m_fwd_flit` outputs, TNS -5.4 ns) and hold -189 ps (353 endpoints, worst into the write data of the forward engine's job queue register file), with a clock skew of 444 ps between flops and register-file macros | every net routed, no DRC violation, no negative setup or hold slack at either corner | `make pnr`, `make -C syn pnr-report` |
| Layout of one 64 KiB slice of the RTL before the area work and the build options (141,186 cells), flat, 2,604 ps, under an 11 GB memory limit | stopped in clock tree synthesis when detailed placement could not place one of 10,283 hold buffers; setup -579 ps after repair, at output ports timed against an ideal clock, and hold -1,011 ps at the ingress register files | every net routed, no DRC violation, no negative setup or hold slack at either corner | `make pnr` |

The unit timing figures below come from synthesis with ideal clocks and no wires. The two layout runs are the rows above, and the full-size `bbl_llc` has not been timed.

The coverage of each unit below comes from the same run of `make coverage`.
The line figure counts Verilator's line and branch points. The lines and
branches that no test reaches are listed with their reasons in
`doc/coverage.rst`.

| unit | line and branch | toggle | cover properties |
| --- | --- | --- | --- |
| `acc_cache` | 97.1% (643 of 662) | 98.1% (28,653 of 29,212) | none |
| `common` | 100.0% (74 of 74) | 95.9% (15,784 of 16,456) | 2 hit, 0 missed |
| `datapath` | 100.0% (137 of 137) | 99.9% (10,527 of 10,540) | none |
| `fwd_engine` | 100.0% (45 of 45) | 99.3% (3,018 of 3,038) | none |
| `mem_unit` | 100.0% (152 of 152) | 97.1% (10,848 of 11,168) | 4 hit, 0 missed |
| `mesi_tu` | 99.1% (219 of 221) | 98.9% (6,826 of 6,902) | none |
| `regs` | 100.0% (155 of 155) | 93.6% (11,894 of 12,706) | none |
| `slice` | 98.0% (489 of 499) | 97.2% (27,618 of 28,414) | 1 hit, 0 missed |
| `tsb` | 100.0% (108 of 108) | 99.0% (18,492 of 18,670) | none |
| other RTL files (`bbl_llc.v`) | no line points | 82.8% (3,327 of 4,020) | none |

Each unit is synthesized and timed alone at the layout sizes by `make timing-units`:

| unit | cells | flops | worst setup slack | worst path |
| --- | --- | --- | --- | --- |
| `bbl_ingress` | 4,964 | 712 | +977 ps | `s_req_flit[55]` to `illegal_pulse` |
| `bbl_dir_pipe` | 18,432 | 1,164 | +353 ps | `ways_cu[0]` to `s2_way_reg[3]` |
| `bbl_tsb` | 31,672 | 4,243 | +792 ps | `s4_tsb_idx[4]` to `fields_bypass_reg[106]` |
| `bbl_fwd_engine` | 2,169 | 194 | +849 ps | job queue register file to `m_fwd_flit[100]` |
| `bbl_datapath` | 19,034 | 1,672 | +760 ps | `s4_scrub_write` to `inject_applied` |
| `bbl_mem_unit` | 11,133 | 1,583 | +687 ps | `s4_wb_addr[31]` to `u_wb_buffer.rd_slot_reg[2]` |
| `bbl_mesi_tu` | 19,578 | 3,375 | +1,177 ps | `u_mshr.entry_gen[1].state_reg[0]` to `u_mshr.entry_gen[3].def_valid_reg` |
| `bbl_acc_cache` (timed alone after its response match moved off the MSHR index) | 59,461 | 7,120 | +289 ps | `array.plru_set[4]` to `array.merge_mask_reg[10]` |

The whole run took 1,162 s with two units at a time on the shared machine.
Cells count each macro as one cell, and flops leave out the register files.
The margin of one path class moves by about 100 ps between runs of the same
RTL: `bbl_acc_cache` gave -3 ps and +127 ps on its response match (from the
response index through the MSHR's outstanding words to the load queue's
status) before that match was changed to select the outstanding word by each
load's own MSHR and word, which left the path +1,434 ps.

The whole 64 KiB slice, floorplanned in the layout run (`make pnr`) and timed
before placement with ideal clocks and wires, has these ten worst endpoints.
That RTL is the final one without the generate blocks of the atomic logic and
the load queue's response match, which the unit timing above covers.

| startpoint | endpoint | setup slack |
| --- | --- | --- |
| `ways_cu[2]` | `dir_pipe.s2_way_reg[0]` | +459 ps |
| `ways_cu[2]` | `dir_pipe.s2_way_reg[2]` | +484 ps |
| `tsb.state_reg[13]` | `tsb.fields_bypass_reg` bits 29, 39 and 75 | +489 ps |
| `tsb.state_reg[13]` | `tsb.fields_bypass_reg` bits 30, 38, 46, 47 and 74 | +490 ps |

The worst path to an output port is +499 ps, from the forward engine's job
queue register file to `m_fwd_flit[106]`.

The default 64 KiB slice of the final RTL, synthesized with its hierarchy kept
by `make -C syn profile`, splits as below. Cells are counted per instance with
everything below it, so a module's figure includes its children. Without the
hierarchy the same RTL is 84,135 cells. The profile places four register files
for the TSB's entry fields where the flat netlist keeps two, because part of
their read data is never used at the slice ports.

| instance | cells | flops | macros |
| --- | --- | --- | --- |
| `bbl_slice` | 91,105 | 9,945 | 141 |
| `tsb` | 30,539 | 4,243 | 22 |
| `tsb.u_age` | 5,398 | 496 | 0 |
| `tsb.u_sink` | 1,617 | 317 | 2 |
| `dir_pipe` | 20,174 | 1,171 | 25 |
| `dir_pipe.protocol` | 5,421 | 0 | 0 |
| `dir_pipe.tag_array` | 4,005 | 7 | 9 |
| `dir_pipe.dir_array` | 2,494 | 3 | 16 |
| `dir_pipe.way_choice` (with `maint_pick`, 1,194) | 2,371 | 6 | 0 |
| `datapath` | 18,869 | 1,677 | 42 |
| `datapath.data_array` | 6,805 | 0 | 16 |
| `datapath.rsp_links` | 3,989 | 372 | 26 |
| `datapath.amo_gen.amo_alu` | 2,345 | 240 | 0 |
| `mem_unit` (write-back buffer 7,026, read tracker 2,936) | 11,107 | 1,583 | 20 |
| `ingress` (three class queues of 849 each, replay FIFO 375, arbiter 788) | 5,290 | 712 | 16 |
| `fwd_engine` | 2,149 | 194 | 16 |
| `maint_walk` | 1,671 | 152 | 0 |
| `scrub` | 1,023 | 162 | 0 |

The agent units, synthesized alone with their hierarchy kept by
`syn/unit_timing.sh` (generic cells before mapping, so the totals differ from
the mapped figures above), split as below. A row counts the cells of that
instance alone, and each register file counts as one cell.

| `bbl_acc_cache` instance | cells | flops |
| --- | --- | --- |
| `lookup` | 8,840 | 266 |
| `mshr` | 7,344 | 1,228 |
| `finish` | 5,610 | 0 |
| `dpq` | 4,449 | 509 |
| `array` | 2,770 | 1,142 |
| `wcb` (its data RAM in register files) | 2,100 | 435 |
| `fwd` with its flit FIFO | 2,372 | 1,050 |
| top level | 1,636 | 352 |
| `wb` (16 word banks in register files) | 1,411 | 204 |
| `rspq.job_fifo` | 1,311 | 640 |
| `req_fifo` | 1,271 | 620 |
| `fwdq.flit_fifo` | 1,251 | 617 |
| `alu` | 1,191 | 0 |
| `rspq` | 924 | 4 |
| other instances (issue, epoch, registers, flush, credit links) | 1,842 | 161 |
| total | 44,322 | 7,228 |

| `bbl_mesi_tu` instance | cells | flops |
| --- | --- | --- |
| `u_mshr` | 6,747 | 2,072 |
| `u_mshr.u_line_ram` (twelve 32x46 register files) | 12 | 0 |
| `u_mshr.u_defer_ram` (one 32x46 register file) | 1 | 0 |
| `u_fwd` | 2,402 | 698 |
| `u_fwd.u_fifo` | 548 | 293 |
| `u_fwd.u_answers` | 541 | 289 |
| credit links and top level | 189 | 26 |
| total | 10,440 | 3,378 |

## Known issues

| issue | reason |
| --- | --- |
| The default 64 KiB slice is 84,135 cells (9,614 flops, 139 macros) in `make -C syn synth-flow`, over its budget of 70,000. This is the best figure of the two rounds of area work, which took it from 141,186 cells to 108,562 and then to 84,135: fields written per entry and read from register files, four age queries instead of six, the offered and per-entry fields of the TSB in register files, the ingress headers and replay queue in register files, each response link one FIFO of message rows, the tag array's NRU bits and fatal marks in spare RAM columns, and a maintenance pick of one way per pass. The per-line waiter lists of the TSB are not built | the largest parts left are the TSB (30,539 cells in `make -C syn profile`, of which 5,398 are the age matrix), the directory pipeline (20,174), the data path (18,869) and the memory unit (11,107, of which 7,026 are the write-back buffer) |
| 74 of the 523 covergroup bins are not hit in the whole run. Each is listed in `doc/coverage.rst` with its reason; most cannot happen. Of the reachable ones, four were hit only in a coverage build of their own tests, four that earlier runs hit may have been in the two runs that reached the time limit, and 28 bins of the translation unit's L2 requests need an L2 model that sends a new request for a line before its previous one is answered | the whole run was not repeated with the new tests and a longer time limit |
| The coverage run was measured before three later changes: the release number, the flush that keeps a line turning fatal, and the load queue's response match in the accelerator cache. `reader_progress` reached the 1,200 s limit of one run under the load of the shared machine, and `flush_under_traffic` reached it because its second walk waited for a program phase that never came once a walk took one pass per way. Neither is counted. That test now keeps its traffic running through both walks | a whole coverage run takes about 100 minutes on the shared machine |
| In `make xinit` the slice unit test stops at reset seed 11, in both builds, in the first clock edge: the credit checker of the response receiver fires because the slice's units take a registered copy of the port reset, which holds its power-up value until that edge, while the testbench's `s_rsp_valid` is still random. The slice outputs are gated by the port reset, so nothing leaves the slice in that cycle | the checkers bound inside the slice are disabled by the unit's own reset, which is not yet asserted before the first edge; they have not been changed to wait for the first reset |
| Register-file models are used only in the unit tests of `common`, `mem_unit`, the translation unit and the accelerator cache. The system testbench and the other unit testbenches build every array in flops, so a read used a cycle late in the slice's register files is caught only where those unit tests reach | the macro models return random data in a cycle after no read, which is what catches a late read, and only those four testbenches build them |
| `tag_error_one_lookup` fails and is listed in `dv/known_failures.txt`: none of its six rounds gets a single and a double tag flip into one set before a lookup reads them, so the case of one lookup finding both errors is not judged at the top level (the slice unit test covers it) | a tag is written by the miss's own pass, which reads the set first, so with one injection armed at a time the stimulus may be unable to reach the case |
| `mixed_soak` compares only LOOKUPS, FORWARDS and ERRORS exactly and HITS plus MISSES against LOOKUPS; it prints HITS, MISSES and RETRIES per class without checking them, and its ERRORS counters stay zero | the reference model leaves many lookups undecided under this load (for example 792 of one class's lookups in one slice), so it cannot count hits, misses and retries exactly |
| A store to a line whose write-out from the accelerator cache is still in flight waits at the head of the datapath queue and holds every younger request of that accelerator until the write and all its re-sends are acknowledged; the throughput cost is not measured | one line never has two writes outstanding, which keeps the write order per word |
| M62 is waived as equivalent, the one waiver in `dv/mutants/waived.tsv`. A reset value of the scrub re-read flag is read only by a scrub write pass, and every scrub write pass follows its own read pass. A miter of the data path proves it only with that pass order as an assumption at its ports, and the order (a write pass four cycles after its read pass, with no reset between) is checked in simulation by the directory pipeline's checker, not proved, so the miter is not used | a proof of the pass order needs the slice arbiter and the directory pipeline together |
| The proofs of the equivalent mutants have limits of their own. The proofs from reset (M16, M20, M67) and of M59 start the flops without a reset at zero in both copies, not at any equal value. M59 is proved in the default build only, over the scrub, ingress and directory pipeline with their RAMs cut to shared read data, and the TSB's reads of the payload, operand and retire indexes only under their enables were checked by reading `bbl_tsb.v`. M84 is proved on a data path of two sets of two ways, and M27 on its own unit. `formal/mutants/scrub_tsb/scrub_tsb_core.sv` repeats the wiring of `bbl_slice`, so a change there needs it changed too | a proof at the slice ports over two copies of full-size arrays is out of reach of these tools |
| `make ci` does not meet its 60 minutes on 2 cores. It now runs the whole mutant table, and the 4-core run of the final tree took 61 minutes, while the 2-core run had not finished after 70. The mutant step alone took 4,260 s of CPU with the unit builds in the compiler cache: the shared copy of the slice at `-O1` and the copy of M79, the copy of the `off` build's slice for M83, the proofs (683 s for M59, 93 to 225 s for each proof from reset) and the rows' runs | the table must run in CI, every row needs a built testbench, and the slice's rows need two slice builds of their own; a measured cut of about 1,300 s of CPU in the testbench builds (fewer, larger compile units and the precompiled headers built in order) is not yet in the tree |
| M16, M20 and M67 are proved equivalent from reset by Yosys and abc, not by eqy or mcy | eqy's sequential strategy starts the mutated copy from an arbitrary state, so it cannot use the reset that makes the change invisible |
| The forwards of a maintenance walk carry requester 0, so the per-class FORWARDS counter counts them for the class of agent 0 (the CPU class after reset), as the specification states; the counter model does not model walk forwards or tag-error replays | a walk pass has no requester of its own, and the counters read the requester from the forward header |
| A ReqO to a fatal line is answered RspO but the ownership is not recorded, so the agent's later write-back is dropped with the line's other writes | follows the rule that writes to a fatal line are dropped |
| `class_share` keeps every class at the slice arbiter only with a stimulus built for it. Each agent reads its own four sets, the compute units read single words, and every fourth compute-unit request is an AMOADD whose write pass holds lookups back. With whole-line reads from every class, the two response links limit the slice and the compute units are often left with requests for the full link only. With sets shared between agents, a set in flight holds their head in about one cycle in ten. Either way the CPU and accelerator shares at 1:14:1 leave their band | the arbiter is work-conserving, so a cycle in which the heavy class cannot go is given to a class in debt, and the band of a class of weight 1 at 1:14:1 is only 31 lookups in 10,000 cycles |
| `make pnr` does not pass, after two attempts at the layout. The first run (141,186 cells) stopped in clock tree synthesis with setup -579 ps and hold -1,011 ps, which led to the port delays against a virtual clock in `syn/constraint.sdc`. The second (84,853 cells) first stopped in the power grid (PDN-0179, a 1 um channel between macros), which the 4 um macro halo removed, and then passed clock tree synthesis with setup -109 ps and hold -189 ps and was still in routing when the figures were taken. A later run of the final RTL again passed clock tree synthesis with 199 setup and 5,400 hold endpoints failing and reached the timing repair after global routing at -388 ps. Routing, the corner report and the gate-level check of the synthesized netlist have not been run to their end | the TSB's wake compares (retired line against every entry, read from a register file) fail setup after placement, several slice outputs leave from deep logic (`m_fwd_flit` from the job queue register file), and the register-file macros take their clock about 440 ps later than the flops, which costs hold at their write ports |
| The ten worst slice paths in the results come from the floorplan of the layout run, whose RTL predates the generate blocks of the atomic logic and the load queue's response match | those changes were timed per unit instead |
| `make synth` of the full-size `bbl_llc` runs without ABC and reports generic cells only; the full-size design is not timed | ABC did not finish within 50 minutes |
| `bbl_acc_cache` meets its cell budget with 118 register-file macros, 94 of them 32x46 files that each hold eight entries or fewer, and they take 14,080 of its 21,900 square microns; the cell count treats each macro as one cell. `bbl_mesi_tu` likewise holds its line buffer in twelve 32x46 files. Neither unit has been through a layout | a queue or word bank in a register file costs less area than the same bits in flops and their read multiplexers, but a layout of many small macros may not place well |
| `bbl_dir_pipe.v` is 1,333 lines, about 580 of them logic once declarations and port connections are left out, and `bbl_acc_lookup.v` has about 730 lines of logic, past the 600 at which a module is split | the S2 to S4 stages of the directory pipeline share the operation and stage registers, so a further part would take most of them as ports; the accelerator cache's lookup decides hit, miss, coalescing and escalation for one access in one block |
| `make coverage` is not part of `make ci`. Its last whole run took 95 minutes on a loaded machine | the coverage build of the system testbench shares no objects with the build that `make test` uses |
| Four slice outputs depend on an input in the same cycle: `m_fwd_valid` and `m_rsp_valid` are gated by the receiver's `rx_ready`, and `s_req_credit` and `s_rsp_credit` by the sender's `tx_ready`, and `m_fwd_flit` leaves from the forward engine's job queue register file through about 30 levels of logic | the ready levels come from the partner's reset flops and change only around a reset, and the floorplanned slice has +499 ps on the worst output path, but the paths are there for an integrator's timing budget |
| A maintenance walk takes one pipeline pass per way, sixteen per set, so a walk of a whole 512 KiB slice takes at least 8,192 passes | a walk is not a throughput path, and one way per pass removed a 16-way scan from the directory pipeline |
| The accelerator cache predicts owners only from the configuration word | a hardware owner predictor is later work |
| The accelerator cache serves one miss per line at a time | design limit, stated in the specification |
