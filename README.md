# Richford-PQC

Richford-PQC is a Falcon lattice-signature engine for the root of trust of a
hardware security module. It loads and expands private keys, signs with a
random or a deterministic salt, verifies and zeroizes at every degree from 4 to
1,024. Fast Fourier sampling is bit-exact IEEE 754 binary64, so a deterministic
signature is the same across runs, queues, lane counts, FP pipes and key slots.
The design is hand-written SystemVerilog on one 333 MHz clock for ASAP7.

```
        AXI4-Lite                                      TRNG stream
            |                                               |
     +------v------+  jobs, aborts  +-------------+         |
     |  rf_hostq   |--------------->|   rf_seq    |<--------+
     | registers,  |<---------------| contexts    |
     | rings, irq  |  completions   | F   V   Z   |
     +------+------+                +-+---+---+---+
            | window                  |   |   |
     +------v------+        +---------+   |   +-------------+
     |  rf_const   |        |             |                 |
     +-------------+  +-----v------+ +----v-------+  +------v---------+
   scalars, twiddles  |  rf_fctx   | | verify     |  | rf_key_regions |
   to every datapath  |  rf_keyx   | | flow       |  | key regions,   |
                      |  rf_sign   | |            |  | wipe sequencers|
                      +--+--+--+---+ +--+----+----+  +----------------+
                         |  |  |       |    |
   +----------+ +--------+ +---------+ +------+ +-----------+
   | rf_fft   | | rf_fpu | | rf_tree | |rf_ntt| | rf_keccak |
   | passes,  |-| pipes, | | rf_sampz| |2 bfly| | 3 sponges |
   | work mem | | div/sq | | lanes   | |norm  | |           |
   +----------+ +--------+ +---------+ +------+ +-----------+
                                 +--------+
        every DMA client ------->| rf_dma |==== AXI4 128-bit master
                                 +--------+
```

## Features

- Four 64-entry descriptor rings with strict or weighted priority, a
  256-entry completion ring, per-job abort and a level interrupt
  (doc/interface.rst).
- LOAD_KEY with key checks, SIGN, SIGN_DET, VERIFY and ZEROIZE, run in three
  contexts so a signing job, a verification and a zeroization can be in flight
  together.
- An abort stops a job at any step within a stated bound, including ffSampling,
  the message read of a VERIFY and the signature write. A bus timeout wipes
  every internal store without using the master.
- Binary64 datapath with one rounding per operation, exact subnormals and no
  fused operations, in the order of doc/falcon_math.rst.
- Pass chaining: rf_fft takes the next pass while earlier ones drain and holds
  a read only while a write of the same row is pending, so the walker, the
  leaf engine, rf_keyx and rf_sign issue dependent passes back to back.
- SamplerZ lanes with a fixed 78-cycle trial, speculative issue and a tape
  that gives the same output for one, two or four lanes.
- SHAKE256 with three interleaved sponges. SIGN_DET reads its message once and
  hashes it into the target and the seed at the same time.
- Build parameters in one configuration struct (`rf_pkg::rf_cfg_t`):
  SAMPLER_LANES 1, 2, 4, FP_PIPES 1, 2, KEY_SLOTS 1 to 4, MAX_LOGN 9, 10.
  Every array over 4,096 bits is placed in SRAM macros behind the RAM wrappers.
- A C register header in `sw/include/rf_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, with `.f` file lists (`rtl/rf_falcon.f` is the whole engine) |
| `dv/model/` | Python transaction-level reference model (`rfmodel`) and its self-test |
| `dv/unit/`, `dv/top/` | unit testbenches and the top-level testbench |
| `dv/gls/` | gate-level replay: the port recorder bound into a unit test, the replay testbench and its port-list generator |
| `dv/common_tb/` | AXI4 memory model and AXI4-Lite driver |
| `dv/mutants/` | the mutant table (deliberate test bugs, applied to copies only) |
| `formal/` | SymbiYosys proofs |
| `syn/` | configuration, constraints and make fragments of the OpenROAD flow on ASAP7 |
| `doc/` | specification, architecture, arithmetic order, design review, test plan, known issues |
| `sw/include/` | register header |

## Build and test

The test command is `make ci`. It runs lint, elaboration, the document check and the tests first, then the proofs, then the mutants:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every unit and on the engine at the default and corner builds; waivers are in `rtl/lint.vlt`, each with its reason |
| `make test` | the model self-test, every unit testbench, the crafted-center test at logn 2 and 3 on every lane and pipe count, and the top-level tests: the directed and corner tests, LOAD_KEY, SIGN_DET, SIGN and VERIFY at logn 2 to 8, three constrained-random seeds from random initial state, the abort and bus-fault tests, and the build matrix (lanes, pipes, slots, MAX_LOGN as 2-2-2-10, 1-1-1-9, 4-2-3-10 and 4-1-4-9) at logn 2 and 3 with SIGN_DET signatures compared byte for byte across the builds |
| `make elab` | Yosys (`read_slang`) elaborates every top and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make docs` | every page of `doc/` parses as reStructuredText |
| `make formal` | the SymbiYosys proofs at logn 2 and 3, each bounded proof at the depth its `.sby` file states |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` to a copy of the tree and runs its test; the rows are deliberate test bugs |

`.ci/run` installs what these need (apt `openssl`, and the Python packages of
`dv/requirements.txt` in a private environment) and then runs `make -j6 ci`,
which took 24 minutes on an eight-core machine. It expects Verilator,
slang and Yosys with `read_slang` on the PATH.

These targets run outside `make ci`, because each takes from tens of minutes to
hours:

| Target | What it does | Why not in CI |
|---|---|---|
| `make test-full` | `make test`, then logn 9 and 10 at the top level on every build, the logn 9 abort tests and a VERIFY started during a logn 10 SIGN and LOAD_KEY | a logn 10 SIGN alone is over 200,000 simulated cycles per build |
| `make perf` | SIGN of fixed-seed 48-byte messages at logn 9 and 10 with keys resident, VERIFY of each signature and LOAD_KEY at logn 10, on the default build, split over `PERF_JOBS` simulator processes (`PERF_MESSAGES` defaults to 1,000) | 1,000 messages are about 330 million simulated cycles |
| `make test-centers-full` | the crafted-center test with logn 9 added | 15 to 20 minutes |
| `make perf-fctx` | single jobs at logn 9 and 10 inside the F-context cluster | minutes per job |
| `make sweep-loadkey` | LOAD_KEY at every logn from 2 to 10 over `SWEEP_SEEDS` random initial states and three keys, split over `SWEEP_JOBS` processes | about one minute per seed |
| `make synth` | the flow's synthesis of the default build at full size (`syn/config.mk`, `syn/constraint.sdc`), then timing of the netlist at the slow corner, cells per unit, macros and the worst paths; fails on a missing report or section | over an hour |
| `make pnr BLOCK=name` | the flow from synthesis through detailed routing of one unit (`rf_fp_mul`, `rf_ntt` or `rf_keyx`) with the same `syn/config.mk` and `syn/constraint.sdc`, then `make pnr-report`: cells, utilization, setup slack and TNS at WC, hold slack at BC, recovery at WC and removal at BC, router DRC count and wire length, from the routed wires; fails on a missing report or section, an unparsed line, any negative slack or any DRC violation | one to two hours per unit |
| `make pnr-boundary BOUNDARY_NETLIST=file` | arrival and required times at the boundary of every instance of the three units in a whole-engine synthesis netlist, printed as `constraint.sdc` lines | loads the whole-engine netlist |
| `make gls BLOCK=name` | records the unit's inputs and outputs at every rising edge while its unit test runs on the RTL (`rf_fp_mul` in the FPU test, `rf_ntt` in the NTT test, `rf_keyx` in the F-context test), then replays the first `GLS_CYCLES` cycles (10,000) on the routed netlist in Icarus from X, with the platform's cell models and the macro models of `dv/unit/ram/models`; every output must match once reset is released (for `rf_fp_mul`, which has no reset, from the sixth cycle) | the cell models run a few dozen cycles a second |

## Measured results

Cycle counts at the default build (two lanes, two FP pipes). Each figure names
the target that printed it.

| Job | Figure | Target | Requirement |
|---|---|---|---|
| SIGN logn 9 | mean 103,321 cycles over 100 messages (101,705 to 104,521), descriptor fetch to completion write | `make perf PERF_MESSAGES=100` | mean at most 150,000 over 1,000 messages |
| SIGN logn 10 | mean 206,812 cycles over 100 messages (204,695 to 208,819) | `make perf PERF_MESSAGES=100` | mean at most 320,000 over 1,000 messages |
| VERIFY logn 9 | mean 7,196 cycles over 100 signatures, at most 7,241 | `make perf PERF_MESSAGES=100` | at most 9,000 |
| VERIFY logn 10 | mean 14,558 cycles over 100 signatures, at most 14,610 | `make perf PERF_MESSAGES=100` | at most 18,000 |
| VERIFY during a logn 10 SIGN or LOAD_KEY | at most 8,340 cycles at logn 9 and 15,629 at logn 10 | `make test-full` (`verify_during_f_jobs`) | at most 9,000 and 18,000 |
| LOAD_KEY logn 10 | 445,774 to 445,803 cycles over four keys | `make perf PERF_MESSAGES=100` | at most 600,000 |
| SIGN, SIGN_DET, LOAD_KEY inside the F context | SIGN 104,293 and 206,451, SIGN_DET 103,595 and 206,288 at logn 9 and 10, LOAD_KEY 443,677 at logn 10; before pass chaining 110,617, 218,495, 109,920, 218,334 and 515,181 | `make perf-fctx` | none at this boundary |
| SamplerZ pair, two lanes | mean 101.3 cycles over 302 random pairs | `make test-sampz` | at most 105 |
| Synthesis, default build at full size | 905,168 cells, 242,605 um2, 89 macros, worst setup slack -2,000.9 ps (TNS -238,196 ps) at the slow corner, all failing paths in rf_keyx | `make synth` | no negative slack at 3.0 ns |

The whole engine is synthesized and timed (`make synth`) but not laid out. At
about 930,000 cells it is beyond this machine, where about 30,000 cells route
in an hour and 60,000 cells take 18 GB of its 24 GB. The layout covers three
units that fit and whose paths set the clock: rf_fp_mul, the densest pipeline
of the FP pipes and sampler lanes, rf_ntt with both context ports and its
register-file macros, and rf_keyx, the slowest unit at synthesis. Each is laid
out alone at its default configuration by `make pnr`.

`make perf` was run with 100 messages per degree, not 1,000, and on the design
before its final abort and dispatch changes. The synthesis figures also predate
those changes. Timing at 333 MHz is not met. See doc/known_issues.rst.
