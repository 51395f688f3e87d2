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
- After every LOAD_KEY, SIGN and SIGN_DET the F context wipes its memories,
  sponges, sampler and datapath registers before it takes another job, and
  holds its datapath registers at zero during the wipe and while idle. The F
  read buffer of rf_dma is cleared while context F has no flow, and
  `STATUS.IDLE` stays low until the wipe has finished. A ZEROIZE of the key
  the last F job used completes only after that wipe.
- After reset the engine wipes every key region, runs the same F-context wipe
  and clears the V partition of the NTT memory and sponge 1 before it sets
  `STATUS.WIPE_DONE` and dispatches a job.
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
| `dv/gls/` | gate-level simulation: the port recorder bound into a unit test, the replay testbench and its port-list generator, the reset testbench of the whole-engine netlist and the generator of the cell-model check |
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
| `make test` | the model self-test, every unit testbench, the crafted-center test at logn 2 and 3 on every lane and pipe count, and the top-level tests: the directed and corner tests, LOAD_KEY, SIGN_DET, SIGN and VERIFY at logn 2 to 8, three constrained-random seeds from random initial state, the abort and bus-fault tests, the wipe after normal F jobs and after reset, and the cases of doc/design_review.rst, all at the default build |
| `make elab` | Yosys (`read_slang`) elaborates every top and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make docs` | every page of `doc/` parses as reStructuredText |
| `make formal` | the SymbiYosys proofs at logn 2 and 3 and their cover tasks; the walker, AXI4-Lite, FIFO and skid proofs are unbounded, the others bounded at the depth each `.sby` file states |
| `make mutants` | applies each unit row of `dv/mutants/mutants.tsv` to a copy of the tree and runs its unit test; the rows are deliberate test bugs. Of the 59 unit rows 57 are killed, and M31 and M32 are waived as equivalent |

`.ci/run` installs what these need (apt `openssl` and `ccache`, and the
Python packages of `dv/requirements.txt` in a private environment) and then
runs `make -j$(nproc) ci`. It expects Verilator, slang and Yosys with
`read_slang` on the PATH. Every Verilator build compiles through ccache in
`build/ccache`, so a mutant copy recompiles only the files that its change
touches. On a clean clone with an empty HOME, on eight cores, `.ci/run`
passed in 15 minutes of wall-clock time (72 processor-minutes), with the
top-level build split as the next paragraph describes. The older times below
were measured before that split. On a clean clone restricted to two cores
(`taskset -c 0,1 .ci/run`, empty HOME) `.ci/run` passed in 61 minutes: 32 for lint, elaboration,
documents and tests, 9 for the proofs and 20 for the 59 unit mutant rows
(2,335 s of processor time). That run was made before `abort_unknown_opcode`
and eight tests of the design-review cases joined `make test`. In a later run
of `.ci/run` on eight cores those nine tests took 87 s of processor time in
all. The three corner builds of the top-level testbench
were moved from `make test` to `make test-slow` before that run. In a
`make ci` run on eight cores, made before ccache was added, their three
builds took 63 minutes of processor time and the rest of `make ci` about 165
(the mutant rows scaled from the 41 of 59 that had run), which on two cores
would have passed 100 minutes. No two-core run with them has been
made. `make test` still checks the lane and pipe counts in the unit
testbenches (`test-centers` at six lane and pipe counts, `test-tree-sys-p1`,
`test-tree-sys-p2`), but compares signatures across builds of the whole engine
only in `make test-slow`.

Each Verilator build groups its model code into `VBUILD_GROUPS` files and
compiles `VBUILD_JOBS` of them at a time, both the number of cores unless set
on the command line. Under `make -j`, as in `.ci/run`, the compiles take
make's job slots instead, so the builds of one run never start more compilers
than those slots. The top-level testbench build used to spend about 30
minutes in one compiler process, because every test of the group files was
inlined into one coroutine of 116,000 lines and `-j 2` put the model code in
only two files. Each group of `dv/top/group_tests.svh` now runs in a fork
branch of its own, and the largest function is 34,000 lines. From scratch,
with no compiler cache, `make test-top-build` then took 6.9 minutes of
wall-clock time on the eight cores of the shared machine, with other jobs
holding the load average at about 16: 19 s of Verilator, then eight
compiles at a time, 14 processor-minutes in all, the longest file 139 s of
processor time. The corner and coverage builds use the same rule.

These targets run outside `make ci`, because each takes from tens of minutes to
hours:

| Target | What it does | Why not in CI |
|---|---|---|
| `make test-slow` | the build matrix: three more top-level builds (lanes, pipes, slots, MAX_LOGN as 1-1-1-9, 4-2-3-10 and 4-1-4-9) run the tests at logn 2 and 3, and their SIGN_DET signatures are compared byte for byte with those of the default build 2-2-2-10 | each build takes about 17 to 21 processor-minutes to compile, too long for `make ci` on two cores |
| `make test-full` | `make test` and `make test-slow`, then logn 9 and 10 at the top level on every build, the logn 9 abort and wipe tests, a VERIFY started during a logn 10 SIGN and LOAD_KEY, and 20 more constrained-random seeds with keys up to logn 9 and VERIFY at every logn | a logn 10 SIGN alone is over 200,000 simulated cycles per build |
| `make perf` | SIGN of fixed-seed 48-byte messages at logn 9 and 10 with keys resident, VERIFY of each signature and LOAD_KEY at logn 10, on the default build, split over `PERF_JOBS` simulator processes (`PERF_MESSAGES` defaults to 1,000) | 1,000 messages are about 330 million simulated cycles |
| `make perf-summary` | the summary of `make perf` again from the chunk logs under `PERF_OUT` (`build/perf`), for the same `PERF_MESSAGES`, `PERF_KEYS` and `PERF_CHUNK`; fails on a chunk that has no log or no `TEST PASSED` line, an unparsed line, a missing figure or job, a cycle count that differs from the ports for a job that did not wait, or a missed target | reads logs only, but needs every chunk of the run |
| `make test-centers-full` | the crafted-center test with logn 9 added | 15 to 20 minutes |
| `make perf-fctx` | single jobs at logn 9 and 10 inside the F-context cluster | minutes per job |
| `make sweep-loadkey` | LOAD_KEY at every logn from 2 to 10 over `SWEEP_SEEDS` random initial states and three keys, split over `SWEEP_JOBS` processes | about one minute per seed |
| `make mutants-full` | applies each row of `dv/mutants/mutants.tsv` on a path between units to a copy of the tree and runs the top-level test named in its row; the rows are deliberate test bugs. In the last run all 12 rows were killed, ten by `degree_2`, M64 by `load_key_regions` and M65 by `strict_dispatch` (doc/test_plan.rst) | a top-level build per row, 11 to 16 minutes each |
| `make coverage` | `make test` and `make test-slow` again with Verilator line, branch and user coverage in `build/coverage`, then one job of each opcode at logn 9 and at logn 10 on the default build (`degree_9_each_opcode`, `degree_10_each_opcode`, about 1.4 million cycles), then the merged per-unit summary, the annotated sources and the hit counts of the top-level cover points (doc/test_plan.rst); fails on a failing test, a missing coverage file or a unit without points | every testbench and the four top-level builds are built again with coverage instrumentation |
| `make sweep-lite-rw` | `lite_read_write_together` over `LITE_SWEEP_SEEDS` case and simulator seeds (100 by default), split over `LITE_SWEEP_JOBS` processes | about ten seconds per seed after the top-level build |
| `make synth` | the flow's synthesis of the default build at full size (`syn/config.mk`, `syn/constraint.sdc`), then timing of the netlist at the slow corner, cells per unit, macros and the worst paths; fails on a missing report or section | over an hour |
| `make pnr BLOCK=name` | the flow from synthesis through detailed routing of one unit (`rf_fp_mul`, `rf_ntt` or `rf_keyx`) with the same `syn/config.mk` and `syn/constraint.sdc`, then `make pnr-report`: cells, utilization, setup, hold, recovery and removal slack and the setup and hold TNS at both WC and BC, router DRC count and wire length, from the routed wires; fails on a missing report or section, an unparsed line, any negative slack or any DRC violation | one to two hours per unit |
| `make pnr-boundary BOUNDARY_NETLIST=file` | arrival and required times at the boundary of every instance of the three units in a whole-engine synthesis netlist, printed as `constraint.sdc` lines | loads the whole-engine netlist |
| `make gls BLOCK=name` | records the unit's inputs and outputs at every rising edge while its unit test runs on the RTL (`rf_fp_mul` in the FPU test, `rf_ntt` in the NTT test, `rf_keyx` in the F-context test), then replays the first `GLS_CYCLES` cycles (10,000) in Icarus from X on the netlist that `make pnr-report` last wrote (the routed one after `make pnr`, or `GLS_NETLIST`), with the platform's cell models and the macro models of `dv/unit/ram/models`; every output must match once reset is released (for `rf_fp_mul`, which has no reset, from the sixth cycle) | the cell models run a few dozen cycles a second |
| `make gls-top` | `make gls-cells` first: Verilog models of the platform's cells, which Yosys builds from the RVT Liberty files into `build/gls-cells`, compared with the platform's UDP models in Icarus. Then the top-level testbench is built in Verilator around the whole-engine netlist of `make synth` for `SYNTH_BUILD` (or `GLS_TOP_NETLIST`), each combinational cell written as assign lines from those models and the macro models of `dv/unit/ram/models`, and runs `degree_2` from random initial state against the model's cases; the checks that read inside the engine are left out (doc/test_plan.rst) | the netlist has 699,222 cells at the smallest build (1-1-1-9) and 976,010 at the default build; on the smallest, Verilator ran 17 minutes and reached 6.5 GB before the machine's memory limit stopped it, and the target has not run to its end (doc/known_issues.rst) |
| `make gls-top-reset` | the same netlist in Icarus with the platform's UDP cell models (the gates of each combinational cell written as assign lines, the flops without their timing sections), every flop and macro word X at time zero: `rst_n` is held low for 8 cycles and released, and each AXI4 and AXI4-Lite valid and ready, the AXI4-Lite `bresp` and `rresp`, `irq` and `trng_ready` must be 0 or 1 in each of the next `GLS_RESET_CYCLES` cycles (200) | the Icarus build of the smallest build's netlist takes 5.1 GB, and the default build's netlist is about 40 % larger |

## Measured results

Cycle counts at the default build (two lanes, two FP pipes). Each figure names
the target that printed it.

| Job | Figure | Target | Requirement |
|---|---|---|---|
| SIGN logn 9 | mean 103,224 cycles over 1,000 messages (101,465 to 105,327), descriptor fetch to completion write | `make perf` | mean at most 150,000 over 1,000 messages |
| SIGN logn 10 | mean 206,644 cycles over 1,000 messages (204,502 to 209,012) | `make perf` | mean at most 320,000 over 1,000 messages |
| VERIFY logn 9 | mean 7,196 cycles over 1,000 signatures, at most 7,250 | `make perf` | at most 9,000 |
| VERIFY logn 10 | mean 14,555 cycles over 1,000 signatures, at most 14,608 | `make perf` | at most 18,000 |
| VERIFY during a logn 10 SIGN or LOAD_KEY | at most 8,340 cycles at logn 9 and 15,629 at logn 10 | `make test-full` (`verify_during_f_jobs`) | at most 9,000 and 18,000 |
| LOAD_KEY logn 10 | 445,761 to 445,801 cycles over 24 jobs | `make perf` | at most 600,000 |
| SIGN, SIGN_DET, LOAD_KEY inside the F context | SIGN 104,293 and 206,451, SIGN_DET 103,595 and 206,288 at logn 9 and 10, LOAD_KEY 443,677 at logn 10; before pass chaining 110,617, 218,495, 109,920, 218,334 and 515,181 | `make perf-fctx` | none at this boundary |
| F-context wipe after a normal job | 2^MAX_LOGN + 18 cycles from the cycle after the entry leaves the F context until it is free: 1,042 at the default build and at 4-2-3-10, 530 at 1-1-1-9 and 4-1-4-9, after jobs of logn 2 and 3 (and logn 9 at the default build) | `make test-top-wipe_after_jobs`, `make test-top-wipe-<build>`, `make test-top-wipe_after_jobs_logn9` | none |
| Wipe after reset | `STATUS.WIPE_DONE` 2^(MAX_LOGN+1) + 6 cycles after `rst_n` rises, set by the key-region wipe: 2,054 at MAX_LOGN 10 (contexts F and V free after 1,046 at the default build) and 1,030 at MAX_LOGN 9 | `make test-top-reset_wipe`, `make test-top-wipe-<build>` | none |
| Back-to-back SIGN of one queue, logn 3 | entries 5,440 cycles apart, of which the second job counts 4,429, so the wipe holds the next job about 1,010 cycles (1,018 for SIGN_DET) | `make test-top-wipe_after_jobs` | none |
| SamplerZ pair, two lanes | mean 101.3 cycles over 302 random pairs | `make test-sampz` | at most 105 |
| Synthesis, default build at full size | 976,010 cells, 250,043 um2, 89 macros, worst setup slack +450.9 ps (WNS 0, TNS 0) at the slow corner before placement, reset synchronizer paths left out; the tightest endpoints are the squared-norm register of the rf_ntt context port, reached from the rf_keyx state through the coefficient input (56 levels) | `make synth` | no negative slack at 3.0 ns |
| Layout of rf_fp_mul | 22,875 cells, 45.4 % of a 6,357 um2 core, routed with no router DRC violation and 79,843 um of wire. Setup slack +711.5 ps at WC and +1,053.0 ps at BC, hold +52.8 ps at WC and +44.2 ps at BC, TNS 0, under the boundary delays it was laid out with; +618.5, +891.0, +49.8 and +41.2 ps under the current `syn/constraint.sdc` (`PNR_RETIME_SDC`); no reset, so no recovery or removal check | `make pnr BLOCK=rf_fp_mul`, `make pnr-report BLOCK=rf_fp_mul` | routed, no negative setup or hold slack at WC and BC, no DRC violation |
| Layout of rf_ntt | 42,907 cells and 16 fakeregfile_128x64 macros, 46.9 % of a 20,889 um2 core, laid out under its boundary delays in `syn/constraint.sdc`. Routed with no router DRC violation and 214,715 um of wire. Setup slack +331.9 ps at WC and +1,347.9 ps at BC, hold +51.4 ps at WC and +10.9 ps at BC, recovery +1,457.8 and +1,803.5 ps, removal +105.2 and +72.0 ps, TNS 0 | `make pnr BLOCK=rf_ntt` | as above |
| Layout of rf_keyx | 20,277 cells, 15.2 % of a 14,249 um2 core sized for its 4,061 ports, which take all four edges. Routed with no router DRC violation and 170,338 um of wire. Under the boundary delays it was laid out with, setup slack +435.4 ps at WC and +877.3 ps at BC, hold +62.8 ps at WC and +37.5 ps at BC, recovery +1,492.3 and +1,842.2 ps, removal +65.9 and +63.9 ps, TNS 0. Under the current `syn/constraint.sdc` setup is +360.2 and +616.3 ps and the other checks are unchanged | `make pnr BLOCK=rf_keyx`, `make pnr-report BLOCK=rf_keyx` with and without `PNR_RETIME_SDC` | as above |

The whole engine is synthesized and timed (`make synth`) but not laid out. At
about 980,000 cells it is beyond this machine, where about 30,000 cells route
in an hour and 60,000 cells take 18 GB of its 24 GB. The layout covers three
units that fit and whose paths set the clock: rf_fp_mul, the densest pipeline
of the FP pipes and sampler lanes, rf_ntt with both context ports and its
register-file macros, and rf_keyx, the slowest unit at synthesis. Each is laid
out alone at its default configuration by `make pnr`, with the arrival and
required times at its boundary in the whole-engine synthesis as port delays
(`syn/constraint.sdc`, written by `make pnr-boundary`). The whole-engine
synthesis keeps rf_ntt as a module for this. The boundary delays now in
`syn/constraint.sdc` come from a `make synth` of the RTL before the NTT memory
request registers and the TRNG change, neither of which changes a port of the
three units. rf_ntt was laid out under them. rf_fp_mul and rf_keyx were laid
out under the delays of an earlier synthesis and timed again under the current
ones with `PNR_RETIME_SDC`. All three layouts are of the current RTL.

`make gls` replayed each routed netlist from X against a recording of the
current RTL, with the platform's cell models, and matched in every compared
cycle: rf_fp_mul for 10,000 cycles (9,995 compared, from the sixth cycle),
rf_keyx for 23,000 cycles (22,996 compared, `GLS_CYCLES=23000`, which take in
its first busy stretch of the F-context test from cycle 20,500 to 22,724) and
rf_ntt for 10,000 cycles (9,996 compared).

`make gls-cells` compared the 192 cell models that Yosys builds from the RVT
Liberty files with the platform's UDP models and found no difference.

`make gls-top-reset` passed on the netlist of the default build that `make
synth` wrote from the current RTL (976,010 cells). From X, with 8 cycles of
reset, all 16 control bits were 0 or 1 in each of the 200 cycles after
release. The Icarus build took 63 s and 7.0 GB, the simulation 55 s and
2.1 GB. `make gls-top-reset SYNTH_BUILD=1-1-1-9` passed the same way on the
netlist of the smallest build (699,222 cells), synthesized from the RTL before
the NTT memory request registers and the TRNG change.
`make gls-top` has not run to its end on a whole-engine netlist
(doc/known_issues.rst).

`make perf` ran messages 0 to 999 of each degree with `PERF_MESSAGES=1000` in
21 chunks on five simulator processes: 347,786,883 simulated cycles in 8,904 s
of wall-clock time on a shared eight-core machine. It ran on the RTL before the
wipe after reset and the hold-flag assertion of the rf_dma read buffer, which
act before the first job and in simulation only. Its testbench posted the next
job as soon as the previous one completed, so 43 jobs (20 SIGN at logn 9 and 23
LOAD_KEY) waited in their head buffer for the wipe after the job before them,
which the cycle count leaves out by rule. The testbench checked each of them
against its interval at the ports and passed every chunk. The summary printed
by that run failed on them, because it compared every job for equality, and
`make perf-summary` on copies of the same logs lists them as waited and
passes. The perf tests now post each job only once `STATUS.IDLE` is set.
The wipe lowers SIGN throughput
of one queue by about 1,010 cycles per job, about 1 % at logn 9 and 0.5 % at
logn 10 (computed from the means above, not measured). The NTT memory request
registers, which end every NTT pass one cycle later, and the TRNG handshake
that closes in the cycle a bus timeout expires came after that run, so the
`make perf` figures are of the earlier RTL.

The synthesis is of the current RTL. It is timed before placement with
high-fanout nets unbuffered, and the paths from the reset synchronizer are
left out because the reset net is unbuffered before placement. Timing at
333 MHz after placement is shown for the three laid-out units alone. See
doc/known_issues.rst.

Cells and area per unit from the same `make synth` (hierarchical instances of
the default build; the key regions and the work memory are mostly macro area):

| Unit | Cells | Area um2 | Share of area |
|---|---|---|---|
| rf_fctx (F context, all below) | 698,770 | 111,878.0 | 44.7 % |
| rf_fpu (two pipes, divider) | 346,971 | 45,767.0 | 18.3 % |
| rf_sampz (two lanes) | 161,792 | 19,657.8 | 7.9 % |
| rf_fft (with the work memory) | 108,618 | 36,283.6 | 14.5 % |
| rf_tree | 28,989 | 3,819.6 | 1.5 % |
| rf_sign | 29,773 | 3,725.1 | 1.5 % |
| rf_keyx | 15,922 | 1,824.9 | 0.7 % |
| rf_key_regions | 17,431 | 91,154.8 | 36.5 % |
| rf_keccak | 102,111 | 12,555.3 | 5.0 % |
| rf_const | 34,734 | 12,948.3 | 5.2 % |
| rf_dma | 43,445 | 6,636.5 | 2.7 % |
| rf_hostq | 30,325 | 3,916.8 | 1.6 % |
| rf_ntt (core, two ports, two memories) | 38,892 | 9,432.3 | 3.8 % |
| rf_seq | 10,235 | 1,514.9 | 0.6 % |

### Coverage

Line and branch coverage per `rtl/` folder from `make coverage`, counted in
Verilator's coverage points (a line point is one block of statements). The
run was made on the RTL of the current tree, before the last changes to tests
and documents. The figures merge every run of `make test` and
`make test-slow`: the 59 top-level tests at the default build, the 14 tests of
the three corner builds and 27 unit runs, with `degree_9_each_opcode` and
`degree_10_each_opcode` of `make coverage-degrees`, 102 coverage files in all.
Every test passed. Simulation-only blocks and function bodies are left out, as
doc/test_plan.rst describes, which also gives the hit count of every
functional cover point; all 198 bins were hit. The target is 90 % of lines and
of branches in every unit.

| Folder | Units | Line points | Branch points |
|---|---|---|---|
| `rtl/hostq` | rf_hostq | 98.6 % (72 of 73) | 98.0 % (145 of 148) |
| `rtl/dma` | rf_dma | 100.0 % (61 of 61) | 99.0 % (99 of 100) |
| `rtl/keccak` | rf_keccak | 96.9 % (62 of 64) | 95.5 % (63 of 66) |
| `rtl/fpu` | rf_fpu | 98.9 % (93 of 94) | 100.0 % (124 of 124) |
| `rtl/fft` | rf_fft | 100.0 % (134 of 134) | 99.4 % (179 of 180) |
| `rtl/keyx` | rf_keyx, rf_key_regions | 100.0 % (88 of 88) | 98.9 % (174 of 176) |
| `rtl/tree` | rf_tree | 96.6 % (86 of 89) | 97.8 % (88 of 90) |
| `rtl/sampz` | rf_sampz | 100.0 % (82 of 82) | 100.0 % (96 of 96) |
| `rtl/sign` | rf_sign | 100.0 % (112 of 112) | 99.1 % (226 of 228) |
| `rtl/ntt` | rf_ntt | 97.3 % (110 of 113) | 100.0 % (142 of 142) |
| `rtl/seq` | rf_seq | 95.5 % (106 of 111) | 97.8 % (219 of 224) |
| `rtl/const` | rf_const | 97.4 % (38 of 39) | 97.7 % (84 of 86) |
| `rtl/common` | shared pieces | 100.0 % (26 of 26) | 100.0 % (40 of 40) |
| `rtl/top` | rf_falcon, rf_fctx | 100.0 % (18 of 18) | 98.6 % (71 of 72) |
