Architecture
============

Richford-PQC signs, verifies and expands Falcon keys at every degree from 4 to
1,024 on one 333 MHz clock with one active-low asynchronous reset. Jobs come
from four descriptor rings and run in three contexts. A signing or
key-expansion job, a verification and a zeroization can be in flight at the
same time. Every floating-point operation is binary64 with one rounding to
nearest even, in the order of the document Arithmetic and operation order, and
every parameter-set constant and table is loaded by firmware into the constant
store. Ports, registers, descriptors and memory images are specified in the
document Interface.

Block diagram
-------------

.. code-block:: text

        AXI4-Lite slave                                    TRNG stream
              |                                                 |
       +------v------+   jobs, aborts    +--------------+       |
       |  rf_hostq   |------------------>|    rf_seq    |<------+
       | registers,  |<------------------| contexts     |
       | rings, irq  |   completions     | F    V    Z  |
       +------+------+                   +--+----+----+-+
              | window                      |    |    |
       +------v------+          +-----------+    |    +-------------+
       |  rf_const   |          |                |                  |
       +-------------+    +-----v------+   +-----v------+   +-------v--------+
     scalars and twiddles |  rf_fctx   |   |   verify   |   | rf_key_regions |
     to every datapath    |  rf_keyx   |   |   flow     |   | key regions,   |
                          |  rf_sign   |   |  (rf_seq)  |   | wipe sequencers|
                          +--+---+---+-+   +--+----+----+   +----------------+
                             |   |   |        |    |
   +----------+  +--------+  +---v-----+  +---v--+ +v----------+
   |  rf_fft  |--| rf_fpu |  | rf_tree |  |rf_ntt| | rf_keccak |
   | passes,  |  | pipes, |  | rf_sampz|  |2 bfly| | 3 sponges |
   | work mem |  | div/sq |  | lanes   |  | norm | |           |
   +----------+  +--------+  +---------+  +------+ +-----------+

                                +--------+
      every DMA client -------->| rf_dma |======> AXI4 master, 128-bit
                                +--------+

rf_fft, rf_fpu, rf_tree and rf_sampz sit inside rf_fctx with rf_keyx and
rf_sign. rf_ntt, rf_keccak and rf_dma are shared by contexts F and V.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 14 58 28

   * - Unit
     - Role
     - Storage
   * - ``rf_hostq``
     - AXI4-Lite register file, four 64-entry descriptor rings, head descriptor
       fetch, strict or weighted dispatch, completion ring writer, interrupt,
       pending-abort mask per queue, cycle counts.
     - Head buffer per queue, completion FIFO.
   * - ``rf_dma``
     - AXI4 master with 128-bit data and up to 8 read and 8 write bursts
       outstanding. Realigns byte-aligned message reads, reports slave errors
       per request and times out stalled channels.
     - Outstanding-burst tables, read buffer per client.
   * - ``rf_seq``
     - Dispatch to the contexts, descriptor validation, key region table and
       ownership, abort and zeroize ordering, the ``VERIFY`` flow, grants of
       ``rf_ntt`` and the DMA ports, completion assembly.
     - Region table.
   * - ``rf_const``
     - Constant store behind the register window, with one row of scalars
       per logn and twiddle read lanes for ``rf_fft`` and ``rf_ntt``.
     - FFT and NTT twiddle RAMs, scalar registers.
   * - ``rf_key_regions``
     - The key regions, each with its own port multiplexer and wipe
       sequencer.
     - Key regions.
   * - ``rf_fctx``
     - Context F: job control and wipe, arbitration of the passes and ports
       of ``rf_keyx`` and ``rf_sign``, TRNG intake.
     - None.
   * - ``rf_keyx``
     - ``LOAD_KEY``: key checks, FFT of the basis, Gram matrix, LDL tree with
       leaf normalization, NTT of the public key, saved deterministic prefix.
     - None.
   * - ``rf_sign``
     - ``SIGN`` and ``SIGN_DET``: salt and seed, hash-to-point, target,
       ffSampling, s = (t - z)B, norm check with restart, verify-after-sign,
       release.
     - None.
   * - ``rf_tree``
     - ffSampling walker with an explicit stack, plus a register-based leaf
       engine for the nodes of logn 2.
     - Stack, leaf registers.
   * - ``rf_sampz``
     - ``SAMPLER_LANES`` SamplerZ trial pipelines, each with its own binary64
       adder and multiplier, a constant-time table base sampler and 64-bit
       fixed-point BerExp.
     - Tape record buffer.
   * - ``rf_fft``
     - Pass engine for FFT, inverse FFT, split, merge and element-wise vector
       commands over the work memory.
     - Work memory.
   * - ``rf_fpu``
     - ``FP_PIPES`` complex binary64 pipes and one iterative divider and square
       root, with integer conversions.
     - None.
   * - ``rf_ntt``
     - NTT and inverse NTT with two butterflies per cycle for q up to 14 bits,
       pointwise operations, batch inversion, the verify check and one
       squared-norm accumulator per partition.
     - NTT memory.
   * - ``rf_keccak``
     - SHAKE256 with one Keccak-f[1600] round per cycle, shared round robin by
       the sponges. Hash-to-point with rejection, tape records, state save and
       restore.
     - Three 1,600-bit states.

The top level ``rf_falcon`` instantiates the units and one reset synchronizer.
Shared types, the configuration struct, FIFOs, skid buffers, arbiters and RAM
wrappers are in ``rtl/common``.

Contexts
--------

Each context holds one job at a time.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Context
     - Opcodes
     - Resources
   * - F
     - ``LOAD_KEY``, ``SIGN``, ``SIGN_DET``
     - ``rf_keyx`` or ``rf_sign``, ``rf_tree``, ``rf_sampz``, ``rf_fft``,
       ``rf_fpu``, sponges 0 and 2, the F partition of the NTT memory, one key
       region or two.
   * - V
     - ``VERIFY``
     - Verify flow in ``rf_seq``, sponge 1, the V partition of the NTT memory.
   * - Z
     - ``ZEROIZE``
     - Wipe sequencers of the regions of the named key.

A context that finishes a job hands its completion to ``rf_hostq`` and takes
the next one. The F and V contexts share ``rf_ntt``, ``rf_keccak`` and
``rf_dma``. ``rf_ntt`` is granted per NTT stage or pointwise pass with the V
job first, so a ``VERIFY`` waits at most one stage (256 cycles at logn 10) for
the F job. Context F wipes its stores after every job before it takes the
next (Interface, section Wipe after a job).

Key regions
-----------

A key slot is two regions. Each region is an independent group of one-port
SRAM with 256-bit rows and its own port multiplexer. Wipes and accesses of
different regions therefore do not wait for each other. A key of logn below
``MAX_LOGN`` fills one region, and a key of logn ``MAX_LOGN`` fills both
regions of its slot, the first region holding the lower rows.

``rf_seq`` keeps a state per region: ``EMPTY``, ``EXPANDING``, ``VALID`` (with
the key's logn), ``IN_USE`` by the F job, or ``ZEROIZING``. Only the region's
owner reaches its port. A wipe writes zeros to every row, one row per cycle,
and is started by the owner. A ``ZEROIZE`` of a region that the F job uses
cuts the F job off, takes ownership and aborts the F job, which then skips its
own wipe of that region. A failed or aborted ``LOAD_KEY`` wipes the region and
leaves it ``EMPTY``.

A key of logn L is laid out in rows of four binary64 words from row 0 of its
region (rows of the second region follow those of the first for a
``MAX_LOGN`` key). The functions are those of ``rf_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Item
     - First row
     - Rows
     - logn 10
   * - Basis b00, b01, b10, b11 (FFT form)
     - 0
     - 2^L
     - 0 to 1,023
   * - Normalized LDL tree
     - 2^L
     - (L + 1) 2^L / 4
     - 1,024 to 3,839
   * - NTT(h), 16 coefficients per row
     - ``rf_key_pk_row``
     - n / 16, at least 1
     - 3,840 to 3,903
   * - Saved prefix sponge state
     - ``rf_key_prefix_row``
     - 7
     - 3,904 to 3,910

LOAD_KEY checks the key before it marks the region ``VALID``. The checks, in
Arithmetic and operation order, ensure that SamplerZ always receives a standard deviation
inside [sigma_min, sigma_max], which bounds the length of every later
``SIGN``.

Memories
--------

Sizes follow from the configuration struct through the ``rf_pkg`` functions.
Every RAM sits behind ``rf_ram_sp`` or ``rf_ram_1r1w``.

.. list-table::
   :header-rows: 1
   :widths: 20 36 22 22

   * - Memory
     - Organization
     - ``MAX_LOGN`` 10
     - ``MAX_LOGN`` 9
   * - Work memory
     - 8 x 2^MAX_LOGN binary64 words in four one-port banks. A bank row holds
       ``FP_PIPES`` complex values.
     - 8,192 words (64 KB). Banks of 512 rows x 256 bits at two pipes, 1,024
       rows x 128 bits at one.
     - 4,096 words (32 KB). Banks of 256 x 256 or 512 x 128.
   * - Key regions
     - ``2 x KEY_SLOTS`` regions of 2^(MAX_LOGN+1) rows x 256 bits.
     - 2,048 rows (64 KB) per region, 256 KB in the default build.
     - 1,024 rows (32 KB) per region.
   * - NTT memory
     - One partition per context (F, V) of 4 x 2^MAX_LOGN coefficients.
     - 4,096 coefficients per partition.
     - 2,048 coefficients per partition.
   * - Sponges
     - Three Keccak states: 0 for the F target and tape, 1 for V, 2 for the F
       seed.
     - 3 x 1,600 bits.
     - 3 x 1,600 bits.
   * - Tape buffer
     - 4 x ``SAMPLER_LANES`` records of 144 bits.
     - 8 records at two lanes.
     - 8 records at two lanes.
   * - Walker stack
     - ``MAX_LOGN + 1`` frames.
     - 11 frames.
     - 10 frames.
   * - FFT twiddles
     - gm[0..1023], 1,024 complex binary64 values, banked for ``FP_PIPES``
       reads per cycle.
     - 128 Kbit.
     - 128 Kbit.
   * - NTT twiddles
     - Forward and inverse tables of 2^MAX_LOGN 16-bit values.
     - 2 x 16 Kbit.
     - 2 x 8 Kbit.

The work memory holds eight polynomials of the largest degree in FFT form. The
bank mapping lets ``FP_PIPES`` butterflies read two and write two complex values
per cycle each without a conflict. Other units reach it only through pass
commands, which also load an integer coefficient stream, store a rounded
stream, give the leaf engine access to a few values, and clear it. Pass
operands can also come from a key region or from ``rf_const``.

Datapaths
---------

``rf_fpu`` has ``FP_PIPES`` complex pipes. A pipe takes one operation per cycle
through four fixed stages.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Stage
     - Hardware
     - Cycles
   * - Pre-add
     - Two or four binary64 adders
     - 4
   * - Multiply
     - Four binary64 multipliers
     - 5
   * - Combine
     - Two binary64 adders
     - 4
   * - Post-add
     - Four binary64 adders
     - 4
   * - Total
     -
     - 17

A stage that an opcode does not use passes its operands through without
rounding, so every opcode takes 17 cycles and results leave in issue order.
The opcodes cover the FFT and inverse FFT butterflies, split, merge, complex
multiply with or without conjugate, add and subtract, scaling, halving, the tb0
chain, the squared norm and the two leaf formulas. A pipe has two issue ports,
the pass engine and the leaf engine, and the leaf engine wins. The divider and
square root are iterative and take at most 32 cycles per operation.

``rf_fft`` runs a pass as one or more phases. A phase streams items through a
small operand buffer into the pipes, and the results are written back in issue
order one pipe latency later. The engine takes the next command while earlier
passes are still in flight, so ``cmd_ready`` can be high with up to two
commands queued behind the running phase. A phase that only moves work-memory
rows through the pipes starts as soon as the phase before it has issued its
last item. Phases that use the divider or a coefficient stream, clear phases
and phases with key-region results start and end on an empty engine. Every
accepted pass returns exactly one ``done_valid``, carrying the tag of its
command, in the order the commands were accepted. A pass that ends in a chained
phase completes the cycle after its last item is written back, and any other
pass completes once the engine has drained.

Each issued item stays in a table of pending writes until its rows are written.
The read hazards are resolved in the engine.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Access
     - Waits while
   * - Work-memory operand read of a phase
     - Its row has a pending write of an earlier phase. Writes of its own phase
       are not checked, so a pass reads its inputs as they were when it
       started.
   * - Leaf-port read of the work memory
     - A command is queued, its row lies in a destination range of the running
       phase, or its row has any pending write.
   * - Leaf-port write of the work memory
     - A command is queued, a phase is running, or its row has any pending
       write.
   * - Key-region operand read, twiddle read, feeder read
     - Nothing. Phases that feed the divider start on an empty engine.
   * - Issue of an item
     - The late second-row write of the item issued the cycle before shares a
       bank with one of its writes, for one cycle.

An issuer can therefore send a pass right after the pass it depends on, and
the leaf engine can read a value as soon as it is written. Results that leave
the work memory are complete only at the ``done_valid`` of their pass. This
covers key-region rows written by a pass, a rounded coefficient stream and
anything ``rf_ntt`` or a datapath outside ``rf_fft`` reads.
Region rows written by a pass are visible to later passes without waiting,
because a phase with region results drains before the next phase starts.

``flush`` takes effect at the next clock edge. From the following cycle the
command queue, planner, operand buffer, pending-write table and write-back
stages are empty, no ``done_valid`` is raised for a dropped pass, and
``cmd_ready`` is high. Pipe results of items issued before the flush are
discarded by count within ``RF_FPU_LATENCY`` (17) cycles. A divider request
that was waiting at the flush stays up until the divider takes it, because the
divider requires a request to be held, and its result is discarded with the one
in progress. The engine is idle ``FLUSH_CYCLES`` = 2 x (28 + 3) + 4 = 66 cycles
after the last cycle of ``flush``, once the key region has answered its reads
that were outstanding. A new pass can be issued at once, because dropped
results are counted off and never written. The work memory keeps its contents
until a clear pass.

``rf_tree`` walks the tree iteratively with a stack of logn + 1 frames. Above
logn 2 it issues split, merge and tb0 passes to ``rf_fft``. A node of logn 2 is
handled whole by the leaf engine in registers, with the inline formulas of the
tree variant. Every sample of a left subtree depends on every sample of the
right subtree before it, so the overlap is in the chains between samples. The
walker issues the next pass as soon as ``rf_fft`` takes the current one and
hands a leaf job to the leaf engine without waiting for the split before it.
The leaf engine reads its inputs through the leaf port, which holds each read
until the row is written. A merge after a leaf is issued when the leaf engine
has written its results. The walker counts the passes still open and raises
``done_valid`` when the last merge has completed. The leaf engine issues the two
tb0 entries of a node on pipes 0 and 1 together when the build has two pipes.
Every other leaf operation depends on the one before it and takes pipe 0. The
leaf operations keep the order of the document Arithmetic and operation order.

A ``flush`` of ``rf_tree`` returns the walker and leaf engine to idle at the next
clock edge, clears the leaf registers and the open-pass count, and makes the
leaf engine ignore results of operations issued before it. The walker then
clears the stack one frame a cycle and raises ``cmd_ready`` ``MAX_LOGN`` + 2
cycles after the last cycle of ``flush`` (12 at ``MAX_LOGN`` 10).

``rf_sampz`` serves pairs of SamplerZ calls that share one leaf value. A lane
starts a trial at most every 13 cycles, because the BerExp Horner loop
interleaves trials, and issues speculative trials of its call back to back.
Each trial has a fixed latency of at most 80 cycles that does not depend on any
data. The base sampler compares the 72-bit record value with all 18 table
entries at once.

``rf_keccak`` gives a sponge that runs alone one round every cycle and shares
the round between active sponges otherwise. Its squeeze modes are raw bytes,
hash-to-point coefficients and tape records, and a state can be saved to and
restored from a key region.

``rf_ntt`` computes with two butterflies per cycle and a modular multiplier of
at most three stages. ``LOAD_KEY`` inverts f by Montgomery's batch trick with a
single exponentiation, which keeps each of its grants of ``rf_ntt`` short.
Each bank of the NTT memory registers its read and write requests after the
owner, port and bank selection, so the macro inputs come from flops. A read
returns its word two cycles after the request, and since reads and writes take
the same register, a read still sees every write requested before it.

``rf_dma`` does not back-pressure the R channel. A read burst is issued only
when the client's buffer can take all of it, and every AXI channel has a skid
buffer.

Determinism and the tape
------------------------

A signature depends only on the key, the message and the tape. The operation
order, the tape record format, the pair rule and the salt and seed derivation
are defined in Arithmetic and operation order. The hardware keeps to them as
follows.

* Every binary64 operation, in rf_fpu and in the sampler lanes, rounds once,
  so the number of pipes and lanes changes only when an operation runs,
  never its result.
* Records read ahead by speculative lanes stay in order in the tape buffer
  for the next pair of the same job.
* The tape buffer, read-ahead records, leaf registers and walker stack are
  flushed at the start and end of every job, on abort and on reset. A flush
  of ``rf_sampz`` also writes zeros into every entry of the tape buffer, one
  entry a cycle, and the buffer takes no record until it has done so.

A ``SIGN_DET`` signature is therefore the same for every lane count, pipe
count, key slot, queue and run.

Cycle budgets
-------------

The figures are budgets from the architecture, not measurements. They are
cycles at two pipes and two lanes with the key resident, counted as in
Interface, section Cycle count. The measured figures are in README, section
Measured results.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Item
     - logn 9
     - logn 10
     - Basis
   * - SIGN front: fetch, message, hash-to-point, FFT, target
     - 5,000
     - 9,000
     - FFT butterflies over two pipes plus stage overhead
   * - ffSampling, leaf nodes
     - 77,000
     - 154,000
     - 128 or 256 nodes at 600 cycles (FP chain 170, four pairs at 105)
   * - ffSampling, upper passes
     - 20,000
     - 45,000
     - About 25 cycles of overhead per pass
   * - SIGN back: (t - z)B, two inverse FFTs, rounding, norm,
       verify-after-sign, write
     - 10,000
     - 20,000
     -
   * - SIGN total (target)
     - 112,000 (150,000)
     - 228,000 (320,000)
     - Mean over 1,000 messages
   * - VERIFY (target)
     - 5,500 (9,000)
     - 11,000 (18,000)
     - Three NTT passes, one stage of waiting, sponge at half rate
   * - LOAD_KEY (target)
     -
     - 440,000 (600,000)
     - 5,120 divisions and 1,024 square roots at 32, 1,023 LDL nodes at six
       passes, key checks

A sampler pair must average 105 cycles or less at two lanes. A trial is
accepted with a probability of about 0.58, so a call takes 1.74 trials on
average and a pair, which waits for its slower call, 2.25 rounds. With
speculative issue a pair costs about 7 + L + 1.25 II cycles, with the trial
latency L at most 80 and the trial interval II at most 13. A butterfly pass
uses all four work-memory ports every cycle, and the budget does not count on
overlapping it with other passes.

Key generation
--------------

``KEYGEN`` (doc/interface.rst, "Key generation") adds two units to context F,
``rf_kgen`` for the flow of the job and ``rf_ntru`` for the NTRU solve. The
algorithm, its schedule and its failure reasons are those of
doc/falcon_math.rst. Neither unit is instantiated in ``rf_falcon`` in this
version, whose build completes the opcode ``INVALID``. The arithmetic of
``rf_ntru`` and the extended GCD unit ``rf_ntru_gcd`` are built in
``rtl/ntru`` and tested as units (``rtl/ntru.f`` and ``rtl/ntru_gcd.f``, which
``rtl/rf_falcon.f`` does not include). The subsections from Solver memory to
Stopping and wiping describe them as built. The rest of this section gives the
planned structure and budgets of the whole job, and Parts not yet built lists
what remains.

.. list-table::
   :header-rows: 1
   :widths: 14 58 28

   * - Unit
     - Role
     - Storage
   * - ``rf_kgen``
     - Seed intake from the TRNG or the DMA, the keygen stream of sponge 0,
       sampling with the base key table, the range, parity and norm checks
       during sampling, the Gram-Schmidt and invertibility passes, the solve
       command, the F and G range check, the hand-over of the key image to
       ``rf_keyx``, the output writes, the candidate count and
       ``KEYGEN_LIMIT``.
     - f and g of the current candidate, 2 x 2^MAX_LOGN 16-bit words.
   * - ``rf_ntru``
     - Exact integer arithmetic in words of 31 bits and in residues modulo
       the primes of the constant store: residues of words, mixed-radix CRT,
       NTT and inverse NTT per prime, pointwise products with the field norm
       and lift pairings, the multiply-subtract of a scaled small polynomial,
       the extended GCD (``rf_ntru_gcd``), the binary64 approximations and the fit checks. The
       binary64 steps of the Babai reduction run as ``rf_fft`` passes.
     - Solver memory, lanes.

A ``KEYGEN`` is planned to run in this order. ``rf_kgen`` takes the seed, names and wipes
its regions through ``rf_seq`` as a ``LOAD_KEY`` does, and absorbs the domain
byte, logn and the seed into sponge 0. Each candidate then takes 2,048 words
of the squeezed stream. Every word is compared with all 26 entries of the base
key table at once, the samples are summed into the coefficients of f and g,
and the range, parity and squared norm are accumulated as the coefficients
are written. A candidate that passes goes through the Gram-Schmidt pass chain
in ``rf_fft`` and ``rf_fpu`` and the NTT of f in the F partition of
``rf_ntt``, and then to ``rf_ntru``. After the solve ``rf_kgen`` streams f and
g from its own store and F and G from the solver memory to ``rf_keyx`` as the
16-byte beats that a ``LOAD_KEY`` reads from the bus, so the expansion, its
checks and the saved ``SIGN_DET`` prefix are unchanged. The public key is the
inverse NTT of the NTT(h) that the expansion leaves in the key region, and it
is written before the exported image. The solver memory keeps F and G until
the image has been written. The F wipe then clears every store of both units.

Interfaces
~~~~~~~~~~

The types below are in ``rf_pkg`` and are passed as type parameters. The
``rf_kgen`` and ``rf_ntru`` ends of these connections are not built yet. The
built parts of ``rf_ntru`` take their own types from ``rf_ntru_pkg`` and
``rf_ntru_gcd_pkg``, which the subsections that follow describe.

.. list-table::
   :header-rows: 1
   :widths: 26 24 50

   * - Type
     - Between
     - Content
   * - ``rf_solve_cmd_t``, ``rf_solve_done_t``
     - ``rf_kgen``, ``rf_ntru``
     - Solve command with logn and a tag. The completion returns the tag and
       ``RF_SOLVE_OK``, or the reason of a rejection (``RF_SOLVE_GCD``,
       ``RF_SOLVE_SIZE`` for a value that leaves its bound, ``RF_SOLVE_RANGE``
       for a final F or G coefficient outside [-127, 127]).
   * - ``rf_small_beat_t``
     - ``rf_kgen``, ``rf_ntru``
     - One 16-bit two's complement coefficient a beat, f then g into the
       solver, F then G out of it.
   * - ``rf_pass_cmd_t``, ``rf_pass_done_t``
     - ``rf_ntru``, ``rf_fft``
     - The reduction passes, issued through the F pass arbitration like the
       passes of ``rf_keyx`` and ``rf_sign``.
   * - ``rf_f64_beat_t``
     - ``rf_ntru``, ``rf_fft``
     - Approximations into the work memory (``RF_PASS_LOAD_F64``). The
       rounded factors k return on the coefficient stream of
       ``RF_PASS_STORE_RND`` (``rf_coef_beat_t``).
   * - ``rf_prime_req_t``, ``rf_prime_t``
     - ``rf_ntru``, ``rf_const``
     - One prime of the table with its seven constants, two cycles after the
       request.
   * - ``rf_sched_req_t``, ``rf_sched_t``
     - ``rf_ntru``, ``rf_const``
     - The schedule row of a depth at the logn of the F job, two cycles after
       the request.
   * - ``rf_kg_scalars_t``, ``rf_kg_cdt_t``
     - ``rf_const``, ``rf_kgen``
     - Encoding widths, norm and Gram-Schmidt bounds of the F job's logn,
       q^2, the factor limit and the base key table.
   * - ``rf_kg_key_beat_t``
     - ``rf_kgen``, ``rf_keyx``
     - The key image as DMA read beats (``rf_dma_rbeat_t``), selected in
       place of the F read client while a ``KEYGEN`` expands.

The constant store holds the keygen items on page 1 (doc/interface.rst,
"Constant store"). ``rf_const`` keeps the base key table, the per-logn rows
and the two scalars in registers, because every word is compared with the
whole table in one cycle, and the prime table and the schedule in one-port
RAMs of one entry a row (314 rows of 256 bits and 144 rows of 192 bits at
``MAX_LOGN`` 10). A host write of a RAM word reads the row, merges the word
and writes the row back.

Solver memory
~~~~~~~~~~~~~

The solver memory (``rf_ntru_mem``) holds 2^(MAX_LOGN+3) words of 32 bits as
2^(MAX_LOGN+1) rows of four words in four one-port banks behind
``rf_ram_sp``. At ``MAX_LOGN`` 10 a bank has 512 rows of 128 bits and is
built from two fakeram_256x128 macros (eight in all, 256 Kbit). At
``MAX_LOGN`` 9 a bank has 256 rows. The memory is addressed by row, and word
w of a polynomial based at row B is word w mod 4 of row B + w/4.

The bank of a row is formed from the parity of its odd address bits and the
parity of its even address bits, and the row within the bank is the address
shifted right by two. Four rows that differ in one even and one odd address
bit, which is the shape of a butterfly group, fall in four different banks, as
do four consecutive rows from a multiple of four. Each bank registers its
request after the bank decode, so the macro inputs come from flops, and read
data returns two cycles after the request. A bank must take at most one
request a cycle, which is asserted over the four read and four write ports.
The macros have no write mask, so every write is a whole row.

The schedule needs at most 7,168 words at logn 10 and 3,584 at logn 9 (f and
g of the current depth and the larger of the lift and one reduction step,
with f and g of each depth formed again from depth 0 before its ascent). The
twiddle table of the active prime takes n more words while transforms run.
It is not settled whether the schedule figure counts it. With it, the peak at
logn 10 is 8,192 words, which is exactly the capacity.

Lanes
~~~~~

``rf_ntru`` has two lanes (``rf_ntru_lane``), and each takes one operation a
cycle. A lane has a pre stage for the operand select and a modular add or
subtract, the six stages of the Montgomery multiplier ``rf_ntru_mont`` and a
post stage, so a result leaves 8 cycles after issue. The multiplier computes
mont(a, b) = a b 2^-32 mod p for an odd p below 2^31 with a and b below p. The
prime and p0i = -1/p mod 2^32 travel with each operation, so consecutive
issues can use different primes. Its stages form the partial products of a b,
their sum t, the factor m = t p0i mod 2^32, the partial products of m p, the
sum u = (t + m p) / 2^32, which is below 2p, and the final subtraction of p.
The valid pipe has a reset and the datapath has none. Every lane input must
be below p (asserted). All results below are modulo p.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Mode
     - Output 0
     - Output 1
   * - ``LANE_CT``
     - u + mont(v, w)
     - u - mont(v, w)
   * - ``LANE_GS``
     - u + v
     - mont(u - v, w)
   * - ``LANE_MUL``
     - mont(u, w)
     - mont(u, w)
   * - ``LANE_MAC``
     - mont(u, w) + v
     - mont(u, w)

Ports and commands of rf_ntru
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rf_ntru`` holds the memory, the lanes and three sequencers. ``rf_ntru_ntt``
runs the transforms and pointwise products, ``rf_ntru_conv`` runs the
twiddle build and the conversions between words and residues, and
``rf_ntru_msub`` runs the multiply-subtract operations on word multipliers
of its own. A command goes to the sequencer of its operation, and the lanes
and memory ports follow the busy sequencer. One operation runs at a time.

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Signal
     - Dir
     - Meaning
   * - ``flush``
     - in
     - Abandons the operation (Stopping and wiping)
   * - ``cmd_valid``, ``cmd_ready``, ``cmd``
     - in, out, in
     - One command (``rf_ntru_cmd_t``), taken when valid and ready are both
       high. ``cmd_ready`` is high only while every sequencer is idle.
   * - ``done_valid``, ``done``
     - out
     - One-cycle pulse at the end of an operation with its op and the size
       flag (``rf_ntru_done_t``)
   * - ``row_valid``, ``row_ready``, ``row_write``, ``row_addr``,
       ``row_wdata``
     - in, out, in, in, in
     - Row port. One 128-bit row read or written a cycle, accepted only while
       no operation runs and no command is offered. It loads and stores the
       memory until the solver controller exists.
   * - ``row_rvalid``, ``row_rdata``
     - out
     - Read data of the row port, two cycles after the request

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Field
     - Content
   * - ``op``
     - One of the eight operations below
   * - ``logn``
     - 2 to ``MAX_LOGN`` (asserted)
   * - ``a``, ``b``, ``y``, ``tw``
     - Base rows of the operands, the result and the twiddle table or product
       vector
   * - ``words``
     - Word count W of ``NTRU_RESIDUE``, step index j of ``NTRU_CRT``, prime
       count K of ``NTRU_CENTER``, word count W of y of ``NTRU_MSUB`` and
       ``NTRU_SUBSH`` (9 bits)
   * - ``words2``
     - Word count W2 of f of ``NTRU_MSUB`` and of b of ``NTRU_SUBSH`` (9 bits)
   * - ``bits``
     - Bound B of ``NTRU_CENTER``, ``NTRU_MSUB`` and ``NTRU_SUBSH`` (14 bits)
   * - ``shift``
     - Shift s of ``NTRU_MSUB`` and ``NTRU_SUBSH`` (14 bits)
   * - ``scale``
     - The constant of the operation, in Montgomery form
   * - ``radix``
     - 2^31 R mod p (prime word 3) for ``NTRU_RESIDUE`` and ``NTRU_CRT``
   * - ``prime``
     - p and p0i (prime words 0 and 1)

Prime words are those of the prime table in doc/falcon_math.rst, and R is
2^32. Fields that an operation does not use are ignored. ``done.size`` is set
by ``NTRU_CENTER``, ``NTRU_MSUB`` and ``NTRU_SUBSH`` when a coefficient does
not fit its bound, and is 0 for the other operations.

Data layout
~~~~~~~~~~~

A residue polynomial is one plane of n words, the layout of the NTT. A
value of W words is held as W planes, plane i at rows base + i n/4 (one row a
plane at n = 4), so word i of coefficient c is word c mod 4 of row
base + i n/4 + c/4. A word holds a 31-bit digit in bits 30 to 0, word 0 least
significant, and the top word is in two's complement. ``NTRU_RESIDUE`` takes
bit 30 of the top word as the sign and ignores bit 31 of every word.
``NTRU_CENTER`` writes the sign of the value into bit 31 of the top word and 0
into bit 31 of the lower words, and the CRT steps write 0 there. A vector
(the product P_j of the first j primes) holds its words consecutively from
row b, ceil(K/4) rows for K words.

Residues are plain values (x mod p), not in Montgomery form. The NTT is
linear and keeps the form, so a forward transform of ``NTRU_RESIDUE`` output
gives plain NTT values. ``NTRU_PMUL`` of two plain operands gives a b R^-1,
which ``NTRU_PSCALE`` by R^2 mod p (prime word 2) corrects where a plain
product is needed.

Operand rules, all asserted at the command:

* The transforms and pointwise products need ``a``, ``b`` and ``y`` on a
  multiple of n/4 rows and ``tw`` even.
* The conversions need ``a``, ``y`` and ``tw`` on a multiple of min(4, n/4)
  rows. ``b`` may be any row.
* Every operation except ``NTRU_CENTER`` needs 2^30 < p < 2^31, which every
  prime of the list meets, because the digit reduction subtracts p once and
  TW[0] = R mod p is formed as 2^32 - 2p or 2^32 - 3p.
* ``NTRU_RESIDUE`` and ``NTRU_CENTER`` need a word count of at least 1.
* ``NTRU_MSUB`` and ``NTRU_SUBSH`` take any base rows and logn 0 to
  ``MAX_LOGN``, and need W >= 1, W2 >= 1 and s <= B < 31 W. A plane of
  degree below 4 takes one row, whose words from n up are left as they were.

Operations
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Operation
     - Result
   * - ``NTRU_FWD``
     - NTT of plane ``a`` in place, with the table at ``tw``. Word j becomes
       a(psi^(2 rev(j) + 1)) with psi = psi_p^(1024 / n).
   * - ``NTRU_INV``
     - Inverse NTT of plane ``a`` in place, including the final multiply by
       ``scale`` = 2^32 / n mod p (1/n in Montgomery form, the logn-th power
       of prime word 7, formed by the controller)
   * - ``NTRU_PMUL``
     - y = mont(a, b) pointwise. ``y`` may equal ``a`` or be disjoint from
       ``a`` and ``b``.
   * - ``NTRU_PSCALE``
     - y = mont(a, ``scale``) pointwise. ``scale`` = R^2 mod p converts into
       Montgomery form.
   * - ``NTRU_TWIDDLE``
     - TW[k] = psi_p^rev10(k) R mod p for k < n at row ``tw``, from
       ``scale`` = psi_p R (prime word 4)
   * - ``NTRU_RESIDUE``
     - The residue plane ``y`` of the W word planes at ``a``
   * - ``NTRU_CRT``
     - Step j of the mixed-radix CRT. From the residue planes at ``a``, the
       j word planes of x at ``y`` and the vector P_j at ``b``, it writes the
       j + 1 word planes of the new x at ``y`` and P_(j+1) at ``tw``.
       ``scale`` is c_j R (prime word 6) and ``prime`` is p_j.
   * - ``NTRU_CENTER``
     - The centered value of the K word planes at ``a`` with P = P_K at
       ``b``, written as W = floor(B/31) + 1 planes at ``y``. ``done.size`` is
       set when a coefficient does not fit B bits. ``prime`` is not used.
   * - ``NTRU_MSUB``
     - y = y - (k f) 2^s in place, for the W word planes at ``y``, with k the
       two word planes at ``b`` (\|k\| < 2^31) and f the W2 word planes at
       ``a``. k f is the exact negacyclic product modulo x^n + 1. The low
       31 W bits of the result are written in the layout of
       ``NTRU_CENTER``, and ``done.size`` is set when a coefficient of the
       exact result does not fit B bits, also when it reaches past the W
       words.
   * - ``NTRU_SUBSH``
     - y = y - b 2^s coefficientwise, with b the W2 word planes at ``b`` and
       the write and size flag of ``NTRU_MSUB``

The transforms follow the NTT of doc/falcon_math.rst with p for q. The
forward transform is Cooley-Tukey with its output in bit-reversed order, and
a stage of 2^s blocks uses TW[2^s + i] for block i. The inverse is
Gentleman-Sande. Only the forward table is stored, and the inverse butterfly
computes (hi - lo) TW[2^(s+1) - 1 - i], which equals (lo - hi) ITW[2^s + i].
The table at row ``tw`` holds TW[k] = psi_p^rev10(k) R mod p, with the root
psi_p of doc/falcon_math.rst, at ``MAX_LOGN`` 10 and 9 alike. The table of the
largest degree serves every smaller n as its first n words.

The controller issues CRT steps 0 to K - 1 with prime j, then
``NTRU_CENTER``. Step 0 takes x = 0 and P_0 = 1, so it gives x = r_0 and
P_1 = p_0. A step first reduces x modulo p_j with the residue chain, then
forms s = (r_j - x) c_j mod p_j in one round of ``LANE_GS``, then adds s P_j to
x word by word on two word units (``rf_ntru_word``, an exact 31 x 31 product
plus digit plus carry, 8 cycles deep to match a lane). A third word unit forms
P_(j+1) = P_j p_j during the first group. The CRT may run over its own
residues (``y`` equal to ``a``), because step j reads r_j before it writes
plane j, and ``NTRU_CENTER`` may write over its input.

NTT schedule
~~~~~~~~~~~~

``rf_ntru_ntt`` processes a pass in groups of four rows (16 words). A
butterfly pass has a period of 4 cycles a group (8 butterflies, both lanes
full), reading the data rows in phase 0 and two twiddle rows in phase 1 and
writing an earlier group in phase 2. A pointwise pass has a period of 8 cycles
a group (16 products). After its last group a pass drains for 15 cycles (13
for a pointwise pass), so the next pass reads only rows already written. A
pass takes G = max(1, n/16) groups. ``NTRU_FWD`` has logn passes and
``NTRU_INV`` has logn butterfly passes and one scale pass.

Conversion schedule
~~~~~~~~~~~~~~~~~~~

``rf_ntru_conv`` works in rounds of 8 cycles over a group of 16 coefficients,
two items a cycle. A chain value goes from a lane output straight back into
the same lane 8 cycles later, so 16 interleaved chains keep both lanes full.
Below n = 16 a group holds n coefficients and the other items idle.

* ``NTRU_TWIDDLE`` takes 9 dependent squarings from psi_p R to form
  G_s = TW[2^s] for s = 8 down to 0, builds TW[0] to TW[15] in registers in
  four rounds and writes them, and then runs one pass for each s from 4 to
  logn - 1 that scales words 0 to 2^s - 1 by G_s into words 2^s to
  2^(s+1) - 1. Two idle rounds before each pass keep it from reading rows not
  yet written. The chain and small table take 104 cycles at every n.
* ``NTRU_RESIDUE`` forms r = mont(r, 2^31 R) + d_i = r 2^31 + d_i mod p for
  i = W - 1 down to 0 in ``LANE_MAC``, with the signed top digit raised by p
  when negative and the lower digits lowered by p when at or above p.
* A CRT step keeps the lanes busy in j + 1 of its 2j + 2 rounds and the word
  units in the other j + 1.
* ``NTRU_CENTER`` forms the borrow of 2x - P in K rounds, which gives the sign
  (x > (P - 1)/2), and then v = x - sign P word by word in K more rounds.
  Words i with 31 i <= B are written, and every bit of the value at or above
  bit B must equal the sign, or ``done.size`` is set.

Multiply-subtract schedule
~~~~~~~~~~~~~~~~~~~~~~~~~~

``rf_ntru_msub`` processes y one row at a time, that is four coefficients
(n of them below degree 4), with one exact multiplier (``rf_ntru_msub_mul``)
per coefficient. A multiplier forms a 31 x 31 bit product in four stages
(16 x 16 partial products, then 32-bit sums), so each stage fits the
333 MHz clock at the slow corner. At the command the shift is split into
q = floor(s / 31) whole words, formed as (s 16913) >> 19, which is exact for
every 14-bit shift, and a bit offset r = s - 31 q. Words of y below q are
neither read nor written.

A row is processed in S word slots, slot w for word q + w of y:

.. code-block:: text

   S = max(W - q, W2 + 3)      NTRU_MSUB
   S = max(W - q, W2 + 1)      NTRU_SUBSH

The slots w < W2 of ``NTRU_MSUB`` are product columns. In column w the
multiplier of coefficient c forms the n terms \|k_i\| \|f_(c-i)\|, each
taken on word w of f, one a cycle, with the sign of k_i, the sign of the top
word of f and a sign change where c - i wraps below 0. Each product is split
into signed low and high halves of 31 bits, summed in two 44-bit
accumulators. Every other slot issues a single term, which is 1 times word w
of b in ``NTRU_SUBSH`` and zero elsewhere. At the end of a slot the low sum,
the high sum of the slot below and the carry give word w of k f (or b). That
word is shifted by r together with the word below it and subtracted from
word q + w of y with the borrow of the slot below. The shifted product
needs W2 + 3 words (W2 + 1 for b), so S covers both it and the words of y
above q. Slots of words at or above W are counted but not read or written,
which keeps the size check exact when the product reaches past the words of
y.

The sequencer works in periods of four cycles and issues at most one memory
request a cycle, so no bank ever takes two. Operand rows are read in phases
0 and 2, a row of y in phase 1 and the result row is written in phase 3. The
row of y is read 10 cycles after the last cycle of its slot, the difference
is formed 13 cycles after it and the row is written 16 cycles after it, at
the same offsets for every kind of slot. A column takes n/4 + 1 periods from
degree 16 up, where the first period fetches the row of f that the first
period of terms needs, and max(1, n/4) periods below. Every other slot takes
one period. Before the first row ``NTRU_MSUB`` reads the second plane of k
once and keeps one sign bit per coefficient (2^MAX_LOGN bits), and at
degree 8 and below it also keeps the first plane in registers. From degree
16 up the first plane is read again for every period of a column.

The size check collects, for every slot, whether the bits of the result at
and above bit B are all zero or all one. Above the last slot y and the
product are sign extensions, so the result there equals
sign(product) - sign(y) - borrow. A coefficient fits exactly when this value
is 0 with all collected bits zero, or -1 with all of them one.

The reduction of doc/falcon_math.rst ("Babai reduction") runs two
``NTRU_MSUB`` of degree m = n / 2^d per step. A column of degree m issues m
terms per coefficient, so a step takes 2 m^2 W_fg word products. With
two multipliers the products alone would take 5.9 million cycles at
logn 10, which with the other phases of the solve exceeds its budget of
7,000,000 cycles, so the unit has four. The counts below are derived from
the schedule and from ``op_cycles``.

.. list-table:: Multiply-subtract of the reduction at logn 9
   :header-rows: 1
   :widths: 12 14 14 12 24 24

   * - Depth
     - Degree
     - f, g words
     - Steps
     - Word products
     - Cycles
   * - 0
     - 512
     - 1
     - 3
     - 1,572,864
     - 407,166
   * - 1
     - 256
     - 1
     - 4
     - 524,288
     - 140,456
   * - 2
     - 128
     - 2
     - 5
     - 327,680
     - 89,170
   * - 3
     - 64
     - 2
     - 7
     - 114,688
     - 33,894
   * - 4
     - 32
     - 4
     - 11
     - 90,112
     - 28,270
   * - 5
     - 16
     - 7
     - 20
     - 71,680
     - 25,480
   * - 6
     - 8
     - 14
     - 37
     - 66,304
     - 20,498
   * - 7
     - 4
     - 27
     - 71
     - 61,344
     - 20,590
   * - 8
     - 2
     - 53
     - 139
     - 58,936
     - 69,222
   * - All
     -
     -
     - 297
     - 2,887,896
     - 834,746

.. list-table:: Multiply-subtract of the reduction at logn 10
   :header-rows: 1
   :widths: 12 14 14 12 24 24

   * - Depth
     - Degree
     - f, g words
     - Steps
     - Word products
     - Cycles
   * - 0
     - 1,024
     - 1
     - 3
     - 6,291,456
     - 1,600,638
   * - 1
     - 512
     - 1
     - 4
     - 2,097,152
     - 542,888
   * - 2
     - 256
     - 2
     - 5
     - 1,310,720
     - 341,970
   * - 3
     - 128
     - 2
     - 7
     - 458,752
     - 124,838
   * - 4
     - 64
     - 4
     - 11
     - 360,448
     - 101,134
   * - 5
     - 32
     - 7
     - 20
     - 286,720
     - 85,960
   * - 6
     - 16
     - 14
     - 37
     - 265,216
     - 88,578
   * - 7
     - 8
     - 27
     - 70
     - 241,920
     - 67,900
   * - 8
     - 4
     - 53
     - 137
     - 232,352
     - 68,226
   * - 9
     - 2
     - 105
     - 270
     - 226,800
     - 246,780
   * - All
     -
     -
     - 564
     - 11,771,536
     - 3,268,912

The four multipliers are busy in 86 % of the cycles at logn 9 and 90 % at logn 10. Below degree 4
a column uses m^2 of its 16 multiplier slots and the slots above the product
take a period each, so the deepest depth takes 4.7 (logn 9) and 4.4
(logn 10) times the cycles that its products need on four multipliers.

Latency of rf_ntru
~~~~~~~~~~~~~~~~~~

Every operation takes a fixed number of cycles from the command handshake to
``done_valid``, which depends on the operation, logn and the word count only,
and for ``NTRU_MSUB`` and ``NTRU_SUBSH`` on both word counts and the shift
(``rf_ntru_pkg::op_cycles``). Every sequencer asserts it, and
``make formal-ntru-msub`` proves it for ``NTRU_MSUB`` and ``NTRU_SUBSH``
(doc/test_plan.rst, F9). With G = max(1, n/16):

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Operation
     - Cycles
   * - ``NTRU_FWD``
     - 1 + logn (4 G + 15)
   * - ``NTRU_INV``
     - ``NTRU_FWD`` + 8 G + 13
   * - ``NTRU_PMUL``, ``NTRU_PSCALE``
     - 1 + 8 G + 13
   * - ``NTRU_TWIDDLE``
     - 8 (13 + sum over s = 4 to logn - 1 of (2 + 2^(s-4))) + 18
   * - ``NTRU_RESIDUE``
     - 8 G W + 18
   * - ``NTRU_CRT``, step j
     - 16 G (j + 1) + 18
   * - ``NTRU_CENTER``
     - 16 G K + 18
   * - K CRT steps and the centering
     - 8 G K (K + 3) + 18 (K + 1)
   * - ``NTRU_MSUB``
     - 21 + 4 L + 4 R (W2 (R + P) + S - W2), with R = max(1, n/4), P = 1
       and L = R/2 from degree 16 up, P = 0 and L = R below
   * - ``NTRU_SUBSH``
     - 21 + 4 R S

.. list-table::
   :header-rows: 1
   :widths: 10 12 12 14 14 14 12 12

   * - logn
     - FWD
     - INV
     - PMUL, PSCALE
     - TWIDDLE
     - RESIDUE, per word
     - CRT K = 2 and CENTER
     - K = 3
   * - 2
     - 39
     - 60
     - 22
     - 122
     - 8
     - 134
     - 216
   * - 3
     - 58
     - 79
     - 22
     - 122
     - 8
     - 134
     - 216
   * - 4
     - 77
     - 98
     - 22
     - 122
     - 8
     - 134
     - 216
   * - 5
     - 116
     - 145
     - 30
     - 146
     - 16
     - 214
     - 360
   * - 6
     - 187
     - 232
     - 46
     - 178
     - 32
     - 374
     - 648
   * - 7
     - 330
     - 407
     - 78
     - 226
     - 64
     - 694
     - 1,224
   * - 8
     - 633
     - 774
     - 142
     - 306
     - 128
     - 1,334
     - 2,376
   * - 9
     - 1,288
     - 1,557
     - 270
     - 450
     - 256
     - 2,614
     - 4,680
   * - 10
     - 2,711
     - 3,236
     - 526
     - 722
     - 512
     - 5,174
     - 9,288

The testbench checks the cycle count of every command against these figures,
at logn 2 to 8 in ``make test-ntru`` and at logn 9 and 10 in
``make test-ntru-slow``. The RESIDUE column gives 8 G, to which the fixed 18
cycles are added once. At logn 10 a transform uses 94 % of the two lanes. At
small n the drain of each pass dominates (80 butterflies in 116 cycles at
logn 5), and a conversion round still takes 8 cycles below n = 16.

Extended GCD
~~~~~~~~~~~~

``rf_ntru_gcd`` runs the divstep extended GCD of doc/falcon_math.rst ("NTRU
solve") on the resultants Rf and Rg of W words each (W = 2, 3, 5, 8, 15, 28,
54, 106 and 209 at logn 2 to 10, held in a table of the unit). For Rf and Rg
in [0, 2^(31 W - 1)) it writes the unique (u, v) with Rf u - Rg v = 1 and
0 <= u < Rg and raises ``gcd_ok``. ``gcd_ok`` is low when gcd(Rf, Rg) is not
1, which includes two even inputs. u and v are written in every case, so the
time never depends on the result, and they carry no meaning when ``gcd_ok`` is
low. Two odd inputs also give the right result.

A round takes 31 divsteps on the low words of f and g in the matrix unit, one
step a cycle, then the two correction factors of the cofactors in 7 more
cycles. It then applies the matrix to f, g and the four cofactors word by word
on eight 33 x 32 signed multipliers and six lanes, one word of every value
each two cycles. The unit runs R rounds (R = 6, 9, 15, 24, 44, 81, 156, 306 and
603 at logn 2 to 10), one offset pass, eleven trial passes of the final
reduction and one output pass. It takes about 2.0 million products at logn 10
on its own multipliers and no time of the ``rf_ntru`` lanes. Its storage is
four one-port RAMs behind ``rf_ram_sp`` of W_max + 1 rows of 62 bits, which
hold {g, f}, {e_g, e_f}, {o_g, o_f} and the inputs {E, O}. At ``MAX_LOGN`` 10
each has 210 rows in one fakeram_256x64. A pass writes row k in place after it
has read row k + 1.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Signal
     - Dir
     - Meaning
   * - ``start``
     - in
     - Starts a job. Never while ``busy`` is high (asserted).
   * - ``logn``
     - in
     - 2 to ``MAX_LOGN``, with ``start`` (asserted)
   * - ``wipe``
     - in
     - Starts a wipe while ``busy`` is low, never with ``start`` (asserted)
   * - ``kill``
     - in
     - Abandons the job or the wipe
   * - ``busy``
     - out
     - High from the cycle after ``start`` or ``wipe`` until ``done``
   * - ``done``
     - out
     - One-cycle pulse, gcd_latency(W, MEM_LATENCY) cycles after the start
       cycle or gcd_wipe_latency(W_max) cycles after the wipe cycle
   * - ``gcd_ok``
     - out
     - Valid with ``done``, high when gcd(Rf, Rg) = 1
   * - ``mem_req_valid``, ``mem_req``
     - out
     - At most one word request a cycle (``gcd_req_t``): ``write``, ``value``
       (``VALUE_RF`` or ``VALUE_RG`` to read, ``VALUE_U`` or ``VALUE_V`` to
       write), ``index`` (word 0 to W - 1) and ``wdata``
   * - ``mem_rsp_valid``, ``mem_rsp``
     - in
     - The word read (``gcd_rsp_t``), exactly ``MEM_LATENCY`` cycles after
       its request (parameter, default 2). The valid is only checked
       against the requests (asserted).

The word port has no handshake, and the unit never waits, so the memory must
serve every request in its cycle. Words are 31 bits of the two's complement
value, word 0 least significant, and the inputs must be non-negative (bit 30
of the top word clear, asserted). The unit reads Rg[0], Rf[0], Rg[1], Rf[1]
and so on to Rf[W - 1] on consecutive cycles from the cycle after ``start``.
It writes u[0], v[0], u[1], v[1] and so on in the last 2W cycles, and
``done`` comes with the request of v[W - 1].

The latency from the start cycle to ``done`` is given by
``rf_ntru_gcd_pkg::gcd_latency`` and is the same for a failed gcd:

.. code-block:: text

   first   = 2W + 3 + MEM_LATENCY + 38, rounded up to even
   latency = first + R max(2W + 10, 50) + 12 (2W + 10) + 2W + 3

.. list-table::
   :header-rows: 1
   :widths: 20 20 30 30

   * - logn
     - W
     - Divsteps
     - Cycles at ``MEM_LATENCY`` 2
   * - 2
     - 2
     - 186
     - 523
   * - 3
     - 3
     - 279
     - 701
   * - 4
     - 5
     - 465
     - 1,057
   * - 5
     - 8
     - 744
     - 1,591
   * - 6
     - 15
     - 1,364
     - 2,787
   * - 7
     - 28
     - 2,511
     - 6,297
   * - 8
     - 54
     - 4,836
     - 20,087
   * - 9
     - 106
     - 9,486
     - 71,067
   * - 10
     - 209
     - 18,693
     - 264,103

``make test-ntru-gcd`` (logn 2 to 8) and ``make test-ntru-gcd-slow`` (logn 9
and 10) measure these counts for every case.

Stopping and wiping
~~~~~~~~~~~~~~~~~~~

A ``flush`` of ``rf_ntru`` takes effect at the next clock edge. The
sequencer is idle and ``cmd_ready`` is high in the cycle after the flush, no
``done_valid`` is raised, the groups in flight are dropped and no memory
request is issued after the flush cycle. A write requested in the flush
cycle itself completes. Each sequencer clears its registers that can hold a
residue or a word (read, hold, result and write buffers, in
``rf_ntru_conv`` the mixed-radix digits, the G values, TW[0], the product row
and the carries and signs of the word units, and in ``rf_ntru_msub`` the
signs and words of k, the rows of f, b and y, the multiplier operands, the
sums, digits, carries, borrows and the result row) in every idle cycle, so in
the cycle after the flush. The lane pipelines, the delay stages of the word
units and the four stages of the ``rf_ntru_msub`` multipliers run on and
hold operand values for at most 8 more cycles, then only zeros. No lane register therefore holds a residue 9 cycles after the flush.
The memory contents are left for the F wipe.

A ``kill`` of ``rf_ntru_gcd`` leaves the unit idle in the next cycle, with no
memory request, no RAM write and no ``done`` (asserted, and proved by
``make formal-ntru-gcd``). A response that arrives after the kill is ignored,
so the memory may still return up to ``MEM_LATENCY`` words, and the next
start must wait until they are in (asserted). After a job the four RAMs hold
the inputs and cofactors and the registers hold the last words. A wipe
writes zero to the W_max + 1 rows of the four RAMs, one row a cycle, and
clears every register that held an operand. ``done`` follows
gcd_wipe_latency(W_max) = max(W_max + 2, 11) cycles after the wipe cycle, 211
at ``MAX_LOGN`` 10 and 108 at ``MAX_LOGN`` 9. The wipe must run after every
``KEYGEN``, on abort and after reset, because reset does not clear the RAMs.
A kill during a wipe leaves it incomplete, so a wipe must then be started
again.

Parts not yet built
~~~~~~~~~~~~~~~~~~~

The following parts of the key generation exist only in this section and in
the model:

* ``rf_kgen`` and the whole flow of the job before and after the solve.
* The binary64 approximations of the Babai reduction and their passes in
  ``rf_fft``.
* The solver controller that runs the schedule of doc/falcon_math.rst over
  the operations above, fetches primes and schedule rows from ``rf_const``
  and forms the per-prime constants such as the 1/n scale.
* The connection of ``rf_ntru_gcd`` to the solver memory.
* A command that runs several primes or polynomials in one pass or round,
  which the budget below needs at small degrees.
* The hook of both units into the F wipe. The plan clears one row of every
  bank of the solver memory a cycle, 2^(MAX_LOGN+1) / 4 cycles (512 at
  ``MAX_LOGN`` 10), beside the NTT clears, so the wipe after a job keeps its
  length, and runs the wipe of ``rf_ntru_gcd`` in parallel.
* The instantiation of ``rf_ntru`` and ``rf_ntru_gcd`` in the engine and the
  ``KEYGEN`` opcode, which completes ``INVALID``.

On an abort or a ``ZEROIZE`` that cuts the job off, the solver controller is
planned to flush ``rf_ntru`` and kill ``rf_ntru_gcd`` rather than wait for the
end of an operation. Their safe points, 9 cycles and 1 cycle after the
request, lie well inside the 2^(MAX_LOGN+2) cycles that doc/interface.rst
states for the solver, and the stores are then left to the F wipe.

Solve budget
~~~~~~~~~~~~

The figures below are derived, not measured. They take the lane operation
counts of the schedule in doc/falcon_math.rst (printed by the model's
schedule module), the NTT and pointwise timing above for every transform of
every prime, two lane operations a cycle for the other steps, and rf_fft
passes of (n/4) log2 n cycles on two pipes plus 40 cycles each. The phases
are added without overlap. A failed gcd, one in five, costs the descent and
the GCD, which adds a quarter of their cycles to the solve of a key. The
schedule counts 1,484,292 lane operations at logn 9 and 4,900,189 at logn
10 besides the GCD, or 0.74 and 2.45 million cycles at two lanes in full
use. The GCD row is the measured latency of ``rf_ntru_gcd``, and the row of
the reduction products is the latency of the two ``NTRU_MSUB`` commands of
every step (Multiply-subtract schedule).

The derivation assumes that the conversions keep both lanes full, which holds
from degree 16. At small degrees a conversion round uses only 2 of its 16
lane slots. One CRT of a polynomial of degree 2 over 314 primes, as at depth 9
of logn 10, then takes 8 K (K + 3) + 18 (K + 1) = 801,974 cycles with
K = 314 (derived from the latency formula above), and a residue command
serves one prime at a time. The budget therefore needs a batched command
that runs several primes or polynomials in one round, which is not yet
built.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Phase of the solve
     - logn 9
     - logn 10
     - Basis
   * - Descent to the resultants
     - 95,000
     - 278,000
     - f, g primes per depth
   * - Descent repeated before each depth of the ascent
     - 214,000
     - 563,000
     - keeps two depths in memory
   * - Extended GCD of the resultants
     - 71,000
     - 264,000
     - 306 and 603 rounds
   * - Lift of F and G, depth by depth
     - 311,000
     - 952,000
     - lifted primes per depth
   * - Reduction products k f and k g
     - 835,000
     - 3,269,000
     - ``NTRU_MSUB`` latency, 297 and 564 steps
   * - Approximations
     - 25,000
     - 54,000
     - top ten words a value
   * - Babai passes in ``rf_fft``
     - 66,000
     - 137,000
     - 909 and 1,712 passes
   * - Failed gcd share
     - 42,000
     - 136,000
     - one in five
   * - NTRU solve (budget)
     - 1,659,000 (2,800,000)
     - 5,654,000 (7,000,000)
     -

The other phases of a ``KEYGEN`` are budgeted as below, with the derived
figure and its basis. A key takes about 26 candidates at logn 9 and 42 at
logn 10, and about one candidate in four reaches the Gram-Schmidt check.

.. list-table::
   :header-rows: 1
   :widths: 34 20 20 26

   * - Phase
     - logn 9, derived (budget)
     - logn 10, derived (budget)
     - Basis
   * - One candidate, sampling and integer checks
     - 3,000 (4,000)
     - 3,000 (5,000)
     - 2,048 words of sponge 0, 121 permutations of 24 rounds
   * - Gram-Schmidt norm and invertibility of one candidate
     - 13,400 (20,000)
     - 27,000 (40,000)
     - n/2 divisions at 32 cycles, two FFTs, one NTT mod q
   * - Candidate phase of one key
     - 165,000 (250,000)
     - 410,000 (700,000)
     - 26 and 42 candidates
   * - NTRU solve
     - 1,659,000 (2,800,000)
     - 5,654,000 (7,000,000)
     - table above
   * - Expansion as ``LOAD_KEY``
     - not derived (230,000)
     - 446,000 (450,000)
     - ``LOAD_KEY`` at logn 10 measured by ``make perf``
   * - Outputs
     - 1,600 (2,000)
     - 3,300 (4,000)
     - inverse NTT mod q, 2n and 8n bytes written
   * - ``KEYGEN`` (target)
     - 2,058,000 with the expansion budget (4,000,000)
     - 6,515,000 (10,000,000)
     - mean over 20 fixed TRNG seeds

Build parameters
----------------

.. list-table::
   :header-rows: 1
   :widths: 24 18 14 44

   * - Field of ``rf_cfg_t``
     - Values
     - Default
     - Effect
   * - ``sampler_lanes``
     - 1, 2, 4
     - 2
     - SamplerZ trial pipelines and tape buffer depth.
   * - ``fp_pipes``
     - 1, 2
     - 2
     - Complex FP pipes and work-memory row width.
   * - ``key_slots``
     - 1 to 4
     - 2
     - Key slots, each of two regions.
   * - ``max_logn``
     - 9, 10
     - 10
     - Largest degree, and the size of every memory that scales with it.

Deterministic signatures are identical for every legal value of each
parameter.
