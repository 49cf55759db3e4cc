# Babbler-LLC

Babbler-LLC is a four-slice, 2 MiB, 16-way shared last-level cache and home
node. It keeps sixteen agents coherent at 32-bit word granularity across three
coherence styles: MESI CPU clusters behind a translation unit, write-through
compute units, and word-owning accelerators with their own cache. The
protocol is the heterogeneous protocol of "Hardware Implementation and
Evaluation of the Spandex Cache Coherence Protocol" with this project's own
encodings. This is release 1.0, which the `BUILD` register of `bbl_regs` and
of `bbl_acc_cache` reports. Release 1.0 has not yet passed the layout that a
release needs (see Known issues). Its full-size synthesis passes, and its
netlist checks passed on an earlier tree.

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
| Directory pipeline S0 to S7 with SECDED tags and directory, same-set hazard hold, NRU victims within class way masks; the directory set is read as one row at an address from a flop and the way is picked after the read | built |
| 32-entry TSB with per-line and per-set waiters, age-ordered wakeup through a registered wake pick, exact ack counting and a response sink that never stalls | built |
| Forward engine: FwdInv multicast, owner forwards split by owner, FwdRvkO, FwdWBAck | built |
| Data path with SECDED (39,32) words, per-word poison, two response links | built |
| Memory unit: 16-read tracker, eight write-back slots, AXI4 256-bit master, fills served from the write-back buffer | built |
| APB register block: class map, weights, quotas, way masks, error log with set and way, error and illegal-request counters, interrupt causes and enables | built |
| Error injection into the tag, directory and data arrays of each slice (`ERR_INJECT`) | built |
| Per-class counters of lookups, hits, misses, forwards, retries and errors, with freeze and clear | built |
| Maintenance registers (`MAINT_*`) and a walker per slice that flushes or invalidates a line range under traffic | built |
| `bbl_mesi_tu`: MESI translation with the Invalid-to-Shared fix, deferred owner forwards, write-back window, quiesce, poison in both directions, an L2 port that takes one request and one answer per cycle | built |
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
| `doc/` | `interface.rst` (ports, messages, protocol, registers), `microarchitecture.rst` (slice internals), `design_review.rst`, `coverage.rst` (how coverage is counted and what no test reaches), `layout.rst` (the unit-by-unit layout flow) |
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
testbench binds every checker of `dv/sva` to every instance of its module
(four slices, four translation units, four accelerator caches and the register
block), and it and the slice unit testbench build the
arrays from the project's macro models (`dv/unit/common/fake*.sv`), which give
random read data in a cycle after no read. Lint and elab cover `bbl_llc` in its six legal builds,
`bbl_acc_cache` with `PRED_EN` 0 and 1 and `bbl_mesi_tu`, and check that the
illegal build (`ACC_EN` 0 with `PRED_EN` 1) stops in each tool with its
message.

The bounded check of the 32-entry TSB (`formal/tsb/bbl_tsb_bmc.sby`) is left
out of CI to keep a 2-core run within its hour, because it takes up to about
four minutes of one core on a loaded machine. Run `make formal` for both proofs. Its last result is in
the table of measured results: it passed at depth 12 in 35 s of solver time.

Outside CI:

| command | what it runs |
| --- | --- |
| `make test OPTIONS=NAME` | the unit and system tests of one build |
| `make test-options` | the release set (`dv/tb/tests_release.txt`) of the four builds that CI does not test |
| `make xinit` | every unit test and the first seed of each system test (two of `drf_random`) of the default and `off` builds from random-reset seeds 11 and 23, with logs in `build/xinit/logs` |
| `make coverage` | the unit tests and one seed of each system test with line, toggle and functional coverage (covergroups are compiled only into this build), with a figure per unit and per covergroup and every bin not hit |
| `make model` | the rumur models |
| `make synth` | synthesis of the full-size `bbl_llc` in the layout flow, with the slice synthesized once and timed in its four places before placement (`BBL_SETS=64` for smaller slices) |
| `make gate` | the flow's netlists of `bbl_llc` (64 KiB slices), `bbl_mesi_tu` and `bbl_acc_cache`: one system test (`GATE_TEST`, by default `req_classes` seed 1) on the netlists in Verilator, and a reset check of each top from unknown state in Icarus, with logs in `build/gate/logs` |
| `make timing-units` | synthesis and timing of every unit alone |
| `make -C syn synth-flow`, `make -C syn floorplan` | the layout flow up to synthesis or the floorplan |
| `make -C syn profile` | cells and flops per module from a synthesis that keeps the hierarchy |
| `make pnr`, `make -C syn pnr-report` | the layout of every unit of every block through the OpenROAD flow for ASAP7, two runs at a time and the four largest alone, then one row of figures per unit; it fails if any unit misses a check |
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

`make gate` synthesizes `bbl_slice` alone at 64 sets and `bbl_llc` with
`bbl_slice` as a black box, each in the layout flow up to its Yosys netlist,
so that the four slices share one netlist. `bbl_mesi_tu` and `bbl_acc_cache`
are synthesized as they are. `dv/gate/netlist.sh` flattens each netlist into
one module, and the LLC netlist keeps its four `bbl_slice` instances. The
Icarus reset checks read the netlists with the platform's cell models, and the
LLC check reads the slice netlist beside it. For the system test, the cells
are replaced by their Liberty functions, and the slice, translation unit and
accelerator cache netlists are each verilated once into a library
(`--lib-create`) whose wrapper module carries the netlist's parameters and
stops a run that asks for others. The system testbench is then built around
the LLC netlist and the three libraries, without the bound checkers, which
read signals that a flat netlist no longer has. Each library creates its
model in the Verilator context of the testbench, so the flops of the netlists
start from random state drawn from the reset seed of the run (`RESET_SEED`, 7
by default), as the RTL does in `make xinit`. You can pick another system test
with `GATE_TEST=<name>-<seed>`. `req_classes` drives CPU clusters through the
translation units, compute units and accelerators through the accelerator
caches, and requires requests of every class from each group. Every synthesis,
reset check, library build and testbench build prints its wall time and the
peak memory of its largest process.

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
M88 removes the data path's injection gate, so a write of the chosen word in
the cycle after the flipped write is flipped as well. M89 and M90 cover the
held-way limit of an accelerator cache set: M89 misses an allocation of the
same cycle when two ways are held, and M90 lets a miss hold the last way. M91
and M92 cover the request queue places that the accelerator cache keeps for
ReqWBs: M91 gives an install or a flush walk the bound of four again, and M92
lets a retry take the places kept for ReqWBs. M93 and M94 cover the PutM copy
at the translation unit's L2 port: M93 looks for a PutM that the port takes
while the head leaves in the spare entry, and M94 never marks a PutM at the
port whose words an owner answer gave away.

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

The figures from system tests were read from the logs of a `.ci/run` of a
clean clone of this tree, with every checker bound and the macro models.
Rows that name an earlier tree or commit were not repeated on this release.

| figure | measured | target | measured by |
| --- | --- | --- | --- |
| Shared-read hit latency, accepted to second response flit | 10 cycles (16 samples) | 10 | `make test-sys` (`perf_latency`) |
| Lookups per cycle of one slice, sixteen agents, all hits, 70.1% reads and 29.9% one-word writes in the window (9,882 lookups) | 0.988 over 10,000 cycles | 0.85 | `make test-sys` (`perf_throughput`) |
| Class shares (CPU, CU, ACC), every class eligible at the slice arbiter for 10,000 cycles | 4:8:4 gives 25.00%, 50.01%, 25.00%; 1:14:1 gives 6.25%, 87.50%, 6.25%; 6:6:4 gives 37.50%, 37.50%, 24.99%; 1:12:3 gives 6.26%, 74.99%, 18.76%. Every class was eligible in at least 99.99% of each window (the compute units missed one cycle with a response link full in three windows) | within 5% of each programmed share | `make test-sys` (`class_share`) |
| Longest wait of a class that is eligible in every cycle, in grants to the other classes | at most 18 at 1:14:1 (ACC; CPU 15), 16 at 1:12:3 (CPU), 6 at 4:8:4 and 6:6:4 | the bound in `doc/interface.rst` (13,148 for CPU and ACC at 1:14:1) | `make test-sys` (`class_share`) |
| CPU 99.9th-percentile miss latency, 1,200 misses per run, eight CUs keeping slice 0's CU pool backlogged in every cycle | unloaded 56 cycles; under a hit flood 78 (1.39x); under a miss flood 64 (1.14x) | 4x | `make test-sys` (`quota_flood`) |
| ReqV progress, four MESI writers on one line and accelerator 12 reading it | default build: limit 2, at most 2 nacked rounds and 145 escalations over 145 reads; limit 8, at most 8 nacked rounds and 149 escalations over 149 reads. `off` build, write-through reader escalating to ReqS: limit 2, at most 2 nacked rounds and 93 escalations over 150 reads; limit 8, at most 8 nacked rounds and 55 escalations over 150 reads | limit + 1 | `make test-sys`, `make test OPTIONS=off` (`reader_progress`) |
| L2 port of `bbl_mesi_tu`, bursts of six GetS, six GetM and six PutM offered one per cycle, then four held answers | each burst taken in 6 cycles; the first three answers in 3 consecutive cycles, the four in 5 (the old RTL took 11 cycles a burst and an answer every third cycle) | one per cycle | `make test-units` (`mesi_tu`, case `l2_port_rate`) |
| Back-to-back atomics to one word | one per 9.0 cycles | one per 24 cycles | `make test-sys` (`amo_rate`) |
| Atomics to different lines of one slice | 0.500 per cycle | 0.33 per cycle | `make test-sys` (`amo_rate`) |
| Protocol model, two words, three agents, one home (not run again on the final tree; the models do not read the RTL) | 4,984,199 states, no error | passes | `make model` |
| Pipeline model, one set, two ways, three lines (as above) | 963,484 states, no error | passes | `make model` |
| TSB serialization, ack counting and wake order, 4 entries, with the registered wake pick and walk passes that take a line past its waiters | unbounded proof (abc pdr) passes in 47 to 54 s wall (42 s before the walk passes); on the TSB of the tree before the line wakeup guard it fails at step 31 with a second ready entry on a line | passes | `make formal-ci` (`formal/tsb/bbl_tsb.sby`) |
| The same properties on the 32-entry TSB, with the registered wake pick and walk passes | bounded check passes at depth 12, in 35 s of solver time (50 s wall) on this tree; the bound of six cycles on a DONE offer is not reached within 12 steps, so that property is vacuous at this depth | passes | `make formal` (`formal/tsb/bbl_tsb_bmc.sby`) |
| CI run of a clean clone of this tree (commit 4b21a10; later commits change only documents and a comment in `syn/Makefile`) on 4 cores (`taskset -c 0-3`, `.ci/run`, empty compiler cache and HOME), with layout runs and `make synth` loading the machine beside it | failed in 6,619 s with 11,723 s of user and 594 s of system CPU: 151 checks passed and 1 failed, the mutant table, because the proof of M59 reached its 1,800 s limit. Every unit and system test of both builds, lint, elab and the TSB proof passed. The same proof, `scripts/mutants.sh prove M59`, passes in 692 s when run alone on this tree | passes | `make ci` |
| CI run of a clean clone of this release before its last two RTL changes (commit 0469382, before the registered response flits and the MSHR search in P0), on 2 cores (`taskset -c 0,1`, `.ci/run`, empty compiler cache and HOME), with three layout runs and other work on the machine beside it | passed in 4,896 s (81.6 min) with 6,192 s of user and 333 s of system CPU: 141 checks passed, 0 failed, 1 listed known failure. Stages: system testbench built at 800 s, `off` system testbench at 1,753 s, mutant proofs done at 1,817 s, TSB proof at 2,433 s, mutant table at 4,092 s, system tests at 4,641 s, lint and elab at 4,882 s, unit tests at 4,883 s, `off` build tests at 4,895 s. The CPU it used would fill 2 cores for 3,263 s | 60 min on 2 cores | `make ci` |
| Mutants, 93 rows (M01 to M94; M12 unused since its row became M31) | in the CI run above: 84 killed, 7 proved equivalent, M62 surviving and waived, and M59 not proved within the 1,800 s limit of a loaded machine; M59 is proved by `scripts/mutants.sh prove M59` in 692 s alone. The rows on moved lines of `bbl_dir_pipe.v` and `bbl_tsb_sink.v` keep their text, and M45 follows its renamed signal | every row killed or proved, at most two waived | `make mutants` |
| System testbench build with every checker bound and the macro models | built at 800 s of the 2-core CI run above, and the `off` build at 1,753 s, both started at once; `drf_random` seeds 1 and 10 took 26.9 s and 38.1 s of CPU on an earlier tree, against 16.0 s and 19.3 s without the checkers and models | fits in the CI time | `make sys-build` |
| Outputs driven through logic rather than straight from a flop, found by flattening each top in Yosys (the slice at 16 sets and 4 ways) | `bbl_slice` 0 of 61 (19 before the output registers), `bbl_llc` 0 of 33 (22 before), `bbl_mesi_tu` 0 of 22 (15 before). Of the units, `bbl_datapath` has 0 of 22 since its response links register the port flits (3 before: `m_rsp_valid`, `rsp_flit_sent` and `m_rsp_flit`), and `bbl_acc_mshr` has no path from an input to an output since its search runs in P0 (27 outputs had one before) | 0 | a one-off Yosys check, not committed |
| Worst setup slack per unit, slow corner, 2,604 ps, before placement, under the port drivers, loads and clock uncertainty of `syn/constraint.sdc` | `bbl_dir_pipe` (SETS 64) +209 ps on `pipe_set_busy_mask` (-309 ps before its S4 write lanes were decoded in S3), flop to flop +750 ps; `bbl_tsb` (SET_W 6) +61 ps (31,472 cells) on the path from the input `s1_lookup_set` to the output `tsb_held_ways`, every other path +120 ps or more (-94 ps before its match registers, its bypass capture on every allocation, its offer pick ahead of the S4 write and its sink compare); `bbl_mesi_tu_mshr` +190 ps (41,134 cells), with the lookup from `lookup_addr` at +221 ps; `bbl_acc_mshr` +24 ps (34,562 cells); `bbl_acc_reqq` +317 ps (6,546 cells); `bbl_mesi_tu_fwd` +185 ps (15,302 cells); `bbl_acc_lookup` -261 ps (6,561 cells, 441 failing endpoints) on `p1_line` to `tag_wr_states`. The TSB figure is of this tree and the directory pipeline figure of its S3 decode alone, before the TSB's match registers left it. The other units have the RTL of the earlier trees on which they were timed | 0 | `syn/unit_timing.sh` |
| The whole 64 KiB slice, the whole accelerator cache and the whole translation unit, floorplanned and timed before placement, on commit 0970319 (before the slice changes of this tree and the pin edges of a unit without macros; not run again) | slice: 145,340 cells, 120 macros, worst path +265 ps (`dir_pipe` S4 to a tag register file's write data), worst path between units +432 ps (`dir_pipe.s4_op_reg[1]` to `tsb.fields_bypass_reg[67]`); accelerator cache: 164,996 cells, 24 macros, worst +605 ps (`issue.p1_line[1]` through the lookup to `array.merge_mask_reg[10]`), which is also its worst path between units; translation unit: 59,548 cells, worst +1,181 ps (into `u_mshr.u_defer_ram`), between units +1,335 ps (`u_mshr` to `u_fwd_rx`) | positive slack | `make -C syn floorplan` |
| Layout, unit by unit (table below), under the constraints of this tree | 21 of the 33 runs clean, each routed to the end with no negative slack at either corner and no unrouted net, DRC or antenna violation: every credit link, `bbl_scrub`, `bbl_maint_walk`, `bbl_ingress`, `bbl_fwd_engine`, `bbl_acc_regs`, `bbl_acc_epoch`, `bbl_acc_flush`, `bbl_acc_issue`, `bbl_acc_fwd`, `bbl_acc_fwdq`, `bbl_acc_dpq`, `bbl_acc_reqq`, `bbl_acc_mshr` and `bbl_mesi_tu_fwd`. The other 12 miss or did not finish, as the known issues list | every unit routed, no DRC violation, no negative slack | `make -C syn pnr-unit`, `make -C syn pnr-report` |
| Full-size `bbl_llc`, four 512 KiB slices, worst setup slack before placement after fanout, slew and capacitance buffering (`repair_design -pre_placement`, no wires), under the constraints of this tree (commit e22cb0d, the RTL of this tree) | +278 ps, no failing endpoint, worst on the path from the slice's TSB reset register (`rst_tsb_reg`) to `tsb.fields_bypass_sel_reg`; -2,045 ps before buffering, which added 145,357 cells in 521 s. Whole LLC 720,407 cells, 98,550 flops and 1,092 macros, of which each slice is 174,014 cells, 23,606 flops and 273 macros and the top 24,351 cells and 4,126 flops. On a loaded machine the slice was synthesized in 9 min 27 s at 479 MB, the LLC around it in 2 min 3 s, and the timing took 14 min 57 s at a peak of 5.3 GB. With one reset register for the whole slice it gave -86 ps with 600 failing endpoints | positive slack | `make synth` (`syn/full_synth.sh`, `syn/full_timing.tcl`) |
| Synthesized netlists in simulation, commit 4c6ccc5 (before the slice changes of this tree; not run again) | `make gate` passes 4 of 4. `req_classes` seed 1, which drives CPU clusters through the translation units, compute units and accelerators through the accelerator caches, passes on the netlists with 871 checks, the netlists starting from random flop values (`--x-initial unique`, reset seed 7). The Icarus reset checks from unknown state pass on `bbl_llc`, `bbl_mesi_tu` and `bbl_acc_cache`; the outputs left out are payloads that mean something only while their valid or ready is high. Netlists: slice at 64 sets 153,819 cells (120 macros), LLC top 24,206, whole LLC 639,482 (480 macros), `bbl_mesi_tu` 58,017, `bbl_acc_cache` 164,274 (24 macros). About 32 minutes on an empty build folder with the machine to itself; the system testbench build on the netlists took 251 s at 4.0 GB | passes | `make gate` |
| Coverage, commit af3b799 (not run again on this tree), 93 of 94 runs counted (`tag_error_one_lookup` fails as listed and writes no data) | line and branch 99.5% (2,236 of 2,247 points, 12 excluded with their reason; the 11 missed are listed in `doc/coverage.rst`, six of them the install rejection of the accelerator cache that can no longer fire); toggle 97.6%; cover properties 8 of 8; covergroup bins 462 of 523, every bin not hit listed with its reason. The report failed on one bin not hit that had no reason then (`directory_x_correctable_x_owned_words` of `cg_errors`). `doc/coverage.rst` now gives it, and the report step run again on the same data passes | 90% of lines and branches | `make -j4 coverage COVERAGE_TIMEOUT=7200`, one whole run in 1,400 s on four cores (`doc/coverage.rst`) |
| Initial values, commit af3b799 (not run again on this tree), random-reset seeds 11 and 23 | 218 runs of every unit test and the first seed of each system test of the `default` and `off` builds, the injection tests and the two tests of the port copy and the held-way limit included. 216 passed, 0 failed, and `tag_error_one_lookup` fails at both seeds as listed. The run took 1,305 s with four make jobs beside the CI run, with the default system testbench already built | every run passes | `make xinit` |
| Release set of the four builds that CI does not test, commit af3b799 (not run again on this tree) | 16 of 16 pass | every test passes | `make test-options` |

The layout is done unit by unit, as `doc/layout.rst` describes, from one
`syn/config.mk` and one `syn/constraint.sdc`, with every port driven by a
`BUFx2_ASAP7_75t_R`, loaded with 3.898 fF and timed with a clock uncertainty
of 100 ps (setup) and 30 ps (hold) before clock tree synthesis and 50 ps and
10 ps from then on. The units below are laid out to the end from empty work
folders under those constraints, each by `make -C syn pnr-unit` on the commit
in its last column. The RTL, file lists and port lists of each are those of
this tree, and so are the flow settings that reach it: the pin edges of a
unit without macros changed after some of these runs, but not for a unit
whose core is sized by its cells or that holds macros. The figures are the
output of `make -C syn pnr-report` over the runs, and total negative slack
is zero in every row.

| unit | setup WNS slow, fast | hold WNS slow, fast | cells | flops | macros | core | std-cell utilization | wire | unrouted, DRC, antenna | commit |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `bbl_scrub` | +180 ps, +475 ps | +36 ps, +23 ps | 1,122 | 162 | 0 | 358 um2 | 41.8% | 3,123 um | 0, 0, 0 | 55d0d7d |
| `bbl_maint_walk` | +651 ps, +765 ps | +50 ps, +29 ps | 1,704 | 152 | 0 | 568 um2 | 38.1% | 5,388 um | 0, 0, 0 | f0d5c6a |
| `bbl_ingress` | +96 ps, +427 ps | +29 ps, +14 ps | 12,929 | 1,527 | 14 | 9,198 um2 | 20.5% | 115,367 um | 0, 0, 0 | 55d0d7d |
| `bbl_fwd_engine` | +105 ps, +453 ps | +22 ps, +11 ps | 28,441 | 6,344 | 0 | 10,378 um2 | 44.9% | 162,124 um | 0, 0, 0 | 55d0d7d |
| `bbl_slice-rsp_rx`, `bbl_acc_cache-fwd_link`, `bbl_acc_cache-rsp_link`, `bbl_mesi_tu-u_fwd_rx`, `bbl_mesi_tu-u_rsp_rx` (each) | +534 ps, +639 ps | +28 ps, +20 ps | 65 | 10 | 0 | 47 um2 | 22.4% | 113 um | 0, 0, 0 | 9e0fef7 |
| `bbl_mesi_tu-u_req_tx` | +460 ps, +605 ps | +21 ps, +18 ps | 59 | 7 | 0 | 34 um2 | 25.2% | 110 um | 0, 0, 0 | 9e0fef7 |
| `bbl_mesi_tu-u_rsp_tx` | +478 ps, +613 ps | +24 ps, +18 ps | 49 | 6 | 0 | 34 um2 | 21.0% | 86 um | 0, 0, 0 | 9e0fef7 |
| `bbl_acc_regs` | +361 ps, +558 ps | +44 ps, +26 ps | 289 | 44 | 0 | 118 um2 | 32.5% | 670 um | 0, 0, 0 | 9e0fef7 |
| `bbl_acc_epoch` | +556 ps, +649 ps | +40 ps, +25 ps | 74 | 12 | 0 | 47 um2 | 24.9% | 141 um | 0, 0, 0 | 9e0fef7 |
| `bbl_acc_flush` | +636 ps, +760 ps | +25 ps, +19 ps | 77 | 9 | 0 | 47 um2 | 23.4% | 143 um | 0, 0, 0 | 9e0fef7 |
| `bbl_acc_issue` | +183 ps, +480 ps | +9 ps, +10 ps | 782 | 85 | 0 | 192 um2 | 49.6% | 2,323 um | 0, 0, 0 | 4427084 |
| `bbl_acc_fwd` | +192 ps, +500 ps | +13 ps, +10 ps | 11,679 | 2,705 | 0 | 4,210 um2 | 44.7% | 45,825 um | 0, 0, 0 | 6c63293 |
| `bbl_acc_reqq` | +120 ps, +430 ps | +39 ps, +22 ps | 7,958 | 1,199 | 0 | 4,604 um2 | 23.8% | 66,025 um | 0, 0, 0 | 9e0fef7 |
| `bbl_acc_mshr` | +14 ps, +461 ps | +47 ps, +24 ps | 34,322 | 6,472 | 0 | 11,629 um2 | 44.5% | 197,162 um | 0, 0, 0 | 8b971a4 |
| `bbl_mesi_tu_fwd` | +34 ps, +386 ps | +37 ps, +12 ps | 17,257 | 2,537 | 0 | 4,871 um2 | 46.4% | 72,252 um | 0, 0, 0 | 4427084 |
| `bbl_acc_dpq` | +218 ps, +554 ps | +46 ps, +22 ps | 11,400 | 1,139 | 0 | 3,348 um2 | 42.5% | 55,054 um | 0, 0, 0 | 9e0fef7 |
| `bbl_acc_fwdq` | +595 ps, +754 ps | +10 ps, +7 ps | 10,001 | 2,805 | 0 | 3,830 um2 | 45.7% | 42,652 um | 0, 0, 0 | 9e0fef7 |

`bbl_mesi_tu_fwd` and `bbl_acc_reqq` have their pins on all four edges. On
two edges their cores were 17,942 um2 and 17,668 um2, and `bbl_mesi_tu_fwd`
missed setup by 103 ps on the path from `replay_valid` to `act_defer`.
Detailed routing took under a minute for the credit links, 25 to 80 minutes
for `bbl_acc_fwd`, `bbl_acc_reqq` and `bbl_mesi_tu_fwd` beside other runs,
and 59 minutes for `bbl_acc_mshr`, at peaks of 0.9 to 12.0 GB. The state of
every other unit is in the known issues.

## Known issues

| issue | reason |
| --- | --- |
| `make pnr` does not pass, so release 1.0 has not passed its layout. Every unit that misses has a path from a unit input through logic to a unit output, which the port budgets give 30% of the cycle, and all but `bbl_acc_finish` miss only on such a path. Routed to the end with no unrouted net, DRC or antenna violation and with hold met: `bbl_tsb` -224 ps (total -3,464 ps) at the slow corner and +237 ps at the fast corner, on `s1_lookup_set` to `tsb_held_ways` (its second layout, on commit a2302ca, the TSB of this tree, 34,404 cells, 4,289 flops and 21 macros, 63 minutes with detailed routing at a peak of 13.3 GB; its first layout had -244 ps after global routing). After global routing: `bbl_acc_wcb` -214 ps on `lookup_line` to `lookup_mask`; `bbl_mesi_tu_mshr` -68 ps on `lookup_addr` to `lookup_gets` (-410 ps after routing with its pins on two edges; this is its third attempt); `bbl_acc_array` -43 ps on `plru_set` to `plru_bits`; `bbl_acc_finish`, which has no flops, -791 ps on `p2_word` to `write_row`. After clock tree synthesis: `bbl_dir_pipe` -393 ps on `pay_rd_data` to `s4_amo_operand` (its first layout). These runs were stopped after the stage named, to give the machine's memory to other runs. `bbl_acc_lookup`, which has no flops, has -261 ps before placement on `p1_line` to `tag_wr_states` and was not laid out. `bbl_datapath` meets setup after global routing (+69 ps), but its detailed routing was stopped by the machine's memory four times, the last two at 13.7 GB with three threads and 8.7 GB with two, beside other runs. `bbl_mem_unit` (+11 ps after global routing), `bbl_acc_wb` (+2 ps), `bbl_acc_rspq` (+620 ps) and `bbl_regs` (+637 ps) did not finish detailed routing here: the runs were stopped by the machine's memory or for other runs, or were still routing when the figures were written, so they are not signed off. The logic in the block tops themselves has no layout run (`doc/layout.rst`) | the through paths are the unit cuts of chains that fit the cycle in the whole block's floorplan timing. They need the RTL to register the result on one side of the cut, as was done for the TSB's match and the directory pipeline's S4 write lanes in this tree. The translation unit's lookup feeds its forward decode in the same cycle, so registering it moves the decode by a cycle and needs its own hazard analysis; the accelerator cache's lookup and finish stages are whole pipeline stages without flops. The data path needs the machine to itself |
| After clock tree synthesis, the maximum delay that `syn/constraint.sdc` puts on a path from a unit input to a unit output (30% of the cycle) is tighter than its comment states by the clock insertion delay: the input delay counts from the clock arrival at a flop of the unit, while the required time of the maximum delay is taken from the ideal clock edge. In the runs of this tree that took 507 ps from `bbl_dir_pipe` and 339 ps from `bbl_mesi_tu_mshr` after clock tree synthesis, 273 ps from `bbl_tsb` after detailed routing, and 284 ps from `bbl_acc_array` and 260 ps from `bbl_acc_wcb` after global routing, on the failing paths of the row above | the error is on the safe side, and the layout is signed off under the constraints of this tree, so the constraint was left as it is. Counted from the same clock arrival on both sides, those paths would have +114, +212, +48, +241 and +46 ps at the same stages |
| The rejection of an accelerator cache install and its back-off (`bbl_acc_line.v`, `bbl_acc_mshr.v`) can no longer fire: at most three ways of a set are held, every entry that can own words holds a write-back slot, and the request queue keeps a place for the ReqWB of each slot. The logic stays as a guard, and the checkers `unpinned_install_has_way`, `pinned_install_done` and `writeback_finds_place` assert that it is never used | removing it changes `bbl_acc_lookup`, which would then be laid out again and cannot meet its port budgets today |
| The Icarus reset checks of `make gate` leave out payload outputs (17 of the LLC, 9 of the translation unit, 5 of the accelerator cache) | the specification asks them to be known only while their valid or ready is high |
| `bbl_acc_lookup` cannot meet the port budgets of a unit layout: before placement it has -261 ps on `p1_line` to `tag_wr_states` and 441 failing endpoints, so it was not laid out. It has no flops: its P1 stage is a path from the unit inputs (the P1 line, the tag and state read) through the tag compare, the state decode and the access decision to the outputs that write the arrays, the MSHR and the queues. Registering the tag, state and replacement writes, with the array handing a same-set operation in P1 the write of the cycle before, and shortening the decision, reached -68 ps before placement; it is not in this tree, because the system tests had not been run on it | the decisions that go to the MSHR, buffers and queues still pass through the unit in one cycle, so the full fix is a stage of their own with the hazard handling of the next operation; in the whole accelerator cache the chain through the unit is timed by `make -C syn floorplan` (+605 ps) |
| Some units that pass still have paths from an input to an output: `bbl_fwd_engine` (`m_fwd_valid` from `m_fwd_credit`, +476 ps before placement), `bbl_ingress` (`tsb_op_ready`, +343 ps), `bbl_mem_unit` (`axi_err_addr` from `fill_ready`, +667 ps), `bbl_dir_pipe` (`pipe_set_busy_mask` from `s0_set`, +282 ps) and `bbl_acc_issue` (`p0_line`) | the same shape fails the units in the `make pnr` row above once wire and the clock tree are added, so these are the first paths to look at if one of these units fails |
| `s_dp_ready` of `bbl_acc_cache` is not driven from a flop: it is the datapath queue's registered ready gated by `quiesce_req` and `rst` in the same cycle (+1,384 ps in the floorplan timing of the whole cache), so the feature row on outputs from flops does not hold for it | `doc/interface.rst` asks that no datapath request is taken in a cycle in which `quiesce_req` is high, and the cache checker asserts it; a registered ready would need the interface to allow one more cycle |
| `make ci` does not meet its 60 minutes on 2 cores, after three rounds of work on its time. On commit af3b799 the 4-core run on a quiet machine used 7,568 s of CPU, which would fill 2 cores for 63 minutes before any wait. On this tree the 4-core run shared the machine with layout runs and used 12,317 s, a figure inflated by that load, and neither was timed on 2 cores. On commit 0469382 the 2-core run took 4,896 s (81.6 min) with 6,525 s of CPU, on cores shared with three layout runs and other work; the CPU it used would fill 2 cores for 3,263 s (54 min), so on a quiet 2-core machine it should come in near the hour, but that was not measured. The earlier best figure with every checker bound and the macro models is 5,049 s (84.2 min) | every check stays in CI; compiling the system testbench at `-O1` or `-Og` costs four to seven times the compile for less run time saved, and a smaller M59 harness gained nothing |
| `tag_error_one_lookup` fails and is listed in `dv/known_failures.txt`: none of its six rounds gets a single and a double tag flip into one set before a lookup reads them, so the case of one lookup finding both errors is not judged at the top level (the slice unit test covers it) | a tag is written by the miss's own pass, which reads the set first, so with one injection armed at a time the stimulus may be unable to reach the case |
| `mixed_soak` compares only LOOKUPS, FORWARDS and ERRORS exactly and HITS plus MISSES against LOOKUPS; it prints HITS, MISSES and RETRIES per class without checking them, and its ERRORS counters stay zero | the reference model leaves many lookups undecided under this load (for example 792 of one class's lookups in one slice), so it cannot count hits, misses and retries exactly |
| A miss in the LLC whose permitted ways are all retired or hold fatal lines waits until an INVALIDATE walk over its set returns one of them, as `doc/interface.rst` states, so it completes only once software answers the FATAL interrupt | the miss never takes a way outside its class's mask, which keeps the victim choice of S1 as it was |
| A completion that meets a directory entry turned fatal while it waited answers from one flag per TSB entry (`done_rsp`), which holds because a CPU cluster owns whole lines, so a waiting completion owes either every word or none. The directory pipeline checker asserts both cases | a mask per entry would remove the assumption at the cost of 512 flops |
| The 4-entry TSB proof ties the TSB input of the fatal-completion flag (`s4_tsb_done_rsp`) to zero, so it is checked by simulation and the TSB checker only. The proof's walk passes never sleep: a pass on a way held by an owner does nothing, and a replayed waiter may take its line as a pass, which stands for the replay of a sleeping pass | the proof harness predates the flag, and a sleeping pass is the same TSB write as a request that waits on the held line |
| In `bbl_mesi_tu`, a write-back entry left open by an RspErr still holds a later owner forward for its line and then answers it poisoned, not from its copy | error path, left as it was |
| The accelerator cache unit test's `test_full_response_queue` fails at seeds 2, 7 and 12 of the seeds 2 to 12 (no FwdWTfwd meets a full response queue); CI runs seed 1, which passes | the check asks the random stimulus to reach a timing, and which seeds reach it moves whenever an earlier case changes the random state (before the held-way limit the failing seeds were 2, 4, 6 and 12) |
| A store to a line whose write-out from the accelerator cache is still in flight waits at the head of the datapath queue and holds every younger request of that accelerator until the write and all its re-sends are acknowledged; the throughput cost is not measured | one line never has two writes outstanding, which keeps the write order per word |
| A steady stream of data answers to the translation unit is taken at the rate of the answer builder and the response link, not one per cycle | the builder is free again one cycle after an answer's last flit, so once the two-entry answer stage is full the L2 port waits on it |
| `bbl_acc_cache` is 162,685 cells (28,797 flops, 24 macros) in `syn/unit_timing.sh`, up from 59,461 (7,120 flops, 118 macros), and `bbl_mesi_tu` is 45,568 cells (9,266 flops) in the flow's synthesis, up from 19,389, since arrays of eight entries or fewer are flops. A FIFO in flops keeps the wrapper's read register and bypass register (about 3,150 bits in the accelerator cache) | the flop version of each wrapper keeps the macro's read timing, so the two builds behave alike; reading the head directly would remove those bits and needs the slice and system tests run again |
| The registered wake pick of the TSB is exercised by its unit test and checker only, because the slice never retires two entries of one set in consecutive cycles | see the `make pnr` row above for the TSB's layout |
| `make coverage` is not part of `make ci`. Its last whole run took 23 minutes with four jobs, and 73 minutes with two jobs on an earlier tree | the coverage build of the system testbench shares no objects with the build that `make test` uses |
| A credit sender spends a credit in the cycle it arrives, so `m_*_credit` reaches the sender's ready and its queue through logic | the credit round trip stays at two cycles; the path is an input-to-flop path inside the port budget of `syn/constraint.sdc` |
| System tests run about twice as long with every checker bound and the macro models (`drf_random` seed 10: 38.1 s against 19.3 s of CPU) | the checkers and models are what the tests must run with |
| No test makes a corrected directory error on a line with owned words, so the bin `directory_x_correctable_x_owned_words` of `cg_errors` is not hit | in the runs counted, every corrected directory error fell on a line with no owned word; a test that arms a single flip in an owned line's directory entry is missing |
| No test reaches the arm of `bbl_acc_fwd.v` in which a woken deferred forward is deferred again | two stimuli were tried; the case needs the words of a woken forward to be pending on a further miss, which no legal sequence of the unit testbench produced |
| M62 is waived as equivalent, the one waiver in `dv/mutants/waived.tsv`. A reset value of the scrub re-read flag is read only by a scrub write pass, and every scrub write pass follows its own read pass. A miter of the data path proves it only with that pass order as an assumption at its ports, and the order (a write pass four cycles after its read pass, with no reset between) is checked in simulation by the directory pipeline's checker, not proved, so the miter is not used | a proof of the pass order needs the slice arbiter and the directory pipeline together |
| The proofs of the equivalent mutants have limits of their own. The proofs from reset (M16, M20, M67) and of M59 start the flops without a reset at zero in both copies, not at any equal value. M59 is proved in the default build only, over the scrub, ingress and directory pipeline with their RAMs cut to shared read data, and the TSB's reads of the payload, operand and retire indexes only under their enables were checked by reading `bbl_tsb.v`. M84 is proved on a data path of two sets of two ways, and M27 on its own unit. `formal/mutants/scrub_tsb/scrub_tsb_core.sv` repeats the wiring of `bbl_slice`, so a change there needs it changed too | a proof at the slice ports over two copies of full-size arrays is out of reach of these tools |
| M16, M20 and M67 are proved equivalent from reset by Yosys and abc, not by eqy or mcy | eqy's sequential strategy starts the mutated copy from an arbitrary state, so it cannot use the reset that makes the change invisible |
| The forwards of a maintenance walk carry requester 0, so the per-class FORWARDS counter counts them for the class of agent 0 (the CPU class after reset), as the specification states; the counter model does not model walk forwards or tag-error replays | a walk pass has no requester of its own, and the counters read the requester from the forward header |
| A ReqO to a fatal line is answered RspO but the ownership is not recorded, so the agent's later write-back is dropped with the line's other writes | follows the rule that writes to a fatal line are dropped |
| `class_share` keeps every class at the slice arbiter only with a stimulus built for it. Each agent reads its own four sets, the compute units read single words, and every fourth compute-unit request is an AMOADD whose write pass holds lookups back. With whole-line reads from every class, the two response links limit the slice and the compute units are often left with requests for the full link only. With sets shared between agents, a set in flight holds their head in about one cycle in ten. Either way the CPU and accelerator shares at 1:14:1 leave their band | the arbiter is work-conserving, so a cycle in which the heavy class cannot go is given to a class in debt, and the band of a class of weight 1 at 1:14:1 is only 31 lookups in 10,000 cycles |
| An INVALIDATE pass takes a retired way whatever its address, also when the way is held by a TSB owner, and then waits in its entry on the line that the retired tag names (all ones), which no retirement ever wakes, so the walk would hang. The code has no path to it: a held way is written only by its holder's own last pass, and `ERR_INJECT` flips bits only as they are written, so only a stored tag bit that flips while the way is held reaches it. Found by reading the RTL, not by a test | making a held retired way wait on its set, or skipping it while held, changes `bbl_dir_pipe`, which would then be laid out again |
| A maintenance walk takes one pipeline pass per way, sixteen per set, so a walk of a whole 512 KiB slice takes at least 8,192 passes | a walk is not a throughput path, and one way per pass removed a 16-way scan from the directory pipeline |
| The accelerator cache predicts owners only from the configuration word | a hardware owner predictor is later work |
| The accelerator cache serves one miss per line at a time | design limit, stated in the specification |
