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
- Binary64 datapath with one rounding per operation, exact subnormals and no
  fused operations, in the order of doc/falcon_math.rst.
- SamplerZ lanes with a fixed 78-cycle trial, speculative issue and a tape
  that gives the same output for one, two or four lanes.
- SHAKE256 with three interleaved sponges. SIGN_DET reads its message once and
  hashes it into the target and the seed at the same time.
- Build parameters in one configuration struct (`rf_pkg::rf_cfg_t`):
  SAMPLER_LANES 1, 2, 4, FP_PIPES 1, 2, KEY_SLOTS 1 to 4, MAX_LOGN 9, 10.
- A C register header in `sw/include/rf_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, with `.f` file lists (`rtl/rf_falcon.f` is the whole engine) |
| `dv/model/` | Python transaction-level reference model (`rfmodel`) and its self-test |
| `dv/unit/`, `dv/top/` | unit testbenches and the top-level testbench |
| `dv/common_tb/` | AXI4 memory model and AXI4-Lite driver |
| `dv/mutants/` | the mutant table (deliberate test bugs, applied to copies only) |
| `formal/` | SymbiYosys proofs |
| `doc/` | specification, architecture, arithmetic order, design review, test plan, known issues |
| `sw/include/` | register header |

## Build and test

The test command is `make ci`. It runs lint, elaboration, the document check and the tests first, then the proofs, then the mutants:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every unit and on the engine at the default and corner builds; waivers are in `rtl/lint.vlt`, each with its reason |
| `make test` | the model self-test, every unit testbench and the top-level tests, on fixed seeds with assertions on |
| `make elab` | Yosys (`read_slang`) elaborates every top and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make docs` | every page of `doc/` parses as reStructuredText |
| `make formal` | the SymbiYosys proofs at logn 2 and 3, each bounded proof at the depth its `.sby` file states |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` to a copy of the tree and runs its test; the rows are deliberate test bugs |

`.ci/run` installs what these need (apt `openssl`, and the Python packages of
`dv/requirements.txt` in a private environment) and then runs `make -j6 ci`,
which took 21 minutes on an eight-core machine. It
expects Verilator, slang and Yosys with `read_slang` on the PATH.

## Measured results

Cycle counts at the default build (two lanes, two FP pipes). Each figure names
the target that printed it.

| Job | Figure | Target | Requirement |
|---|---|---|---|
| VERIFY logn 9 | 7,138 cycles, descriptor fetch to completion write | `make top_smoke` | at most 9,000 |
| VERIFY logn 10 | 14,510 cycles, descriptor fetch to completion write | `make top_smoke` | at most 18,000 |
| SamplerZ pair, two lanes | mean 101.3 cycles over 302 random pairs | `make test-sampz` | at most 105 |
| LOAD_KEY logn 10 | 515,181 cycles inside the F context, one key | `make perf-fctx` | at most 600,000 from fetch to completion |
| SIGN logn 9 | 110,617 cycles inside the F context, one message (SIGN_DET 109,920) | `make perf-fctx` | mean at most 150,000 over 1,000 messages |
| SIGN logn 10 | 218,495 cycles inside the F context, one message (SIGN_DET 218,334) | `make perf-fctx` | mean at most 320,000 over 1,000 messages |
| LOAD_KEY, SIGN_DET, SIGN, VERIFY, ZEROIZE at logn 2 and 3 | 4,737 to 6,429, 2,082 to 5,266, 2,124 to 5,142, 479 to 576 and 2,072 to 2,105 cycles, descriptor fetch to completion write | `make test-top` | none at these degrees |

The SIGN and LOAD_KEY figures are single jobs measured at the F-context
cluster, not the 1,000-message mean from descriptor fetch to completion write
that the requirement names. That measurement has not been run. Timing at
333 MHz has not been checked by synthesis. See doc/known_issues.rst.
