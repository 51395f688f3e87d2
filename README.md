# Richford-PQC

Richford-PQC is a Falcon lattice-signature engine for the root of trust of a
hardware security module. It loads and expands private keys, signs with a
random or a deterministic salt, verifies and zeroizes at every degree from 4 to
1,024. Fast Fourier sampling is bit-exact IEEE 754 binary64, so a deterministic
signature is the same across runs, queues, lane counts, FP pipes and key slots.
The design is hand-written SystemVerilog on one 333 MHz clock for ASAP7.

This is version 1.1 of the engine, whose `ID` register reads `0x52460101`:
`NAME` 0x5246 (ASCII `RF`) in bits 31:16, `MAJOR` 1 in bits 15:8 and `MINOR` 1
in bits 7:0 (Interface, section Register fields). Version 1.1 adds `KEYGEN`
(opcode 0x06), which generates a key pair inside the engine from a TRNG or
memory seed, expands it into a key region as `LOAD_KEY` does and writes the
public key and, if asked, the key source image (Interface, section Key
generation). The flow unit `rf_kgen` and the NTRU solver `rf_ntru` run in
context F. The closure of version 1.1 is not complete, and Known issues lists
what is open, among them the layout of `rf_ntru`, the fixed count of the solve
phase and the `KEYGEN` performance figures.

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
  256-entry completion ring, per-job abort and a level interrupt.
- LOAD_KEY with key checks, SIGN, SIGN_DET, VERIFY and ZEROIZE in three
  contexts, so a signing or key-expansion job, a verification and a
  zeroization can be in flight together.
- KEYGEN from a 48-byte TRNG or memory seed: candidate sampling with the
  integer checks, the Gram-Schmidt and invertibility checks, the NTRU solve in
  rf_ntru, expansion by rf_keyx with the checks of LOAD_KEY, and then the
  public key and, if asked, the key source image. A memory seed gives the same
  key on every build. `KEYGEN_LIMIT` bounds the rejected candidates.
- An abort stops a job at any step within the bounds of Interface, section
  Stopping a job, including ffSampling, the message read of a VERIFY and the
  signature write.
- A SIGN or SIGN_DET that ends `VERIFY_FAIL` or `LIMIT` puts no write burst
  on the bus.
- A bus timeout is a terminal fault. Dispatch stops, both contexts wipe their
  stores without using the master, and `STATUS.IDLE` is set once the fault
  wipe of every context has ended. The engine then waits for reset.
- After every LOAD_KEY, SIGN and SIGN_DET context F wipes its memories,
  sponges, sampler and datapath registers and the F read buffer of rf_dma
  before it takes another job, and `STATUS.IDLE` stays low until the wipe has
  finished. A ZEROIZE of the key of the last F job completes only after that
  wipe.
- After reset the engine wipes every key region and both contexts before it
  sets `STATUS.WIPE_DONE` and dispatches a job.
- Binary64 datapath with one rounding per operation, exact subnormals and no
  fused operations, in the fixed order of the document Arithmetic and operation
  order.
- Pass chaining in rf_fft, so the walker, the leaf engine, rf_keyx and
  rf_sign issue dependent passes back to back.
- SamplerZ lanes with a fixed 78-cycle trial, speculative issue and a tape
  that gives the same output for one, two or four lanes.
- SHAKE256 with three interleaved sponges. SIGN_DET reads its message once
  and hashes it into the target and the seed together.
- Build parameters in one configuration struct (`rf_pkg::rf_cfg_t`):
  SAMPLER_LANES 1, 2, 4, FP_PIPES 1, 2, KEY_SLOTS 1 to 4, MAX_LOGN 9, 10. In
  synthesis every array over 4,096 bits is placed in a macro behind the RAM
  wrappers.
- A C register header, `sw/include/rf_regs.h`.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, with `.f` file lists (`rtl/rf_falcon.f` is the whole engine) |
| `rtl/ntru/` | the NTRU solver of key generation |
| `rtl/kgen/` | the key generation flow unit with its candidate sampler, Gram-Schmidt and invertibility checks and key image unit |
| `dv/model/` | Python transaction-level reference model (`rfmodel`) and its self-test |
| `dv/unit/`, `dv/top/` | unit testbenches and the top-level testbench |
| `dv/gls/` | gate-level testbenches, the port recorder and the netlist and cell-model scripts |
| `dv/common_tb/` | AXI4 memory model and AXI4-Lite driver |
| `dv/mutants/` | the mutant table (deliberate test bugs, applied to copies only) |
| `formal/` | SymbiYosys proofs |
| `syn/` | configuration, constraints and make fragments of the OpenROAD flow on ASAP7 |
| `scripts/` | elaboration, mutant, coverage and report scripts |
| `doc/` | interface specification, architecture, arithmetic order, design review, test plan, known issues |
| `sw/include/` | register header |

## Build and test

The test command is `make ci`. `.ci/run` installs what it needs (apt
`openssl`, `make`, `python3-venv` and `ccache`, and the Python packages of
`dv/requirements.txt` in a private environment), expects Verilator, slang and
Yosys with `read_slang` on the PATH, and runs `make -j$(nproc) ci`. Every
Verilator build compiles through ccache in `build/ccache`. A build groups its
model code into `VBUILD_GROUPS` files and compiles `VBUILD_JOBS` at a time,
both the number of cores unless set, and under `make -j` it takes its
compiles from make's job slots instead.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every unit and on the engine at the default and corner builds, with the waivers of `rtl/lint.vlt`, each with its reason |
| `make elab` | Yosys (`read_slang`) elaborates every top and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make docs` | every page of `doc/` parses as reStructuredText |
| `make test` | the model self-test, every unit testbench, the crafted-center test at logn 2 and 3 on six lane and pipe counts, and the 78 top-level tests of `make test-top` at the default build (Test plan) |
| `make formal` | the SymbiYosys proofs at logn 2 and 3 (also at logn 1 for the NTRU op engine, and at every logn up to 10 for the latency of the GCD unit and of the multiply-subtract sequencer of the NTRU solver) and their cover tasks |
| `make mutants` | each unit row of `dv/mutants/mutants.tsv` applied to a copy of the tree and run against its unit test |

`make ci` runs lint, elaboration, the document check and the tests first, then
the proofs, then the mutants. These targets run outside it, because each
takes from tens of minutes to hours:

| Target | What it does |
|---|---|
| `make test-slow` | three more top-level builds (lanes, pipes, slots, MAX_LOGN as 1-1-1-9, 4-2-3-10 and 4-1-4-9) run the tests at logn 2 and 3 and the wipe tests, and their SIGN_DET signatures are compared byte for byte with those of the default build 2-2-2-10 |
| `make test-full` | `make test` and `make test-slow`, then `degree_4` to `degree_10` on every build that holds the degree, the top-level tests at logn 9 and 10 on the default build, and 20 more constrained-random seeds (Test plan) |
| `make perf` | SIGN of fixed-seed 48-byte messages at logn 9 and 10 with keys resident, VERIFY of each signature and LOAD_KEY at logn 10, on the default build, over `PERF_MESSAGES` (1,000) messages in `PERF_JOBS` processes. `make perf-summary` prints the summary again from the chunk logs |
| `make perf-fctx` | single jobs at logn 9 and 10 inside the F-context cluster |
| `make test-centers-full` | the crafted-center test with logn 9 added |
| `make sweep-loadkey` | LOAD_KEY at every logn from 2 to 10 over `SWEEP_SEEDS` random initial states and three keys |
| `make sweep-lite-rw` | `lite_read_write_together` over `LITE_SWEEP_SEEDS` (100) case and simulator seeds |
| `make sweep-cutoff` | a KEYGEN at logn 2 and 4 cut off by a ZEROIZE of its region every `SWEEP_CUTOFF_STEP` (50) cycles of the job and at every cycle of a window in the solve, on the default and the 4-1-4-9 build, in `SWEEP_CUTOFF_JOBS` (2) processes (`make sweep-cutoff-default`, `make sweep-cutoff-4-1-4-9` for one build) |
| `make mutants-full` | each row of `dv/mutants/mutants.tsv` on a path between units applied to a copy of the tree and run against the top-level test of its row |
| `make coverage` | `make test` and `make test-slow` again with line, branch and user coverage, one job of each opcode at logn 9 and 10, and the merged per-unit summary with the hit counts of the functional cover points |
| `make synth` | synthesis of the default build at full size (`syn/config.mk`, `syn/constraint.sdc`), timing at the slow corner, cells per unit, macros and the worst paths, and fails on any negative setup slack at the slow corner. With `BLOCK=name` the same for one unit alone, with the paths from its `rst_n` port left out |
| `make pnr BLOCK=name` | the flow through detailed routing of `rf_fp_mul`, `rf_ntt`, `rf_keyx`, `rf_ntru` or one of its units `rf_ntru_core`, `rf_ntru_gcd`, `rf_ntru_babai` and `rf_ntru_ctrl`, then `make pnr-report`, which gives the slack at WC and BC, the router DRC count and the wire length and fails on any negative slack or DRC violation |
| `make pnr-boundary BOUNDARY_NETLIST=file` | the arrival and required times at the boundary of the three units in a whole-engine netlist, as `constraint.sdc` lines |
| `make gls BLOCK=name` | records a unit's ports in its unit test on the RTL and replays the first `GLS_CYCLES` (10,000) cycles from X on its routed netlist in Icarus with the platform's cell models |
| `make gls-top` | `make gls-cells` (Verilog cell models built by Yosys from the RVT Liberty files, compared with the platform's UDP models), then `degree_2` on the whole-engine netlist of `make synth` in the top-level testbench under Verilator |
| `make gls-top-reset` | the whole-engine netlist in Icarus from X: after 8 cycles of reset every control output must be 0 or 1 for `GLS_RESET_CYCLES` (200) cycles |

## Measured results

Cycle counts are at the default build (two lanes, two FP pipes), from
descriptor fetch to completion write as Interface, section Cycle count,
defines them.

| Result | Figure | Target | Requirement |
|---|---|---|---|
| SIGN logn 9 | mean 103,246.9 cycles over 1,000 messages (101,506 to 105,312) | `make perf` | mean at most 150,000 |
| SIGN logn 10 | mean 206,672.5 cycles over 1,000 messages (204,514 to 209,071) | `make perf` | mean at most 320,000 |
| VERIFY logn 9 | mean 7,228.1 cycles over 1,000 signatures, at most 7,278 | `make perf` | at most 9,000 |
| VERIFY logn 10 | mean 14,595.7 cycles over 1,000 signatures, at most 14,649 | `make perf` | at most 18,000 |
| LOAD_KEY logn 10 | 445,874 to 445,919 cycles over 24 jobs | `make perf` | at most 600,000 |
| SamplerZ pair, two lanes | mean 101.3 cycles over 302 random pairs | `make test-sampz` | at most 105 |
| Wipe of context F after a job | 1,042 cycles at the default build | `make test-top-wipe_after_jobs` | none |
| Wipe after reset | `STATUS.WIPE_DONE` 2,054 cycles after `rst_n` rises at the default build | `make test-top-reset_wipe` | none |
| `STATUS.IDLE` after a bus fault | set 1,046 cycles after the timeout count expires at the default build, on every AXI channel, during a job, a descriptor fetch and a completion write | `make test-top-fault_idle_job`, `make test-top-fault_idle_fetch`, `make test-top-fault_idle_completion` | none |
| Synthesis, default build at full size | 1,396,593 cells, 326,116.2 um2, 108 macros, worst setup slack +23.9 ps (TNS 0) at the slow corner before placement, reset synchronizer paths left out. Synthesis took 1 h 19 min and 7.9 GB | `make synth` | no negative slack at 3.0 ns |
| Layout of rf_fp_mul | 22,875 cells, 45.4 % of a 6,357 um2 core, no router DRC violation, 79,843 um of wire. Setup +618.5 ps at WC and +891.0 ps at BC, hold +49.8 and +41.2 ps, TNS 0 (no reset, so no recovery or removal check) | `make pnr-report BLOCK=rf_fp_mul PNR_RETIME_SDC=$PWD/syn/constraint.sdc` | routed, no negative setup or hold slack at WC and BC, no DRC violation |
| Layout of rf_ntt | 42,907 cells and 16 fakeregfile_128x64 macros, 46.9 % of a 20,889 um2 core, no router DRC violation, 214,715 um of wire. Setup +331.9 ps at WC and +1,347.9 ps at BC, hold +51.4 and +10.9 ps, recovery +1,457.8 and +1,803.5 ps, removal +105.2 and +72.0 ps, TNS 0 | `make pnr BLOCK=rf_ntt` | as above |
| Layout of rf_keyx | 20,277 cells, 15.2 % of a 14,249 um2 core sized for its 4,061 ports, no router DRC violation, 170,338 um of wire. Setup +360.2 ps at WC and +616.3 ps at BC, hold +62.8 and +37.5 ps, recovery +1,492.3 and +1,842.2 ps, removal +65.9 and +63.9 ps, TNS 0 | `make pnr-report BLOCK=rf_keyx PNR_RETIME_SDC=$PWD/syn/constraint.sdc` | as above |
| NTRU solve logn 9 (rf_ntru alone) | 2,078,134 cycles from the last beat of g to the completion, with every traced value equal to the model's, on the RTL before the last two changes of the conversions (the flush of split residue chains and the write row formed by truncation) | `make test-ntru-solve-slow` | at most 2,800,000 (solve budget) |
| NTRU solve logn 10 (rf_ntru alone) | 6,475,749 cycles, as above | `make test-ntru-solve-slow` | at most 7,000,000 (solve budget) |
| Synthesis of rf_ntru alone | 317,558 cells, 54,624 um2, 12 macros, worst setup slack +270.7 ps (TNS 0) at the slow corner before placement, `rst_n` port paths left out | `make synth BLOCK=rf_ntru` | no negative slack at 3.0 ns |
| Layout of rf_ntru at full size | not routed, stopped by a 75-minute cap in clock tree synthesis, on an earlier RTL of the solver. 317,976 cells and 12 macros placed at 45 % of a 121,351 um2 core, setup +4.4 ps at WC (TNS 0) after detailed placement, with placement parasitics and an ideal clock. After the clock tree (1,723 buffers, 25,484 register sinks) setup was repaired to +1.5 ps, and hold repair started at -714.6 ps on 10,513 endpoints and had reached -636.7 ps when the cap ended the run. Synthesis took 17 min, floorplan 11 min and placement 43 min, with a peak of 4.1 GB in global placement | `make pnr BLOCK=rf_ntru` | routed, no negative setup or hold slack at WC and BC, no DRC violation |
| Synthesis of rf_ntru_core alone | 210,622 cells, 37,853.8 um2, 8 fakeram_256x128 macros, worst setup slack +359.5 ps (TNS 0) at the slow corner before placement, `rst_n` port paths left out | `make synth BLOCK=rf_ntru_core` | no negative slack at 3.0 ns |
| Synthesis of rf_ntru_gcd alone | 88,738 cells, 13,885.8 um2, 4 fakeram_256x64 macros, worst setup slack +1,099.1 ps (TNS 0) at the slow corner before placement, `rst_n` port paths left out | `make synth BLOCK=rf_ntru_gcd` | no negative slack at 3.0 ns |
| Synthesis of rf_ntru_ctrl alone | 26,114 cells, 3,320.3 um2, no macro, worst setup slack +488.3 ps (TNS 0), as above | `make synth BLOCK=rf_ntru_ctrl` | as above |
| Synthesis of rf_ntru_babai alone | 4,673 cells, 623.3 um2, no macro, worst setup slack +1,336.8 ps (TNS 0), as above | `make synth BLOCK=rf_ntru_babai` | as above |
| Layout of rf_ntru_babai | 5,451 cells, 48.5 % of a 1,374 um2 core, no router DRC violation, 17,036 um of wire. Setup +1,110.5 ps at WC and +1,644.4 ps at BC, hold +15.0 and +35.4 ps, recovery +1,724.9 and +1,939.6 ps, removal +23.9 and +54.9 ps, TNS 0. The flow took 7 min 41 s and 2.9 GB | `make pnr BLOCK=rf_ntru_babai` | routed, no negative setup or hold slack at WC and BC, no DRC violation |
| Layout of rf_ntru_ctrl | 29,391 cells, 48.8 % of a 7,349 um2 core, no router DRC violation, 118,513 um of wire. Setup +277.7 ps at WC and +781.9 ps at BC, hold +44.9 and +28.0 ps, recovery +1,550.8 and +1,837.7 ps, removal +76.3 and +64.7 ps, TNS 0. The flow took 57 min and 8.3 GB | `make pnr BLOCK=rf_ntru_ctrl` | as above |
| `.ci/run` on a clean clone, empty HOME, eight cores | passed in 31.9 minutes of wall-clock time, 144 processor-minutes | `.ci/run` (`make ci`) | none |

`make perf PERF_JOBS=5` simulated 349,928,728 cycles in 9,694 s on five
processes, with every job completing as the model expects and none waiting in
its head buffer. It ran on the RTL before the end of the fault wipe was shown
in `STATUS`, a change that acts only after a bus fault. Every top-level test
checks the `cycles` field of its jobs exactly and passes on the current RTL.
The other figures are of the current RTL unless marked.

The whole engine is synthesized and timed, but is too large for this machine
to lay out (Known issues). The layout covers three units that fit and
whose paths set the clock: rf_fp_mul, the densest pipeline of the FP pipes and
sampler lanes, rf_ntt with both context ports and its register-file macros, and
rf_keyx, the slowest unit at synthesis. Each is laid out alone at its default
configuration, with the arrival and required times at its boundary in the
whole-engine synthesis as port delays (`syn/constraint.sdc`, written by
`make pnr-boundary`). Those delays come from a `make synth` of the RTL before
the NTT memory request registers and the TRNG change, which change no port of
the three units. rf_fp_mul and rf_keyx were laid out under the delays of an
earlier synthesis, and their figures above are of their routed netlists timed
under the current `syn/constraint.sdc`.

`make gls` replayed each routed netlist from X against a recording of the
current RTL and matched in every compared cycle: rf_fp_mul for 10,000 cycles
(9,995 compared, from the sixth), rf_ntt for 10,000 (9,996 compared) and
rf_keyx for 23,000 (`GLS_CYCLES=23000`, 22,996 compared), which take in its
first busy stretch of the F-context test. `make gls-cells` found no
difference between the 192 cell models that Yosys builds from the RVT Liberty
files and the platform's UDP models. `make gls-top-reset` passed on the
default-build netlist of `make synth` in the Results table (1,396,593 cells): all
16 control bits were 0 or 1 in each of the 200 cycles after reset, with an
Icarus build of 91 s and 10.0 GB and a simulation of 70 s and 2.9 GB.

The solver rf_ntru is ten times the size that routes in an hour here.
`make pnr BLOCK=rf_ntru` was run once at full size, under a 12 GB address
space limit and a 75-minute cap, and reached clock tree synthesis (Results
table). The solver is therefore laid out unit by unit, from the same
`syn/config.mk` and `syn/constraint.sdc`. None of its units is instantiated
in the engine yet, so there are no boundary delays for them, and every port
keeps the engine's port budget of 900 ps (100 ps minimum). rf_ntru_babai and
rf_ntru_ctrl are routed. rf_ntru_gcd (88,738 cells) and rf_ntru_core (210,622 cells) are too large to route
here in the time that was available and are not laid out.
`make gls BLOCK=rf_ntru_babai` recorded 625,982 cycles of
`test-ntru-babai` (stand-ins of the op engine and rf_fft, a quarter of the
beats held back). The default replay of 10,000 cycles passed, and
`make gls-replay BLOCK=rf_ntru_babai GLS_CYCLES=0` replayed the whole
recording from X in 38 minutes with every one of the 625,978 compared cycles
equal to the RTL.
`make gls BLOCK=rf_ntru_ctrl` recorded 796,822 cycles of `test-ntru-ctrl`
(stand-ins of the solver units) and replayed the first 10,000 from X, with
all 9,996 compared cycles equal to the RTL. The rest of that recording has
not been replayed.

`make gls-top SYNTH_BUILD=1-1-1-9` passed `degree_2` (six jobs, 55,985
cycles, every `cycles` field within its bounds and every result equal to the
model's) on the netlist of `make synth SYNTH_BUILD=1-1-1-9` of the RTL before the
key generation passes of rf_fft: 695,132 cells, of which the copies of each kept unit with identical
bodies (11 of rf_fp_add, 5 of rf_fp_mul and others) are merged into one
module, leaving 455,165 combinational and 59,373 sequential cells to
Verilator. Verilator took 929 s and 6.0 GB, the C++ compile with three jobs
519 s and 2.8 GB in its largest process, and the simulation 47 s. The
netlist of the default build has not been simulated (Known issues).

`make coverage` measures every folder of `rtl/` and fails when a folder is
missing from its unit list or a unit is below 90 % of its line or branch
points. It has no complete run on the current tree (Known issues). A partial
merge of 88 coverage files of a run on the RTL before the region decode mend
for slots outside the build and the sizing of the NTT twiddle RAMs (every
unit run, the corner-build tests of `make test-slow` and 17 top-level tests
of the default build) gave at least 95.6 % of line points and 95.5 % of branch
points in every folder, `rtl/ntru/` at 98.9 % and 99.1 % and `rtl/kgen/` at
99.1 % and 97.5 %, and hit 158 of the 223 functional bins. In `make mutants`
(`.ci/run` above) every one of the 108 unit rows, those of `rtl/ntru/` and
`rtl/kgen/` among them, is killed except M31 and M32, which are waived as equivalent. `make mutants-full` killed all 12 top rows on the RTL before
the F read buffer of rf_dma was cleared between F jobs.

Cells and area per unit come from the same `make synth`, as hierarchical
instances of the default build. The key regions and the work memory are mostly
macro area.

| Unit | Cells | Area um2 | Share of area |
|---|---|---|---|
| rf_fctx (F context, all below) | 1,099,199 | 176,692.9 | 54.2 % |
| rf_fpu (two pipes, divider) | 344,964 | 45,141.3 | 13.8 % |
| rf_sampz (two lanes) | 161,916 | 19,596.4 | 6.0 % |
| rf_fft (with the work memory) | 112,592 | 36,763.4 | 11.3 % |
| rf_kgen (with rf_ntru) | 395,479 | 64,807.8 | 19.9 % |
| rf_tree | 29,329 | 3,842.6 | 1.2 % |
| rf_sign | 29,433 | 3,674.3 | 1.1 % |
| rf_keyx | 16,096 | 1,840.1 | 0.6 % |
| rf_key_regions | 17,431 | 91,154.8 | 28.0 % |
| rf_keccak | 99,618 | 12,331.6 | 3.8 % |
| rf_const | 56,062 | 24,316.8 | 7.5 % |
| rf_dma | 43,729 | 6,687.5 | 2.1 % |
| rf_hostq | 30,942 | 3,941.1 | 1.2 % |
| rf_ntt (core, two ports, two memories) | 38,932 | 9,443.4 | 2.9 % |
| rf_seq | 10,613 | 1,541.6 | 0.5 % |
