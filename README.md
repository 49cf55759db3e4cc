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
undriven and multiply driven nets), `make test` (unit and system tests) and
the mutants of the units whose own tests pass, and closes with a line
`N passed, N failed`. Outside CI, `make model` runs the rumur models, `make
synth` synthesizes the full-size `bbl_llc`, and `make pnr` takes one slice at
64 KiB through the OpenROAD flow for ASAP7.

You need Verilator 5.052, slang, Verible, Yosys with `read_slang`, SymbiYosys
and, for `make model`, the Debian package rumur.
