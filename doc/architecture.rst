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
last item. Phases that use the divider or a stream, clear phases and phases
with key-region results start and end on an empty engine. Every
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
stages are empty, the sum register of the feeder is zero, no ``done_valid``
is raised for a dropped pass, and ``cmd_ready`` is high. Pipe results of items issued before the flush are
discarded by count within ``RF_FPU_LATENCY`` (17) cycles. A divider request
that was waiting at the flush stays up until the divider takes it, because the
divider requires a request to be held, and its result is discarded with the one
in progress. The engine is idle ``FLUSH_CYCLES`` = 2 x (28 + 3) + 4 = 66 cycles
after the last cycle of ``flush``, once the key region has answered its reads
that were outstanding. A new pass can be issued at once, because dropped
results are counted off and never written. The work memory keeps its contents
until a clear pass.

The key generation adds the passes below. They run at every logn from 1 to
``MAX_LOGN``, where ``m = 2^logn`` is the number of real coefficients and the
polynomial has ``m/2`` entries, so a polynomial of logn 1 is a single entry.
The solver issues no FFT or inverse FFT at that size, because both leave a
single entry unchanged. The binary64 steps follow doc/falcon_math.rst, each
rounded once.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Pass
     - Result
     - Phases and rate
   * - ``RF_PASS_LOAD_F64``
     - The ``m`` values of the binary64 stream ``f64_in``, coefficient 0
       first, are written at ``a`` in the layout of ``RF_PASS_LOAD_INT``. The
       beat of coefficient ``m - 1`` carries ``last``. Every value is stored
       bit for bit, signed zeros and NaN payloads included.
     - A phase for the real parts and one for the imaginary parts, which
       merges its values into the rows of the first without arithmetic. One
       value a cycle, except that ``f64_in_ready`` stays low between the
       halves while the first phase drains, and while the leaf engine holds
       the pipes and the row buffer is full.
   * - ``RF_PASS_RDIV``
     - ``y0[j] = (div(scalar, a[j].re), +0)``. ``y0`` may equal ``a``.
     - One divider phase, one division every 31 cycles.
   * - ``RF_PASS_VSCALE``
     - ``y0[j] = (mul(a[j].re, b[j].re), mul(a[j].im, b[j].re))``.
     - One pipe phase, at the rate of the other pointwise passes.
   * - ``RF_PASS_STORE_K``
     - Each coefficient ``x`` of the polynomial at ``a`` becomes
       ``mul(x, scalar)``. In coefficient order, ``rint(x)`` then leaves on
       ``coef_out`` as a 32-bit two's complement value, and the beat of
       coefficient ``m - 1`` carries ``last``. An ``x`` whose magnitude is
       ``2^31 - 1`` or more, an infinity or NaN gives a zero beat and sets
       ``done.flag``. The scaled polynomial is left at ``a``.
     - A pipe phase that scales in place, then the two conversion phases of
       ``RF_PASS_STORE_RND``, at most one beat a cycle.
   * - ``RF_PASS_GS_SUM``
     - ``acc = +0``, then ``acc = add(acc, div(scalar, a[j].re))`` for
       ``j = 0 .. m/2 - 1`` in that order, and
       ``y0[0] = (mul(acc, 2^(1 - logn)), +0)``. No other entry is written.
     - A divider phase whose quotients go to an adder in the feeder, then a
       phase of one item that scales the sum on pipe 0. One division every 31
       cycles.
   * - ``RF_PASS_CMP_LE``
     - ``done.flag = (a[0].re <= scalar)``, clear when either is NaN. Nothing
       is written.
     - One comparison on the conversion path of the divider, 9 cycles on an
       idle engine, which ``make test-fft`` checks.

``done.flag`` is clear for every other pass. The Gram-Schmidt check of the
candidate checks is ``RF_PASS_NORM2`` of ``FFT(f)`` and ``FFT(g)``, then
``RF_PASS_GS_SUM`` with ``q^2`` as its scalar and ``RF_PASS_CMP_LE`` against
``GS_BOUND``. ``RF_PASS_NORM2`` with two operands forms
``add(norm2(a).re, norm2(b).re)`` with ``+0`` as the imaginary part, which is
also the sum whose reciprocal the Babai reduction takes with
``RF_PASS_RDIV`` and the scalar 1.0.

The sum of ``RF_PASS_GS_SUM`` never runs on the pipes, so its order does not
depend on ``FP_PIPES``. The quotients arrive one at a time, and the adder (4
cycles) finishes before the next quotient, which an assertion checks. The range
check of ``RF_PASS_STORE_K`` compares the magnitude bits of ``x`` with those of
``2^31 - 1``, an order that places the infinities and NaN above the limit. An
out-of-range value is replaced by zero before its conversion. ``RF_PASS_RDIV``
and ``RF_PASS_GS_SUM`` take at most ``(m/2) x 31 + 64`` cycles, which
``make test-fft`` checks at logn 10.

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

``KEYGEN`` (doc/interface.rst, "Key generation") runs in ``rf_kgen``, which
``rf_fctx`` instantiates beside ``rf_keyx`` and ``rf_sign`` and starts for a
``KEYGEN`` job of context F. ``rf_kgen`` contains the units of the job and the
NTRU solver ``rf_ntru``. The algorithm, its schedule and its failure reasons
are those of doc/falcon_math.rst. The units are in ``rtl/kgen`` and
``rtl/ntru``, and ``rtl/kgen_flow.f``, which ``rtl/rf_falcon.f`` includes,
lists them. The sampler, the checks, the image unit and the solver also have
file lists and tests of their own (``rtl/kgen.f``, ``rtl/kgen_check.f``,
``rtl/kgen_image.f``, ``rtl/ntru.f``, ``rtl/ntru_core.f`` and
``rtl/ntru_gcd.f``). The solver holds the op engine ``rf_ntru_core``, the
extended GCD unit ``rf_ntru_gcd``, the reduction sequencer ``rf_ntru_babai``
and the controller ``rf_ntru_ctrl``.

.. list-table::
   :header-rows: 1
   :widths: 18 56 26

   * - Unit
     - Role
     - Storage
   * - ``rf_kgen``
     - Phases of the job, candidate count and ``KEYGEN_LIMIT``, sharing of
       the context F ports among its units, DMA write client for h and the
       image, completion.
     - Registers.
   * - ``rf_kgen_seed``
     - Seed from the TRNG or from one DMA read, the domain byte, logn and
       seed absorbed into sponge 0, and the squeeze command of the keygen
       stream.
     - Seed, 48 bytes.
   * - ``rf_kgen_sample``
     - Sampling with the base key table, and the range, parity and norm
       checks while the coefficients are written.
     - f and g of the current candidate, 2 x 2^MAX_LOGN 16-bit words.
   * - ``rf_kgen_check``
     - Gram-Schmidt and invertibility checks in ``rf_fft`` and the F
       partition of ``rf_ntt``.
     - FIFOs.
   * - ``rf_kgen_feed``
     - f then g from the candidate store into ``rf_ntru``.
     - Read FIFO.
   * - ``rf_ntru``
     - Exact integer arithmetic in words of 31 bits and in residues modulo
       the primes of the constant store: residues of words, mixed-radix CRT,
       NTT and inverse NTT per prime, pointwise products with the field norm
       and lift pairings, the multiply-subtract of a scaled small polynomial,
       the extended GCD (``rf_ntru_gcd``), the binary64 approximations and
       the fit checks. The binary64 steps of the Babai reduction run as
       ``rf_fft`` passes.
     - Solver memory, lanes.
   * - ``rf_kgen_image``
     - Key source image of f, g, F and G, to ``rf_keyx`` and to the export.
     - Beat buffer.
   * - ``rf_kgen_out``
     - h from the NTT(h) rows of the key region, written to ``key_addr``.
     - Row buffers.

A ``KEYGEN`` runs in this order. ``rf_seq`` names and wipes its regions as
for a ``LOAD_KEY``. ``rf_kgen`` takes the seed and absorbs the domain byte,
logn and the seed into sponge 0. Each candidate then takes 2,048 words of the
squeezed stream. Every word is compared with all 26 entries of the base key
table at once, the samples are summed into the coefficients of f and g, and
the range, parity and squared norm are accumulated as the coefficients are
written. A candidate that passes goes through the Gram-Schmidt pass chain in
``rf_fft`` and ``rf_fpu`` and the NTT of f in the F partition of ``rf_ntt``,
and then to ``rf_ntru``. After the solve ``rf_kgen`` streams f and g from its
own store and F and G from the solver memory to ``rf_keyx`` as the 16-byte
beats that a ``LOAD_KEY`` reads from the bus, so the expansion, its checks and
the saved ``SIGN_DET`` prefix are unchanged. The public key is the inverse NTT
of the NTT(h) that the expansion leaves in the key region, and it is written
before the exported image. The solver memory keeps F and G until the image has
been written. The F wipe then clears every store of ``rf_kgen`` and
``rf_ntru``.

Interfaces
~~~~~~~~~~

The types below are in ``rf_pkg`` and are passed as type parameters. Inside
``rf_ntru`` the units take their own types from ``rf_ntru_pkg`` and
``rf_ntru_gcd_pkg``, and the units of ``rf_kgen`` take theirs from
``rf_kgen_pkg``, as the subsections that follow describe.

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
       for a final F or G coefficient outside [-127, 127],
       ``RF_SOLVE_REDUCTION`` for a factor of the reduction out of range).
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
       ``RF_PASS_STORE_K`` (``rf_coef_beat_t``).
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

Phases
~~~~~~

``rf_kgen`` steps through the phases of ``rf_kgen_phase_e`` (``rf_kgen_pkg``)
and shows the current one on its ``phase`` output. Each unit is started by a
handshake at the start of its phase and is idle outside it.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Phase
     - Value
     - Operation
   * - ``KG_PH_IDLE``
     - 0
     - No job. ``start`` is taken only here.
   * - ``KG_PH_SEED``
     - 1
     - ``rf_kgen_seed`` takes 6 TRNG words or reads 48 bytes at
       ``msg_addr``, absorbs the prefix and the seed into sponge 0 and issues
       one squeeze of ``KEYGEN_LIMIT`` x 16,384 bytes, which covers every
       candidate that the job may draw. Nothing of a failed read reaches the
       sponge.
   * - ``KG_PH_SAMPLE``
     - 2
     - ``rf_kgen_sample`` draws one candidate and applies the integer
       checks.
   * - ``KG_PH_CHECK``
     - 3
     - ``rf_kgen_check`` runs the Gram-Schmidt and invertibility checks.
   * - ``KG_PH_SOLVE``
     - 4
     - ``rf_kgen_feed`` streams f and g into ``rf_ntru`` after the solve
       command is taken, and the solver runs (Solve cycles).
   * - ``KG_PH_EXPAND``
     - 5
     - ``rf_kgen_image`` streams the key source image to ``rf_keyx``, which
       expands it as a ``LOAD_KEY`` source and returns its status.
   * - ``KG_PH_OUT_H``
     - 6
     - ``rf_kgen_out`` converts NTT(h) into h and writes it to ``key_addr``.
   * - ``KG_PH_OUT_IMAGE``
     - 7
     - With ``flags`` bit 1 only. ``rf_kgen_image`` streams the image again,
       as one write of 8n bytes to ``export_addr``.
   * - ``KG_PH_FINISH``
     - 8
     - Waits for every write response, or after a stop for the DMA clients
       and ``rf_keyx`` to go idle, flushes sponge 0 and raises
       ``done_valid``.

A candidate rejected in ``KG_PH_SAMPLE``, ``KG_PH_CHECK`` or
``KG_PH_SOLVE`` adds one to the restart count. The job then returns to
``KG_PH_SAMPLE`` on the same stream, or ends ``LIMIT`` once the count reaches
the limit. The limit is the value of ``KEYGEN_LIMIT`` at the start, and 0 is
taken as 1. The solve command carries the low 8 bits of the restart count as
its tag. A status other than ``OK`` from ``rf_keyx`` ends the job with that
status. ``busy`` stays high in the cycle of ``done_valid``, and ``phase``
shows ``KG_PH_FINISH`` in that cycle.

The two candidate phases have a fixed length on every candidate, whatever
the stalls of sponge 0 and the result. ``KG_PH_SAMPLE`` lasts
``KGEN_SAMPLE_CYCLES`` = 4,500 cycles from the start of the sampler.
``KG_PH_CHECK`` lasts the count of a pass or invertibility failure in
Candidate checks plus 2 cycles, one for a start on an odd cycle of ``rf_fft``
and one because ``done_valid`` is seen a cycle late (``kgen_check_cycles``).
A candidate that fails the Gram-Schmidt check early still holds the phase to
that count.

``make test-kgen-flow`` runs ``rf_kgen`` with ``rf_fft``, the F partition of
``rf_ntt`` and ``rf_keccak`` against ``rfmodel.keygen`` at logn 2 and 3, on a
build of ``MAX_LOGN`` 10 and two FP pipes. Its DMA and memory models have a
fixed latency and ``rf_keyx`` is a stub, so the ``KG_PH_EXPAND`` figures
below are those of the stub. It measured these phase lengths.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Phase
     - logn 2
     - logn 3
   * - ``KG_PH_SEED``, TRNG or memory seed
     - 43 or 48
     - 43 or 48
   * - ``KG_PH_SAMPLE``
     - 4,500
     - 4,500
   * - ``KG_PH_CHECK``
     - 319
     - 457
   * - ``KG_PH_SOLVE``, key
     - 8,531
     - 17,857
   * - ``KG_PH_SOLVE``, gcd rejection
     - not measured
     - 3,733
   * - ``KG_PH_OUT_H``
     - 70
     - 95
   * - ``KG_PH_OUT_IMAGE``
     - 26
     - 48
   * - ``KG_PH_FINISH``, h only, with the image, after ``LIMIT`` or
       ``INVALID``
     - 5, 8, 3
     - not measured, 8, 3

The sampler itself took 4,336 to 4,337 cycles of each 4,500-cycle
``KG_PH_SAMPLE`` phase in that run (Known issues).

Sharing context F
~~~~~~~~~~~~~~~~~

``rf_fctx`` gives ``rf_kgen`` the ports of context F while it is busy and
``rf_keyx`` is not. ``rf_kgen`` never runs beside ``rf_sign`` (asserted).
Inside ``rf_kgen`` each shared port is driven by one unit at a time
(asserted).

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Resource
     - Users in ``rf_kgen``
     - Sharing in ``rf_fctx``
   * - Pass arbitration of ``rf_fft``
     - ``rf_kgen_check``, ``rf_ntru_babai``
     - A fifth owner bit, picked after the wipe, ``rf_tree``, ``rf_sign``
       and ``rf_keyx``. Each ``done_valid`` returns to its issuer.
   * - Coefficient, binary64 and k streams of ``rf_fft``
     - ``rf_kgen_check`` (coefficients), ``rf_ntru`` (binary64 of
       ``NTRU_APPROX``, k of ``RF_PASS_STORE_K``)
     - Coefficient input selected after ``rf_keyx``. The output stream goes
       to ``rf_kgen`` while it is busy.
   * - F partition of ``rf_ntt``
     - ``rf_kgen_check`` (NTT of f), ``rf_kgen_out`` (inverse NTT of h)
     - Selected after ``rf_keyx``. The wipe commands keep priority.
   * - Key region port
     - ``rf_kgen_out``
     - Selected after ``rf_keyx``.
   * - DMA read client
     - ``rf_kgen_seed``
     - Held by ``rf_kgen`` for the whole job. Its commands are gated while
       ``rf_keyx`` runs.
   * - DMA write client
     - ``rf_kgen_out``, the image export
     - Held by ``rf_kgen`` for the whole job.
   * - Sponge 0
     - ``rf_kgen_seed``, ``rf_kgen_sample``
     - Commands and absorb beats selected while ``rf_kgen`` is busy. The
       byte squeeze port drains outside a ``KEYGEN``.
   * - TRNG
     - ``rf_kgen_seed``
     - ``trng_ready`` only in ``KG_PH_SEED``. One taker at a time
       (asserted).
   * - ``rf_keyx``
     - ``KG_PH_EXPAND``
     - Started by ``rf_kgen``. Its ports replace those of ``rf_kgen``,
       which issues nothing while it runs (asserted).

The constant ports of ``rf_const`` (keygen scalars, base key table, prime and
schedule rows) and ``KEYGEN_LIMIT`` of ``rf_hostq`` are wired to ``rf_kgen``
alone.

Image hand-over and the public key
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In ``KG_PH_EXPAND`` ``rf_kgen`` starts ``rf_keyx`` and ``rf_kgen_image`` in
the same cycle. The image beats (``rf_kg_key_beat_t``) replace the beats of
the DMA read client of ``rf_keyx``, which runs its ``LOAD_KEY`` expansion on
them without a bus read. Its completion goes to ``rf_kgen`` and not to the
context. If ``rf_keyx`` ends before the last beat, the image unit is still
reading F and G, so ``rf_ntru`` is flushed with it.

``rf_kgen_out`` then reads the public key rows of the key region
(``rf_key_pk_row(logn)``). They hold NTT(h) as 16 plain coefficients a row, in
Barrett form and not in Montgomery form. The coefficients are loaded unsigned
into the F partition from address 0, and ``RF_NTT_INV`` and ``RF_NTT_STORE``
return h, which is written in 16-byte beats of eight coefficients. Beats past
coefficient n - 1 carry zeros, which gives the 8 zero bytes at logn 2.

The export is one write command of 8n bytes, so ``KG_PH_OUT_IMAGE`` holds
the write client until its last beat. A slave error on h skips the export. A
slave error during the export stops it, and the beats still owed are written
as zeros. In both cases the job completes ``DMA_ERROR`` after every write
response.

Stopping and the wipe of the job
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An abort in any phase drops every request of ``rf_kgen`` in the cycle it is
seen, and ``rf_fctx`` flushes ``rf_fft`` and the F partition of ``rf_ntt`` in
the same cycle. The sampler, the checks, the image unit and ``rf_ntru`` are
flushed at the next edge. No DMA command follows (asserted). ``rf_kgen`` then
waits for the DMA clients and ``rf_keyx`` to go idle and completes
``ABORTED`` at most ``ABORT_CYCLES`` = 3 cycles later (asserted). After an
abort in ``KG_PH_EXPAND`` it waits for the completion of ``rf_keyx``, so the
abort must reach ``rf_keyx`` too. The seed read after a stop is drained and
discarded. A ``kill`` (a bus fault or a datapath clear) leaves ``rf_kgen``
idle in the next cycle without ``done_valid``.

The F wipe wipes ``rf_kgen`` after every job of context F.
``rf_fctx`` kills ``rf_kgen`` in the flush cycle ahead of the wipe and
releases it during the wipe, because a kill stops its own wipe. A fault
while that wipe runs does not kill ``rf_kgen``. The wipe runs on, and the
fault wipe waits for its ``wipe_done`` instead of starting it again. ``wipe``
then starts the wipes of the seed, the candidate store, ``rf_kgen_check``,
``rf_kgen_image`` and ``rf_ntru`` side by side, and ``wipe_done`` follows the
last of them. The wipe is asserted to end within 2^MAX_LOGN + 10 cycles, the
candidate store being the longest part. ``make test-kgen-flow`` measured
1,028 cycles from ``wipe`` to ``wipe_done`` at ``MAX_LOGN`` 10. The F wipe
waits for ``wipe_done``.

Candidate sampler
~~~~~~~~~~~~~~~~~

``rf_kgen_sample`` turns the keygen stream into one candidate at a time. It
takes the byte beats that sponge 0 squeezes, draws one base sample from each
64-bit word, sums the samples into the coefficients of f and g, writes the
coefficients to its store and evaluates the range, parity and norm checks of
doc/falcon_math.rst while they are written. Its own types are in
``rf_kgen_pkg`` and are passed as type parameters.

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Signal
     - Dir
     - Meaning
   * - ``flush``
     - in
     - Abandons a candidate, a wipe or a read
   * - ``wipe``, ``wipe_done``
     - in, out
     - Starts a wipe while ``busy`` and ``flush`` are low. ``wipe_done``
       pulses when it has finished.
   * - ``busy``
     - out
     - A candidate, a wipe or a read response is in progress
   * - ``cdt``
     - in
     - Base key table (``rf_kg_cdt_t``) from ``rf_const``
   * - ``scalars``
     - in
     - Keygen scalars of the job's logn (``rf_kg_scalars_t``). ``fg_bits``
       and ``norm_bound`` are taken at the start of each candidate.
   * - ``start_valid``, ``start_ready``, ``start``
     - in, out, in
     - Starts one candidate of logn 2 to ``MAX_LOGN``
       (``rf_kgen_sample_cmd_t``). Ready only while idle.
   * - ``stream_valid``, ``stream_ready``, ``stream``
     - in, out, in
     - Squeezed bytes of sponge 0 (``rf_byte_beat_t``, the squeeze port of
       ``rf_keccak``), 8 or 16 bytes a beat
   * - ``done_valid``, ``done``
     - out
     - One-cycle pulse at the end of a candidate with its result
       (``rf_kgen_sample_done_t``)
   * - ``read_valid``, ``read_ready``, ``read_req``
     - in, out, in
     - Store read of coefficient ``index`` of f, or of g when ``g`` is set
       (``rf_kgen_read_req_t``). Ready only while idle.
   * - ``read_rvalid``, ``read_rsp``
     - out
     - The 16-bit coefficient (``rf_kgen_read_rsp_t``), three cycles after
       the request

A beat holds its first word in bits 63 to 0 and, with 16 bytes, its second
word in bits 127 to 64. Each word is the little-endian value of 8 squeezed
bytes, as the keygen stream defines it. A candidate takes 2,048 words
whatever its result, the first 1,024 for f and the rest for g. A beat is
accepted only while the candidate still needs one of its words. A 16-byte
beat can still carry the last word of one candidate and the first word of the
next, which then waits in a buffer.

The sampler takes one word a cycle and processes it in a pipeline of seven
register stages: the word, its comparison with all 26 table entries, the
signed sample, the coefficient sum, the store write with the magnitude and
low bit, the square with the range and parity updates, and the sum of squares.
Every word passes through the same stages whatever its value. The results
are listed below. The checks are evaluated in that order, and ``done`` reports
the first one that fails.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - ``reason``
     - Condition
   * - ``KGEN_PASS`` (0)
     - Every check below is met
   * - ``KGEN_RANGE`` (1)
     - A coefficient of magnitude above 2^(b-1) - 1, with b = ``fg_bits``
   * - ``KGEN_PARITY`` (2)
     - The sum of all 2n coefficients is even, which holds exactly when the
       sums of f and g have equal parity
   * - ``KGEN_NORM`` (3)
     - The squared norm of (f, g), summed in 37 bits without overflow, is
       greater than ``norm_bound``

``done_valid`` rises 8 cycles after the cycle that takes the last word of the
candidate. When the stream does not stall, the words are taken in 2,048
consecutive cycles and ``done_valid`` rises 2,055 cycles after the cycle
that takes the first word (``KGEN_SAMPLE_LATENCY``). Each cycle in which the
stream stalls delays it by one cycle (asserted). The first word is
taken in the cycle after the start if the buffer holds a word or the stream
is valid. The next candidate can be started in the cycle of ``done_valid``.

The store is one ``rf_ram_sp`` of 2^MAX_LOGN rows of 32 bits, which holds
2 x 2^MAX_LOGN coefficients in two's complement. Row i/2 holds coefficient i
of f and row 2^(MAX_LOGN-1) + i/2 that of g, the even coefficient in bits 15
to 0 and the odd one in bits 31 to 16. Its requests are registered ahead of
the RAM. An even coefficient waits in a register for its odd neighbour, and
the row is written in the cycle after the odd coefficient has been summed. A
candidate leaves f and g in the store until the next start or wipe. The later
passes, the solve and the key image read them through the read port. The port
takes one request a cycle while the sampler is idle, and each response comes
three cycles after its request (request register, RAM, output register with
the half-row select).

Each pipeline stage loads zero when it holds no word, and the coefficient sum
is cleared when its coefficient moves on. Every register of the pipeline and
of the checks is therefore zero in the cycle of ``done_valid``. Only the
store, the RAM output registers and a word of the next candidate in the
buffer keep data. A wipe writes zero to one row a cycle for 2^MAX_LOGN
cycles, then reads row 0 so that the RAM outputs hold zero, and clears the
buffer and the read registers. ``wipe_done`` follows
2^MAX_LOGN + 3 cycles after the wipe cycle (``kgen_wipe_latency``, 1,027 at
``MAX_LOGN`` 10), which lies within the 2^MAX_LOGN + 18 cycles of the F wipe.
Reset does not clear the store, so a wipe must follow reset.

A ``flush`` takes effect at the next clock edge. The sampler is idle and
``start_ready`` is high in the cycle after the flush, no ``done_valid`` is
raised, and no store write or read response follows the flush cycle. The
buffer and every pipeline and check register are cleared. The buffer may hold
a word of the abandoned stream, so the flow must flush the sampler whenever it
flushes sponge 0. A flush during a wipe leaves the wipe incomplete, and the
wipe must then be started again.

Candidate checks
~~~~~~~~~~~~~~~~

``rf_kgen_check`` applies the Gram-Schmidt and invertibility checks of
doc/falcon_math.rst to the candidate that ``rf_kgen_sample`` holds in its
store. The Gram-Schmidt norm runs as a chain of ``rf_fft`` passes, and only a
candidate that meets its bound goes on to the NTT of f in the F partition of
``rf_ntt``. The unit has no store of its own for f and g. It reads them
through the sampler's read port as the passes and the NTT need them. Its types are in
``rf_kgen_pkg`` and are passed as type parameters, and it has its own file
list (``rtl/kgen_check.f``).

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Signal
     - Dir
     - Meaning
   * - ``flush``
     - in
     - Abandons the checks
   * - ``wipe``, ``wipe_done``
     - in, out
     - Clears the registers while ``busy`` and ``flush`` are low.
       ``wipe_done`` pulses in the next cycle.
   * - ``busy``
     - out
     - A check or a store read is in progress
   * - ``scalars``
     - in
     - Keygen scalars of the job's logn (``rf_kg_scalars_t``), of which
       ``q_squared`` and ``gs_bound`` are used
   * - ``start_valid``, ``start_ready``, ``start``
     - in, out, in
     - Starts the checks of the stored candidate at logn 2 to ``MAX_LOGN``
       (``rf_kgen_check_cmd_t``). Ready only while idle.
   * - ``done_valid``, ``done``
     - out
     - One-cycle pulse at the end with the result (``rf_kgen_check_done_t``)
   * - ``read_valid``, ``read_ready``, ``read_req``, ``read_rvalid``,
       ``read_rsp``
     - out, in, out, in, in
     - Read port of the sampler's store
   * - ``pass_valid``, ``pass_ready``, ``pass_cmd``, ``pass_done_valid``,
       ``pass_done``
     - out, in, out, in, in
     - Pass commands and completions of ``rf_fft`` (``rf_pass_cmd_t``,
       ``rf_pass_done_t``)
   * - ``coef_valid``, ``coef_ready``, ``coef``
     - out, in, out
     - Coefficient stream into ``rf_fft`` (``rf_coef_beat_t``)
   * - ``ntt_cmd_valid``, ``ntt_cmd_ready``, ``ntt_cmd``, ``ntt_done_valid``,
       ``ntt_done``
     - out, in, out, in, in
     - Commands of the F partition of ``rf_ntt``, as ``rf_keyx`` issues them
   * - ``ntt_load_valid``, ``ntt_load_ready``, ``ntt_load``
     - out, in, out
     - Coefficients of f into the F partition
   * - ``ntt_store_valid``, ``ntt_store_ready``, ``ntt_store``
     - in, out, in
     - Coefficients of NTT(f) out of the F partition

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - ``reason``
     - Condition
   * - ``KGEN_CHECK_PASS`` (0)
     - Both checks are met
   * - ``KGEN_CHECK_GRAM_SCHMIDT`` (1)
     - The squared Gram-Schmidt norm is not at most ``gs_bound``, a NaN
       included
   * - ``KGEN_CHECK_INVERTIBLE`` (2)
     - A coefficient of NTT(f) mod q is zero

The chain is issued as soon as ``rf_fft`` takes each command, without waiting
for completions, because the engine resolves the hazards between passes. With
H = n/2 entries of work memory a polynomial:

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Tag
     - Pass
     - Operands
   * - 0
     - ``RF_PASS_LOAD_INT``
     - f from the coefficient stream to entry 0
   * - 1
     - ``RF_PASS_LOAD_INT``
     - g from the coefficient stream to entry H
   * - 2
     - ``RF_PASS_FFT``
     - f in place
   * - 3
     - ``RF_PASS_FFT``
     - g in place
   * - 4
     - ``RF_PASS_NORM2``
     - a = f, b = g, D to entry 2H
   * - 5
     - ``RF_PASS_GS_SUM``
     - a = D, the norm to entry 3H, scalar ``q_squared`` (151019521.0)
   * - 6
     - ``RF_PASS_CMP_LE``
     - a = the norm, scalar ``gs_bound``. ``done.flag`` set means the check
       is met.

The unit takes every completion of ``rf_fft`` and every done of the F
partition as its own, so the flow must leave both to it while it runs. The
completions arrive in tag order, and only the comparison may carry a flag
(all three asserted). The coefficient stream carries the 2n coefficients of f
and then g, with ``last`` on the n-th coefficient of each. After a met
comparison the unit issues three commands to ``rf_ntt``, each after the
completion of the one before: ``RF_NTT_LOAD`` of f as signed values at
coefficient 0 of the F partition, ``RF_NTT_FWD`` in place and
``RF_NTT_STORE``. Every one of the n coefficients that the store returns is
compared with zero, and the result is taken at the completion of the store,
so the time does not depend on where a zero lies.

The store is read one coefficient a cycle for both streams. The sampler must
be idle, because its read port is ready only then. A response arrives three
cycles after its request and waits in a FIFO of five entries
(``rf_fifo``, cleared on flush), and a read is issued only while the requests
in flight and the FIFO entries together are fewer than five. A response is
taken only for a request of the current check, so a response to a read made
before a flush is dropped.

On an idle engine the checks take a fixed number of cycles from the start
handshake to ``done_valid``, by ``FP_PIPES``, logn and whether the comparison
is met. ``rf_fft`` issues some phases on one parity of its free-running cycle
count, so the count is one cycle higher when the start handshake falls on an
odd cycle of ``rf_fft``. The table gives the count from an even cycle, as
``make test-kgen-check`` (logn 2 to 8) and ``make test-kgen-check-slow``
(logn 9 and 10, and every logn at one pipe) measure and check it for every
candidate. A pass and an invertibility failure take the same time, and
``make formal-kgen-check`` proves on two copies that no request and no
handshake of the unit depends on the coefficients of f, g or NTT(f). Waits
for the read port or for ``rf_ntt`` stages of context V lengthen the count
and leave the result unchanged.

.. list-table::
   :header-rows: 1
   :widths: 12 22 22 22 22

   * - logn
     - Gram-Schmidt failure, two pipes
     - Pass or invertibility failure, two pipes
     - Gram-Schmidt failure, one pipe
     - Pass or invertibility failure, one pipe
   * - 2
     - 263
     - 316
     - 264
     - 317
   * - 3
     - 378
     - 454
     - 384
     - 460
   * - 4
     - 568
     - 681
     - 583
     - 696
   * - 5
     - 903
     - 1,083
     - 953
     - 1,133
   * - 6
     - 1,545
     - 1,856
     - 1,638
     - 1,949
   * - 7
     - 2,776
     - 3,354
     - 3,050
     - 3,628
   * - 8
     - 5,306
     - 6,439
     - 5,971
     - 7,104
   * - 9
     - 10,467
     - 12,763
     - 11,936
     - 14,232
   * - 10
     - 20,912
     - 25,651
     - 24,110
     - 28,849

At logn 9 and 10 a candidate that reaches the NTT takes 12,763 and 25,651
cycles at two pipes, against the 13,400 and 27,000 derived in Solve budget
for the Gram-Schmidt norm and invertibility of one candidate and their
budgets of 20,000 and 40,000.

A ``flush`` takes effect at the next clock edge. The unit is idle and
``start_ready`` is high in the cycle after the flush, no ``done_valid`` is
raised and no request follows. The flow must flush ``rf_fft`` and the F
partition of ``rf_ntt`` in the same cycle, because their passes and commands
are not cancelled by this unit, and must leave ``rf_fft`` its
``FLUSH_CYCLES`` before the next check if the count above is to hold. Every
register that held a coefficient or a count, the FIFO entries included, is
zero in the cycle of ``done_valid`` and in the cycle after a flush, and
``done`` is zero in the cycle after ``done_valid``. A wipe clears them again.
The work memory and the F partition keep f, g and NTT(f) until the F wipe.

Key image
~~~~~~~~~

``rf_kgen_image`` streams the key source image of the candidate that the
solve has accepted, in the layout of doc/interface.rst, section Memory
images (f, g, F and G, n 16-bit little-endian coefficients each). The beats
are those that ``rf_dma`` hands a ``LOAD_KEY`` from the bus, so ``rf_keyx``
cannot tell the two sources apart, and the exported image is the same bytes.
f and g come from the store of ``rf_kgen_sample`` through its read port, and
F and G from a read of ``rf_ntru``. The unit keeps no copy between starts.
Every start reads the store and the solver again, so the hand-over to
``rf_keyx`` and the export write are two starts of the same unit. Its own
type is in ``rf_kgen_pkg``, and it has its own file list
(``rtl/kgen_image.f``).

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Signal
     - Dir
     - Meaning
   * - ``flush``
     - in
     - Abandons the image
   * - ``wipe``, ``wipe_done``
     - in, out
     - Clears the registers while ``busy`` and ``flush`` are low.
       ``wipe_done`` pulses in the next cycle.
   * - ``busy``
     - out
     - An image or a store read is in progress
   * - ``start_valid``, ``start_ready``, ``start``
     - in, out, in
     - Starts one image of logn 2 to ``MAX_LOGN`` (``rf_kgen_image_cmd_t``).
       Ready only while idle.
   * - ``read_valid``, ``read_ready``, ``read_req``, ``read_rvalid``,
       ``read_rsp``
     - out, in, out, in, in
     - Read port of the sampler's store
   * - ``solve_read_valid``, ``solve_read_ready``
     - out, in
     - Read request of F and G, to ``read_valid`` and ``read_ready`` of
       ``rf_ntru``
   * - ``small_out_valid``, ``small_out_ready``, ``small_out``
     - in, out, in
     - F then G from ``rf_ntru`` (``rf_small_beat_t``), ``last`` on
       coefficient n - 1 of G (asserted)
   * - ``image_valid``, ``image_ready``, ``image``
     - out, in, out
     - The image as read beats (``rf_kg_key_beat_t``)

An image is n/2 beats. Beat k carries bytes 16k to 16k + 15 of the image,
byte j in bits 8j + 7 to 8j, so coefficient i of a beat lies in bits 16i + 15
to 16i. Every beat has ``bytes`` 16 and ``err`` 0, and ``last`` is set on beat
n/2 - 1 only. These are the fields that ``rf_dma_rd`` gives an aligned read
of 8n bytes, which is a whole number of beats at every logn.

At the start the unit raises ``solve_read_valid`` until the solver takes it.
It reads the 2n coefficients of f and then g from the store, one a cycle.
A response arrives three cycles after its request and waits in a FIFO of
five entries (``rf_fifo``, cleared on flush), and a read is issued only while
the requests in flight and the FIFO entries together are fewer than five.
Once every store response is in the FIFO, the unit takes the 2n coefficients
of F and G from ``small_out``, which the solver holds until then. Eight
coefficients from the FIFO fill one beat, which moves to the output register
as the next beat starts to fill.

The last beat is taken 4n + 6 cycles after the start handshake when the
store port, the solver stream and the consumer do not stall, as
``make test-kgen-image`` measures and checks at logn 2 to 10 (22 cycles at
logn 2, 4,102 at logn 10). The count depends on logn only, and
``make formal-kgen-image`` proves on two copies that no request, handshake or
beat flag of the unit depends on the coefficients. Every cycle in
which ``image_ready`` or ``read_ready`` is low, or in which the solver offers
no coefficient that the unit would take, can lengthen it.

A ``flush`` takes effect at the next clock edge. The unit is idle and
``start_ready`` is high in the cycle after the flush, and no request, beat or
``small_out`` handshake follows. A response to a store read made before the
flush is dropped. The flow must flush ``rf_ntru`` in the same cycle, because
the unit does not cancel the solver's read. Every register that held a
coefficient (the FIFO entries, the beat being filled and the output beat) and
every count is zero in the cycle after the handshake of the last beat and in
the cycle after a flush. A wipe clears them again.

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
data returns two cycles after the request. The address flops load every
cycle, zero when the bank has no request, so that no hold enable sits on the
read path. A bank must take at most one
request a cycle, which is asserted over the four read and four write ports.
The macros have no write mask, so every write is a whole row.

The controller places every value of a solve by the memory map of Memory
map below. A plane of degree 1 or 2 takes a whole row. A solve of logn 10
holds at most 8,192 words at once (2,048 rows, the whole memory at
``MAX_LOGN`` 10), and a solve of logn 9 at most 4,096 words (1,024 rows, the
whole memory at ``MAX_LOGN`` 9). Both peaks fall in the reduction of depth 0,
which holds f, g, F and G of two words each and the two planes of k.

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

``rf_ntru`` holds the memory, the lanes and the sequencers. ``rf_ntru_ntt``
runs the transforms, pointwise products and pairings, ``rf_ntru_conv`` runs
the twiddle build and the conversions between words and residues,
``rf_ntru_approx`` streams the binary64 approximations, ``rf_ntru_msub`` runs
the multiply-subtract operations on word multipliers of its own, and
``rf_ntru_clear`` zeroes the memory. A command goes to the sequencer of its
operation, and the lanes and memory ports follow the busy sequencer. One
operation runs at a time. The module is ``rf_ntru_core`` in ``rtl/ntru``.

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
   * - ``f64_valid``, ``f64_ready``, ``f64``
     - out, in, out
     - Approximation stream (``rf_f64_beat_t``, a type parameter), one
       binary64 value a beat, coefficient 0 first, ``last`` on coefficient
       n - 1

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Field
     - Content
   * - ``op``
     - One of the operations below
   * - ``logn``
     - 0 to ``MAX_LOGN`` for ``NTRU_INV``, ``NTRU_PMUL``, ``NTRU_PSCALE``,
       ``NTRU_RESIDUE``, ``NTRU_CRT``, ``NTRU_CENTER``, ``NTRU_MSUB`` and
       ``NTRU_SUBSH``, 1 to ``MAX_LOGN`` for ``NTRU_FWD``, ``NTRU_NORM``,
       ``NTRU_LIFT`` and ``NTRU_APPROX``, and 2 to ``MAX_LOGN`` for
       ``NTRU_TWIDDLE`` (asserted). Ignored by ``NTRU_CLEAR``.
   * - ``a``, ``b``, ``y``, ``tw``
     - Base rows of the operands, the result and the twiddle table or product
       vector
   * - ``words``
     - Word count W of ``NTRU_RESIDUE`` and ``NTRU_APPROX``, step index j of
       ``NTRU_CRT``, prime count K of ``NTRU_CENTER``, word count W of y of
       ``NTRU_MSUB`` and ``NTRU_SUBSH`` (9 bits)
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
value of W words is held as W planes, plane i at rows base + i n/4, so word i
of coefficient c is word c mod 4 of row base + i n/4 + c/4. From n = 4 down a
plane takes one row, plane i at row base + i, and below n = 4 coefficient c is
word c of the row and the other words are unused. The conversions write 0
into them. A word holds a 31-bit digit in bits 30 to 0, word 0 least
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
product is needed. The pairings ``NTRU_NORM`` and ``NTRU_LIFT`` scale their
products by R^-1 in the same way.

Operand rules, all asserted at the command:

* The transforms and pointwise products need ``a``, ``b`` and ``y`` on a
  multiple of n/4 rows and ``tw`` even.
* The conversions need ``a``, ``y`` and ``tw`` on a multiple of min(4, n/4)
  rows, which is any row up to n = 4. ``b`` may be any row.
* Every operation except ``NTRU_CENTER`` needs 2^30 < p < 2^31, which every
  prime of the list meets, because the digit reduction subtracts p once and
  TW[0] = R mod p is formed as 2^32 - 2p or 2^32 - 3p.
* ``NTRU_RESIDUE``, ``NTRU_CENTER`` and ``NTRU_APPROX`` need a word count of
  at least 1. The W planes of ``NTRU_APPROX`` must lie inside the memory.
* A plane of degree below 4 takes one row. ``NTRU_NORM`` needs ``a`` on a
  multiple of its plane of degree n and ``y`` on a multiple of the plane of
  degree n/2. ``NTRU_LIFT`` needs ``a`` on a multiple of the plane of degree
  n/2 and ``b`` and ``y`` on a multiple of the plane of degree n.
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
   * - ``NTRU_NORM``
     - y[i] = mont(a[2i], a[2i + 1]) for i < n/2, the field norm of an NTT
       plane of degree n as an NTT plane of degree n/2 (doc/falcon_math.rst,
       "Solver arithmetic"). ``y`` may equal ``a``.
   * - ``NTRU_LIFT``
     - y[j] = mont(a[j >> 1], b[j ^ 1]) for j < n, with ``a`` an NTT plane of
       degree n/2, the lift a(x^2) b(-x) in NTT form. ``y`` may equal ``b`` or
       be disjoint from ``a`` and ``b``.
   * - ``NTRU_APPROX``
     - For every coefficient of the W word planes at ``a``, from coefficient
       0, the binary64 nearest to floor(x / 2^(31 (W - T))), ties to even,
       with T = min(10, W), on the stream (doc/falcon_math.rst, "Babai
       reduction"). Bit 30 of the top word is the sign, bit 31 of every word
       is ignored, and a zero value gives +0.
   * - ``NTRU_CLEAR``
     - Zero in every row of the solver memory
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

A plane below four words takes one row, whose group is row 0 alone. A
butterfly of degree 2 takes words 0 and 1 of the row, and words 2 and 3 are
written as zero. The inverse of degree 1 is its scale pass alone.

``NTRU_NORM`` and ``NTRU_LIFT`` are pointwise passes with other addressing,
one group for each four rows of the result. A group k of ``NTRU_NORM`` reads
rows 8k to 8k + 3 of ``a`` in phase 0 and rows 8k + 4 to 8k + 7 in phase 1,
and writes rows 4k to 4k + 3 of ``y``. A group of ``NTRU_LIFT`` reads rows
2k and 2k + 1 of ``a`` in phase 0 and rows 4k to 4k + 3 of ``b`` in phase 1.
Each read phase takes consecutive rows from a multiple of their count, so no
bank sees two requests. Products beyond the degree of the result are not
issued, and their words of the last row are written as zero.

Conversion schedule
~~~~~~~~~~~~~~~~~~~

``rf_ntru_conv`` works in rounds of 8 cycles of 16 items, two items a cycle,
item 2 phase + lane. A chain value goes from a lane output straight back into
the same lane 8 cycles later, so 16 interleaved chains keep both lanes full.
From n = 16 a round serves a group of 16 coefficients, item c for coefficient
c. Below n = 16 there is one group, and the items are filled in two ways.

* A lane chain (the residue chain of ``NTRU_RESIDUE`` and of a CRT step) is
  split into 2^h interleaved word segments, segment k holding words k,
  k + 2^h, k + 2^(h+1) and so on, with h at most 4 - logn. Segment k of
  coefficient c is item k n + c. A segment runs the chain with the stride
  X = 2^(31 2^h) R mod p in place of 2^31 R, from its top word down. The
  round count of h is given in the next section, and the command takes the h
  with the fewest rounds (the smaller on a tie, ``rf_ntru_pkg::digit_split``),
  so h = 0 for short values.
* A word loop (the word rounds of a CRT step and of ``NTRU_CENTER``) runs
  2^v consecutive words of one coefficient on one lane in consecutive phases,
  with v = 2 up to n = 4, 1 at n = 8 and 0 from n = 16
  (``rf_ntru_pkg::word_split``). A word unit takes the carry of a slot in
  the cycle after it forms it, so a carry chain can advance one word a
  cycle. Lane l runs coefficients l, l + 2 and so on. Up to n = 4 a round
  therefore holds 4 words of every coefficient, which fills 4n of the 16
  items below n = 4.

A split chain starts with h rounds of squarings on one item, from 2^31 R, and
keeps every power 2^(31 2^l) R it forms, the last being X. After the segment
rounds it folds the segments in h rounds. Fold level l takes the top segment
of every block of 2^(l+1) segments, multiplies it by 2^(31 2^l) R and adds the
value of the block below, which arrived in an earlier phase (or arrives on
lane 0 in the same cycle at n = 1 and level 0). The residue of coefficient c
ends in item (2^h - 1) n + c. A CRT step then waits one round before its
difference round, which reads it from the result buffer.

Every round reads the rows of its planes as a run of consecutive rows, one
aligned block of four rows a cycle, so that a cycle never takes a bank twice
whatever the base row. The residue rounds read no single row and overlap no
write, so they read up to five blocks, in phases 5 down to 1 (16 rows from any
row at n = 1). The other rounds read up to two blocks in phases 5 and 3,
around the single row of the P_j vector in phase 4. Every read returns by
phase 7 and moves to the issue stage at the end of the round. Writes follow
the same rule: the run of the stored round in phases 0 and 1, and a row of
the running product in phase 6 once the last product word of its round is
out.

* ``NTRU_TWIDDLE`` takes 9 dependent squarings from psi_p R to form
  G_s = TW[2^s] for s = 8 down to 0, builds TW[0] to TW[15] in registers in
  four rounds and writes them, and then runs one pass for each s from 4 to
  logn - 1 that scales words 0 to 2^s - 1 by G_s into words 2^s to
  2^(s+1) - 1. Two idle rounds before each pass keep it from reading rows not
  yet written. The chain and small table take 104 cycles at every n.
* ``NTRU_RESIDUE`` forms r = mont(r, 2^31 R) + d_i = r 2^31 + d_i mod p for
  i = W - 1 down to 0 in ``LANE_MAC``, with the signed top digit raised by p
  when negative and the lower digits lowered by p when at or above p. A split
  chain forms r = mont(r, X) + d_i over the words of its segment and folds
  the segments as above.
* A CRT step reduces x modulo p_j with the residue chain over its j words,
  forms the digit s in one round of ``LANE_GS`` and adds s P_j to x in word
  loops over j + 1 words, with P_(j+1) formed on the third word unit in the
  same phases of the first group.
* ``NTRU_CENTER`` forms the borrow of 2x - P in word loops over the K words,
  which gives the sign (x > (P - 1)/2), and then v = x - sign P in K more
  words. Words i with 31 i <= B are written, and every bit of the value at or
  above bit B must equal the sign, or ``done.size`` is set.

Approximation stream
~~~~~~~~~~~~~~~~~~~~

``rf_ntru_approx`` reads one row a cycle on memory port 0 and handles the four
coefficients of a row together. With T = min(10, W), a group reads the top
plane W - 1 for the signs and then the planes W - T to W - 1 from the lowest,
R = T + 1 reads, or the single plane when T = 1 (R = 1). Groups start every
P = max(R, 4) cycles, so the stream carries one value a cycle for T up to 3
and four values every T + 1 cycles above that.

Each word becomes a word of the magnitude as it arrives. A negative value is
complemented and 1 is added, the carry moving up while the words below are
zero. For every coefficient the unit keeps the three words that start at the
highest nonzero word of the magnitude and a sticky bit of the nonzero words
below them. Three words of 31 bits always hold the 53 bits of the mantissa and
the rounding bit. At the last read of a group the four windows move to a row
buffer, which feeds the rounding pipeline one coefficient a cycle: the leading
zero count of the top word, the shift of the 93-bit window, the round to
nearest even with the carry into the exponent, and the output register. The
31-bit increment of the negation and the 53-bit increment of the rounding sit
in different stages.

A cycle with ``f64_valid`` high and ``f64_ready`` low holds the windows, the
row buffer and the rounding pipeline. Rows already requested wait in a FIFO of
four rows, and a read is issued only while the FIFO has room for it and the
reads in flight, so nothing is lost and the stream resumes where it stopped.
A stall lengthens the operation by at least its own cycles, and the latency of
the table below holds only while ``f64_ready`` stays high. ``f64_ready``
reaches the enables of the whole pipeline in its cycle, so the consumer
should drive it from a register.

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
     - 8 G D + 18
   * - ``NTRU_CRT``, step j
     - 8 G (D' + 1 + ceil((j + 1) / 2^v)) + 18 + t
   * - ``NTRU_CENTER``
     - 16 G ceil(K / 2^v) + 18 + t
   * - K CRT steps and the centering, from n = 16
     - 8 G K (K + 3) + 18 (K + 1)
   * - ``NTRU_NORM``
     - 1 + 8 max(1, n/32) + 13
   * - ``NTRU_LIFT``
     - 1 + 8 G + 13
   * - ``NTRU_APPROX``
     - (max(1, n/4) - 1) P + R + min(4, n) + 7, with R and P as in
       Approximation stream, while ``f64_ready`` stays high
   * - ``NTRU_CLEAR``
     - 2^(MAX_LOGN+1) / 4 + 2, 514 at ``MAX_LOGN`` 10 and 258 at 9
   * - ``NTRU_MSUB``
     - 21 + 4 L + 4 R (W2 (R + P) + S - W2), with R = max(1, n/4), P = 1
       and L = R/2 from degree 16 up, P = 0 and L = R below
   * - ``NTRU_SUBSH``
     - 21 + 4 R S

The residue chain of W words takes D = W rounds unsplit (h = 0) and
D = 2h + ceil(W / 2^h) rounds in 2^h segments. In a CRT step it runs over the
j words of x and takes D' = j unsplit and D' = 2h + ceil(j / 2^h) + 1 split.
Each command takes the h from 0 to max(0, 4 - logn) with the fewest rounds,
the smaller on a tie, for D and D' apart. v is 2 up to n = 4, 1 at n = 8 and
0 from n = 16, and t is 1 below n = 16, where the last run of a word loop can
take two write blocks, and 0 from n = 16. From n = 16 the formulas are
8 G W + 18, 16 G (j + 1) + 18 and 16 G K + 18.

.. list-table::
   :header-rows: 1
   :widths: 10 12 12 14 14 14 12 12

   * - logn
     - FWD
     - INV
     - PMUL, PSCALE
     - TWIDDLE
     - RESIDUE, W = 2
     - CRT K = 2 and CENTER
     - K = 3
   * - 2
     - 39
     - 60
     - 22
     - 122
     - 34
     - 113
     - 164
   * - 3
     - 58
     - 79
     - 22
     - 122
     - 34
     - 113
     - 188
   * - 4
     - 77
     - 98
     - 22
     - 122
     - 34
     - 134
     - 216
   * - 5
     - 116
     - 145
     - 30
     - 146
     - 50
     - 214
     - 360
   * - 6
     - 187
     - 232
     - 46
     - 178
     - 82
     - 374
     - 648
   * - 7
     - 330
     - 407
     - 78
     - 226
     - 146
     - 694
     - 1,224
   * - 8
     - 633
     - 774
     - 142
     - 306
     - 274
     - 1,334
     - 2,376
   * - 9
     - 1,288
     - 1,557
     - 270
     - 450
     - 530
     - 2,614
     - 4,680
   * - 10
     - 2,711
     - 3,236
     - 526
     - 722
     - 1,042
     - 5,174
     - 9,288

.. list-table::
   :header-rows: 1
   :widths: 10 14 14 16 16 16 14

   * - logn
     - NORM
     - LIFT
     - APPROX, W = 1
     - APPROX, W = 2
     - APPROX, W = 5
     - APPROX, W >= 10
   * - 1
     - 22
     - 22
     - 10
     - 12
     - 15
     - 20
   * - 2
     - 22
     - 22
     - 12
     - 14
     - 17
     - 22
   * - 3
     - 22
     - 22
     - 16
     - 18
     - 23
     - 33
   * - 4
     - 22
     - 22
     - 24
     - 26
     - 35
     - 55
   * - 5
     - 22
     - 30
     - 40
     - 42
     - 59
     - 99
   * - 6
     - 30
     - 46
     - 72
     - 74
     - 107
     - 187
   * - 7
     - 46
     - 78
     - 136
     - 138
     - 203
     - 363
   * - 8
     - 78
     - 142
     - 264
     - 266
     - 395
     - 715
   * - 9
     - 142
     - 270
     - 520
     - 522
     - 779
     - 1,419
   * - 10
     - 270
     - 526
     - 1,032
     - 1,034
     - 1,547
     - 2,827

The formulas hold below logn 2 as well. At logn 1 ``NTRU_FWD`` takes 20
cycles and ``NTRU_INV`` 41, at logn 0 ``NTRU_INV`` takes 22, and the pointwise
products take 22 at both.

The testbench checks the cycle count of every command against these figures,
at logn 0 to 8 in ``make test-ntru`` and at logn 0 to 4, 9 and 10 in
``make test-ntru-slow``. ``make test-ntru`` also runs the transforms, the
pairings and the approximations at logn 1 and the inverse and the pointwise
products at logn 0. An approximation is counted only when run with
``f64_ready`` held high, and each is run again with random stalls, where only
the values are checked. ``make formal-ntru`` proves, unbounded at logn 1 and
2, the latency of ``NTRU_NORM`` and ``NTRU_LIFT`` with the other NTT
operations, and for ``NTRU_APPROX`` at every word count the n beats with
``last`` on the last, a timing that no memory data changes under any pattern
of ``f64_ready``, and the latency of the table while ``f64_ready`` stays
high. At logn 10 a transform uses 94 % of the two lanes. At
small n the drain of each pass dominates (80 butterflies in 116 cycles at
logn 5).

The widest conversions of the schedule fall at the deep depths, at 1 to 16
coefficients. The table gives them for one polynomial, with the residue word
count (the larger of the f, g words and the F, G words of the depth) and the
prime count (the larger of the f, g primes and the lifted primes) of the
schedule in doc/falcon_math.rst, from the formulas above. A solve converts two
polynomials at each of them.

.. list-table::
   :header-rows: 1
   :widths: 14 14 10 18 10 34

   * - Solve logn
     - Degree
     - W
     - ``NTRU_RESIDUE``
     - K
     - K CRT steps and ``NTRU_CENTER``
   * - 9
     - 1
     - 106
     - 138
     - 106
     - 25,209
   * - 9
     - 2
     - 54
     - 122
     - 159
     - 52,576
   * - 9
     - 4
     - 28
     - 106
     - 80
     - 18,803
   * - 9
     - 8
     - 14
     - 90
     - 41
     - 9,238
   * - 9
     - 16
     - 8
     - 82
     - 22
     - 4,814
   * - 10
     - 1
     - 209
     - 194
     - 209
     - 77,134
   * - 10
     - 2
     - 105
     - 178
     - 314
     - 177,121
   * - 10
     - 4
     - 54
     - 162
     - 158
     - 61,949
   * - 10
     - 8
     - 28
     - 146
     - 80
     - 30,563
   * - 10
     - 16
     - 14
     - 130
     - 41
     - 15,188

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

Babai reduction
~~~~~~~~~~~~~~~

``rf_ntru_babai`` runs the Babai reduction of one depth of the ascent
(doc/falcon_math.rst, "Babai reduction") on F and G in place. The solver
controller starts it after the lift of the depth and lends it the command port
and the row port of ``rf_ntru_core`` and the pass port of ``rf_fft`` until its
completion. It owns the whole ``rf_fft`` work memory while it runs. The
approximations flow from the core's f64 stream into ``rf_fft`` directly, and the
rounded factors k come back from ``rf_fft`` on ``k`` and are written into two
word planes of the solver memory through the row port. The transforms are
taken at logm = logn - depth, and every binary64 step is a pass, so the
operation order is that of ``rf_fft`` and the factors equal the model's bit for
bit.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Signal
     - Dir
     - Meaning
   * - ``flush``
     - in
     - Abandons the depth. The unit is idle in the next cycle, raises no
       ``done_valid`` and issues no request after the flush cycle.
   * - ``start_valid``, ``start_ready``, ``start``
     - in, out, in
     - ``rf_ntru_reduce_t``: logn, depth, the bases of f_d, g_d (fg_words
       planes each), F and G (lifted words planes each) and of the two k
       planes, fg_words, the lifted bits B_0, lo, hi and the schedule's step
       count. ``start_ready`` is high while idle.
   * - ``done_valid``, ``done``
     - out
     - One-cycle pulse with ``rf_ntru_reduce_done_t``: the result
       (``RF_SOLVE_OK``, ``RF_SOLVE_SIZE`` or ``RF_SOLVE_REDUCTION``) and the
       word count of the last bound, the F, G words of the depth
   * - ``core_cmd_valid``, ``core_cmd_ready``, ``core_cmd``,
       ``core_done_valid``, ``core_done``
     - out, in, out, in, in
     - ``NTRU_APPROX`` and ``NTRU_MSUB``, one at a time
   * - ``row_valid``, ``row_ready``, ``row_write``, ``row_addr``,
       ``row_wdata``, ``row_rvalid``, ``row_rdata``
     - out, in, out, out, out, in, in
     - Writes of the factor rows. Nothing is read.
   * - ``pass_valid``, ``pass_ready``, ``pass_cmd``, ``pass_done_valid``,
       ``pass_done``
     - out, in, out, in, in
     - Passes of ``rf_fft``, issued back to back as ``pass_ready`` allows
   * - ``k_valid``, ``k_ready``, ``k``
     - in, out, in
     - Factors of ``RF_PASS_STORE_K``, coefficient 0 first
   * - ``trace_valid``, ``trace``
     - out
     - ``TRACE_K`` when the k planes are written and ``TRACE_STEP`` when F and
       G of a step are complete, with the step index

Step parameters
^^^^^^^^^^^^^^^

The step count and W_t, s_t, e_t and B_(t+1) are formed in the unit from
B_0, lo, hi and fg_words by the recurrence of doc/falcon_math.rst, in four
cycles before each step. The word count floor(B / 31) + 1 is taken as
(B * 33826) >> 20 plus one, with the product formed by shifts and adds. Because
31 * 33826 = 2^20 + 30, the product exceeds B / 31 by 30 B / (31 * 2^20), which
stays below the 1/31 that separates B / 31 from the next integer whenever
30 B < 2^20, so the quotient is exact for every B below 34,952 and therefore
over the whole 14-bit field. The scale 2^(-e_t) of ``RF_PASS_STORE_K`` is the
binary64 value with exponent field 1023 - e_t. The schedule gives e_t from -63
to 226. The last step is the first with s_t = 0, and its index plus one must
equal the schedule's count (asserted).

Pass sequence
^^^^^^^^^^^^^

The depth starts with a prologue, and each step then runs the list below. Work
addresses are in complex entries, with slot i at i * 2^(MAX_LOGN-1).

.. list-table::
   :header-rows: 1
   :widths: 22 34 44

   * - Round
     - Pass (a, b to y0)
     - Core operation
   * - Prologue
     - ``RF_PASS_LOAD_F64`` to a, then to b
     - ``NTRU_APPROX`` of f_d, then of g_d (fg_words)
   * -
     - ``RF_PASS_FFT`` of a, of b
     -
   * -
     - ``RF_PASS_NORM2`` a, b to A, ``RF_PASS_RDIV`` A to w with scalar 1.0
     -
   * - Step t
     - ``RF_PASS_LOAD_F64`` to A, then to B
     - ``NTRU_APPROX`` of F, then of G (W_t)
   * -
     - ``RF_PASS_FFT`` of A, of B
     -
   * -
     - ``RF_PASS_CMULJ`` A, a to A, ``RF_PASS_CMULJ`` B, b to B,
       ``RF_PASS_ADD`` A, B to A, ``RF_PASS_VSCALE`` A, w to A
     -
   * -
     - ``RF_PASS_IFFT`` of A, ``RF_PASS_STORE_K`` of A with 2^(-e_t)
     - Factor rows through the row port
   * -
     -
     - ``NTRU_MSUB`` of F by k and f_d, then of G by k and g_d, shift s_t,
       W_t planes, bound B_(t+1)

The FFT and IFFT passes are not issued at logm 1. ``RF_PASS_NORM2`` with two
inputs gives add(norm2(a).re, norm2(b).re) in its pipe (the combine stage forms
each squared norm and the post adder adds them), which is the order of
doc/falcon_math.rst. The first load and its approximation start together, and
the second load is issued once both are complete, because a feed phase starts
on an empty engine. The second approximation starts as soon as its load is
taken, and the rest of the list follows it into the command queue of
``rf_fft``.

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - Slot
     - Address at MAX_LOGN 10
     - Content
   * - 0
     - 0
     - a = FFT(approx(f_d))
   * - 1
     - 512
     - b = FFT(approx(g_d))
   * - 2
     - 1,024
     - w = 1 / (norm2(a) + norm2(b))
   * - 3
     - 1,536
     - The squared norms in the prologue, then A and the quotient of a step,
       left scaled by ``RF_PASS_STORE_K``
   * - 4
     - 2,048
     - B

The factors arrive in coefficient order and are written four to a row into the
two k planes at ``base_k``: the low 31-bit digit with bit 31 clear into plane
0 and the sign word (all ones for a negative k) into plane 1. At logm 1 a row
holds two factors and its upper words are zero. A row pair is written in the
two cycles after the fourth factor, so the stream is never held while the core
is idle.

A done flag of ``RF_PASS_STORE_K`` ends the depth with ``RF_SOLVE_REDUCTION``
once the pass and the factor rows are complete, without a trace or an MSUB. A
size flag of either ``NTRU_MSUB`` ends it with ``RF_SOLVE_SIZE`` after both
have run, after ``TRACE_K`` and without ``TRACE_STEP``. A flush clears the
parameters, the counters and the factor rows in the next cycle.

Cycles of a depth
^^^^^^^^^^^^^^^^^

``rf_fft`` issues the butterflies of a transform on the parity of a cycle
counter that runs from reset, so a transform started one cycle later can end a
cycle later than otherwise. The unit keeps the same counter, so it must take
the reset of ``rf_fft``, and starts every round (the prologue and each step) on
an even cycle, which costs 0 or 1 cycle. A depth whose prologue starts without
waiting waits one cycle before its last trace and its completion instead. A
round of given logm and word count then always takes the same count, and a
depth takes the same count from any start cycle.

A cycle of a round is counted against the core while a core operation is
open, against ``rf_fft`` while only passes or factor rows are open or the
round waits for its even cycle, and against the unit otherwise. While every
port takes each request in the cycle it is offered, the unit's own share is
exactly 13 cycles a step and 5 in the prologue (asserted, and not asserted for
a round in which a port held a request back). With A the cycle count of an
``NTRU_APPROX`` that streams into ``RF_PASS_LOAD_F64``:

.. code-block:: text

   prologue = 2 A(logm, fg_words) + P'(logm) + 5
   step(t)  = 2 A(logm, W_t) + 2 op_cycles(NTRU_MSUB, logm, W_t, fg_words, s_t)
              + P(logm) + 13
   depth    = prologue + sum of step(t) + 8

The ``NTRU_MSUB`` latency is asserted against ``op_cycles``. ``rf_fft``
documents no fixed latency for a pass, and a load holds its stream while the
phase of the first half of the polynomial drains, so A exceeds
op_cycles(``NTRU_APPROX``). The excess measured was 21 cycles at logm 1, 2, 9 and
10, and 14 to 21 at logm 3 to 8, where it depends on the word count and on
nothing else. P(logm) and P'(logm)
are the shares of the passes and the factor rows. P does not depend on W_t or
on the data. The formula counts the prologue without its alignment and the
last step without its wait, and exactly one of the two takes a cycle. The
measured P' includes the alignment, and at logm 1 it also depends on fg_words
through the end of the approximation of the second load. The testbench times the
prologue from the start handshake to the completion of ``RF_PASS_RDIV``, each
step up to its ``TRACE_STEP``, and the depth from the start handshake to the
completion, which comes in the cycle of the last ``TRACE_STEP``. The constant 8
holds for these windows. ``make test-ntru-babai-units`` measured the figures below on every
depth of logn 2 to 8, and ``make test-ntru-babai-slow`` those of logm 9 and 10
on every depth of logn 9 and 10. The first step of a depth is timed from the
completion of the prologue's last pass, so its P reads up to 3 cycles more.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20

   * - logm
     - P(logm)
     - P'(logm)
   * - 1
     - 159
     - 120 to 123
   * - 2
     - 223
     - 181
   * - 3
     - 295
     - 286
   * - 4
     - 383
     - 460
   * - 5
     - 501
     - 763
   * - 6
     - 701
     - 1,340 to 1,341
   * - 7
     - 1,045
     - 2,443 to 2,444
   * - 8
     - 1,855
     - 4,717 to 4,718
   * - 9
     - 3,623
     - 9,366 to 9,367
   * - 10
     - 7,357
     - 18,787 to 18,788

The reductions of all depths of one key took 301,259 cycles at logn 8,
986,647 at logn 9 and 3,569,997 at logn 10 (sums of the measured depths, from
1,649,982 at logn 10 depth 0 down to 96,433 at depth 7). The multiply-subtract
takes most of it, for example 2 x 266,773 cycles of each 543,026-cycle step of
logn 10 depth 0. The Solve budget derives 442,000 cycles at logn 9 and
1,258,000 at logn 10 for the reduction products, the approximations and the
Babai passes together, so the measured reduction is about 2.2 and 2.8 times
those rows.

Stopping and wiping
~~~~~~~~~~~~~~~~~~~

A ``flush`` of ``rf_ntru`` takes effect at the next clock edge. ``cmd_ready``
is low in the flush cycle, so no command is taken in it. The sequencer
is idle and ``cmd_ready`` is high in the cycle after the flush, no
``done_valid`` is raised, the groups in flight are dropped and no memory
request is issued after the flush cycle. A write requested in the flush
cycle itself completes, and the rows that a sequencer reads in it are dropped
on arrival, also when a command is taken in the cycle after the flush. Each
sequencer clears its registers that can hold a residue or a word (read, hold,
result and write buffers, in
``rf_ntru_conv`` the mixed-radix digits, the G values, the fold weights, TW[0], the product row
and the carries and signs of the word units, and in ``rf_ntru_msub`` the
signs and words of k, the rows of f, b and y, the multiplier operands, the
sums, digits, carries, borrows and the result row) in every idle cycle, so in
the cycle after the flush. The lane pipelines, the delay stages of the word
units and the four stages of the ``rf_ntru_msub`` multipliers run on and
hold operand values for at most 8 more cycles, then only zeros. No lane register therefore holds a residue 9 cycles after the flush.
The memory contents are left for the F wipe.

A flush also stops ``NTRU_APPROX`` and ``NTRU_CLEAR``. A beat on the stream
in the flush cycle can still be taken, and none follows. ``rf_ntru_approx``
clears its windows, row buffer, rounding stages and output register in every
idle cycle, and empties and zeroes its row FIFO. A clear cut off by a flush
leaves the later rows as they were, so the wipe must then start
``NTRU_CLEAR`` again. The clear writes rows 4k to 4k + 3 in the cycle k + 1
after its command. Its last cycle reads rows 0 to 3, which are zero by then,
because the read register of each bank still holds the last row read before
the clear, and from the cycle after ``done_valid`` every bank register holds
zero.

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

Solver top
~~~~~~~~~~

``rf_ntru`` connects four units. ``u_ctrl`` (``rf_ntru_ctrl``) runs the
solve, ``u_core`` (``rf_ntru_core``) holds the solver memory and runs the
operations, ``u_gcd`` (``rf_ntru_gcd``) finds the cofactors of the
resultants, and ``u_babai`` (``rf_ntru_babai``) runs the reduction of one
depth. The controller drives the command port and the row port of the core.
While a reduction runs it hands both ports to ``rf_ntru_babai``, which also
owns the pass port and the work memory of ``rf_fft``. The binary64 stream of
``NTRU_APPROX`` goes from the core straight to the ``f64`` port, and the
rounded factors return on the ``k`` port to ``rf_ntru_babai``. The types of
``rf_pkg`` are type parameters, and ``CFG`` sets ``MAX_LOGN``.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Signal
     - Dir
     - Meaning
   * - ``flush``
     - in
     - Abandons the solve, the read or the wipe (Solve cycles)
   * - ``wipe``, ``wipe_done``
     - in, out
     - Starts a wipe while the solver is idle and no solve is offered.
       ``wipe_done`` pulses once the solver memory, the RAMs of
       ``rf_ntru_gcd`` and the controller registers are clear.
   * - ``busy``
     - out
     - A solve, a read or a wipe runs
   * - ``solve_valid``, ``solve_ready``, ``solve_cmd``
     - in, out, in
     - Solve command (``rf_solve_cmd_t``, logn and tag), taken only while
       idle
   * - ``small_in_valid``, ``small_in_ready``, ``small_in``
     - in, out, in
     - f then g after the command, n coefficients each from coefficient 0,
       ``last`` on coefficient n - 1 of g (``rf_small_beat_t``)
   * - ``solve_done_valid``, ``solve_done``
     - out
     - One pulse a solve with the result and the tag (``rf_solve_done_t``)
   * - ``read_valid``, ``read_ready``
     - in, out
     - Starts a read of F and G after a solve that ended ``RF_SOLVE_OK``,
       as often as asked until the next solve or a wipe
   * - ``small_out_valid``, ``small_out_ready``, ``small_out``
     - out, in, out
     - F then G, n coefficients each, ``last`` on coefficient n - 1 of G
   * - ``prime_req_valid``, ``prime_req``, ``prime``
     - out, out, in
     - Prime of the table by index, returned two cycles after the request
   * - ``sched_req_valid``, ``sched_req``, ``sched``
     - out, out, in
     - Schedule row of a depth at the solve's logn, two cycles after the
       request
   * - ``pass_valid``, ``pass_ready``, ``pass_cmd``, ``pass_done_valid``,
       ``pass_done``
     - out, in, out, in, in
     - ``rf_fft`` passes of the reduction
   * - ``f64_valid``, ``f64_ready``, ``f64``
     - out, in, out
     - Approximations into ``RF_PASS_LOAD_F64``
   * - ``k_valid``, ``k_ready``, ``k``
     - in, out, in
     - Rounded factors out of ``RF_PASS_STORE_K``
   * - ``trace_valid``, ``trace``
     - out
     - Checkpoint for the testbench (``rf_ntru_trace_t``): kind, depth,
       step, the base rows of the two values and their word count

A trace pulse comes once a value is complete in the memory. The controller
raises ``TRACE_FG`` for f and g of each depth every time they are formed,
``TRACE_FG_TOP`` for F and G of depth logn and ``TRACE_LIFT`` for F and G of
a depth after the lift. ``rf_ntru_babai`` raises ``TRACE_K`` and
``TRACE_STEP``. No traced value is written again within 8 cycles of its pulse.

Solver controller
~~~~~~~~~~~~~~~~~

``rf_ntru_ctrl`` runs one fixed sequence of steps for each logn. A step
issues one core command and waits for its ``done_valid``, fetches a prime or
two schedule rows, or runs a job on the row port. The steps, their order and
their fields depend only on logn and the depth, so a solve takes the same
cycles whatever its values until it ends, apart from one alignment cycle.
The sequence is:

#. Intake. Four beats of f or g form a row, which is written through the row
   port. f and g of depth 0 take one plane each at rows 0 and n/4.
#. Alignment. The descent starts on an even cycle of a toggle that runs
   from reset, which is the issue parity of ``rf_fft``, so every reduction
   of a logn starts on the same parity. This takes 1 or 2 cycles.
#. Descent steps 1 to logn (below).
#. The gcd of Rf and Rg on ``rf_ntru_gcd``. A gcd other than 1 ends the
   solve with ``RF_SOLVE_GCD``.
#. F = q v and G = q u at degree 1, and their bound check.
#. Ascent depths logn - 1 down to 0, each a lift and a reduction.
#. The range check of F and G of depth 0, and ``solve_done``.

A descent step to depth e works on the K = "f, g primes" of depth e, with
f and g of depth e - 1 (degree M, W words) as its source. For each prime j
it fetches the prime, builds the twiddle table of degree M (at least 4),
and then for f and for g runs ``NTRU_RESIDUE`` of the W source planes into a
scratch plane, ``NTRU_FWD``, ``NTRU_NORM`` into plane j of the residue block
of the value, and ``NTRU_INV`` of that plane at degree M/2. It then runs the
CRT steps 0 to K - 1 over each block in place, with two product vectors
taken in turn, and ``NTRU_CENTER`` in place at the upper "f, g bits" of depth
e. f and g of depth e are therefore the first planes of the two residue
blocks. A coefficient outside the bound ends the solve with
``RF_SOLVE_SIZE`` after the step.

The scale of every inverse transform is R^2 / m mod p for degree m, the
Montgomery form of R / m. It removes the 1/m of the transform and the R^-1
that the pairing (``NTRU_NORM`` or ``NTRU_LIFT``) leaves in each point. The
controller forms it while the twiddle table is built, from prime word 2
(R^2) by logm Montgomery products with prime word 7 (R / 2) on a
``rf_ntru_mont`` of its own, 7 cycles a product.

Rf and Rg are W planes of degree 1, word 0 of W consecutive rows. The
controller serves each word request of ``rf_ntru_gcd`` on the row port in its
cycle: a read returns bits 30 to 0 of word 0 two cycles later, which is the
unit's ``MEM_LATENCY`` of 2, and a write of u or v fills word 0 of a row and
writes 0 into the other words. u and v take the rows of Rf and Rg, because
the unit reads its inputs in its first 2W cycles and writes its results in
its last. The controller then writes zero rows for F and G of depth logn
and the two planes of -q (2^31 - 12289, then all ones), and runs
``NTRU_MSUB`` at logn 0 twice, F = 0 - (-q) v and G = 0 - (-q) u, with the
"F, G bits" of depth logn as the bound.

An ascent depth d of degree m works on the K = "lifted primes" of depth d.
It fetches schedule rows d and d + 1 and, below depth logn - 1, copies F and
G of depth d + 1 to the rows that the map gives them for depth d and runs
the descent steps 1 to d again (Memory map). The lift of F then runs, for
each prime j:

#. Prime fetch and the twiddle table of degree m. From degree 8 the table is
   built in plane j of the F block, and below it in two rows of its own.
#. ``NTRU_RESIDUE`` of F' into plane A of degree m/2 and ``NTRU_FWD`` of A
   (left out at degree 1).
#. ``NTRU_RESIDUE`` of g of depth d into plane B of degree m and
   ``NTRU_FWD`` of B.
#. ``NTRU_LIFT`` of A and B into plane j. From degree 8 the table is built
   again in B, which the lift has used up.
#. ``NTRU_INV`` of plane j at degree m.

The CRT steps and ``NTRU_CENTER`` at the lifted bits follow in place, and
the lift of G with G' and f repeats the same steps. The table is built in
the plane that the lift overwrites because the lift of depth 0 at logn 10
must fit next to f, g and the two blocks of F and G (6,144 words), which
leaves no room for a table of its own. The second build costs one
``NTRU_TWIDDLE`` a prime. A coefficient outside the lifted bits ends the
solve with ``RF_SOLVE_SIZE``. Otherwise the controller starts
``rf_ntru_babai`` with the rows of f, g, F and G and of two planes for k,
and the schedule fields of the depth, and hands it the core ports. A result
of ``RF_SOLVE_SIZE`` or ``RF_SOLVE_REDUCTION`` ends the solve with that
result. F and G of depth d are then the first "F, G words" planes of their
blocks.

After depth 0 the controller reads every row of F and G of depth 0 and takes
bits 30 to 0 of each word as a signed value. A value outside [-127, 127]
ends the solve with ``RF_SOLVE_RANGE``. Every rejection ends the solve at
the end of the step that found it, with ``solve_done`` in the next cycle.
A read streams bits 15 to 0 of each word of F and then G.

The row port carries one request a cycle, and only while the core runs no
operation (asserted). Its jobs are the intake, the gcd words, the fill of the
zero rows and -q (one row a cycle), the copy of F and G (a read every other
cycle, written three cycles later, two cycles a row), the range check (one
read a cycle) and the output stream. The controller asserts that every
schedule row that ``rf_const`` returns equals the copy of the schedule in
the memory map package, and that the word count of the gcd unit equals the
"f, g words" of depth logn.

Memory map
~~~~~~~~~~

The rows of every value are fixed per logn and depth by the constant
package ``rf_ntru_map_pkg``, which ``scripts/ntru_map.py`` generates from the
schedule of ``rfmodel.schedule``. The generator places each region at the
lowest row that is a multiple of its plane size (4 rows for the product
vectors) and overlaps no region live at the same time, places F' and G' of
each ascent depth from the top of the memory, and stops when a region does
not fit. It plans logn 9 and below within 1,024 rows, so one table serves
``MAX_LOGN`` 9 and 10. The package also holds the schedule rows (checked
against ``rf_const``) and the peak of each logn.

f and g of depth 0 stay in the memory for the whole solve, and of the other
depths only those that the current step needs. The first descent runs to
depth logn, and its f and g of depth logn - 1 stay in place through the gcd
for the lift of depth logn - 1. Every other depth d of the ascent from
logn - 2 down to 1 runs descent steps 1 to d again before its lift, with F'
and G' of the depth already moved to the top of the memory. Depth 0 uses f
and g of depth 0.

.. list-table::
   :header-rows: 1
   :widths: 26 38 36

   * - Region
     - Size
     - Live
   * - f and g of depth 0
     - n/4 rows each, at rows 0 and n/4
     - the whole solve
   * - Residue blocks of descent step e
     - "f, g primes" planes of degree n/2^e, one block for f and one for g
     - from step e until f and g of depth e are last read
   * - Twiddle table and scratch plane of step e
     - a plane of degree n/2^(e-1) each
     - the prime loop of step e
   * - Product vectors
     - two of ceil(K/4) rows
     - the CRT steps
   * - u and v
     - W rows each, on Rf and Rg
     - gcd to F = q v
   * - -q
     - 2 rows
     - F = q v and G = q u
   * - F' and G'
     - "F, G words" of depth d + 1 planes of degree m/2
     - from the copy to the lift of depth d
   * - F and G blocks of depth d
     - "lifted primes" planes of degree m each
     - from the lift to the copy of depth d - 1
   * - A and B
     - a plane of degree m/2 and a plane of degree m
     - the lift, inside the G block while F is lifted
   * - k
     - two planes of degree m
     - the reduction of depth d

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - logn
     - Peak held at once
     - Capacity
   * - 9
     - 1,024 rows (4,096 words)
     - 1,024 rows at ``MAX_LOGN`` 9, 2,048 at 10
   * - 10
     - 2,048 rows (8,192 words)
     - 2,048 rows

The peak is the largest sum of the regions live at one time, from
``python3 scripts/ntru_map.py --report``. The twiddle table is counted.

Solve cycles
~~~~~~~~~~~~

Each step of the controller has a fixed cost, and ``rf_ntru_solve_pkg``
adds them up from ``op_cycles`` and the schedule.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Step
     - Cycles
   * - Core command
     - ``op_cycles`` + 1 (issued in the cycle after the previous done)
   * - Prime fetch
     - 3
   * - Fetch of two schedule rows
     - 4
   * - Trace at the end of a descent step, of F and G of depth logn and of
       a lift
     - 1
   * - gcd
     - ``gcd_latency(W, 2)`` + 1
   * - Zero rows and -q
     - 2 W_FG + 3, W_FG the "F, G words" of depth logn
   * - Copy of F and G
     - 4 R + 3, R rows each
   * - Range check
     - 2 (n/4) + 4
   * - ``solve_done``
     - 1

``solve_cycles(logn)`` counts a solve from the cycle after the last beat of
g to ``solve_done``, without the alignment cycles and the cycles from the
start of each reduction to its done, and ``gcd_end_cycles(logn)`` counts a solve that ends at the gcd.
``rf_ntru_ctrl`` asserts both for every solve, and the cycles of every
descent step, of the gcd with F and G of depth logn, of each schedule fetch
and copy of the ascent, of each lift and of the final check. The phases below are the
controller's, from the trace pulses that end them. "Descent" runs from the
last beat of g to the trace of f and g of depth logn without the 1 or 2
alignment cycles, "gcd" to the trace of
F and G of depth logn, "first lift" to the trace of the lift of depth
logn - 1, and "final" from the done of the last reduction to
``solve_done``. "Solve" adds the reductions, whose cycles are those of
``rf_ntru_babai``.

.. list-table::
   :header-rows: 1
   :widths: 8 14 12 14 14 10 14 14

   * - logn
     - Descent
     - gcd
     - First lift
     - ``solve_cycles``
     - Final
     - Reductions and alignment
     - Solve
   * - 2
     - 1,423
     - 628
     - 2,003
     - 5,617
     - 7
     - 2,899 to 2,900
     - 8,516 to 8,517
   * - 3
     - 3,000
     - 816
     - 2,805
     - 11,895
     - 9
     - 5,937 to 5,938
     - 17,832 to 17,833
   * - 4
     - 5,861
     - 1,192
     - 5,435
     - 24,414
     - 13
     - 10,639
     - 35,053
   * - 5
     - 9,646
     - 1,756
     - 10,133
     - 46,246
     - 21
     - 20,217 to 20,218
     - 66,463 to 66,464
   * - 6
     - 20,393
     - 3,022
     - 21,129
     - 94,329
     - 37
     - 42,982
     - 137,311
   * - 7
     - 42,860
     - 6,664
     - 46,049
     - 202,795
     - 69
     - 105,234
     - 308,029
   * - 8
     - 93,967
     - 20,714
     - 105,537
     - 456,796
     - 133
     - 301,221
     - 758,017
   * - 9
     - 219,062
     - 72,212
     - 257,163
     - 1,091,530
     - 261
     - 986,604
     - 2,078,134
   * - 10
     - 565,331
     - 266,278
     - 724,769
     - 2,905,801
     - 517
     - 3,569,948
     - 6,475,749

The lift of a depth d below logn - 1 takes 4 + ``move_cycles`` +
``descent_cycles(logn, d)`` + ``lift_cycles``, counted from the done of the
reduction of depth d + 1. The descent column leaves out the 1 or 2
alignment cycles, and the column of the reductions holds them. At logn 2 to
8 these are the figures of ``rf_ntru_solve_pkg``, which
``make test-ntru-solve`` measured for every phase of every solve, and the
solve column is its measured total, which varies by the alignment cycle
between solves. Every reduction of one depth took the same cycles in every
solve of its logn. ``make test-ntru-solve-slow`` measured
logn 9 and 10 in the same way. A solve that ends at the gcd takes
``gcd_end_cycles`` and the alignment, 1,952 cycles at logn 2, 290,135 at
logn 9 and 829,440 at logn 10 without it.

A wipe runs ``NTRU_CLEAR`` and the wipe of ``rf_ntru_gcd`` side by side and
pulses ``wipe_done`` max(``op_cycles(NTRU_CLEAR)``,
``gcd_wipe_latency``) + 2 cycles after the cycle in which ``wipe`` is
sampled high, 516 cycles at ``MAX_LOGN`` 10 and 260 at 9
(``wipe_cycles``, asserted). The controller clears its schedule rows, map
rows, prime, scale and CRT registers in every idle cycle and in the wipe,
and the row-port engine clears its buffers whenever no job runs. Only the
rows of F and G of depth 0 and the flag that allows a read are kept after a
solve, until the next solve or a wipe.

A ``flush`` idles the controller, the core, ``rf_ntru_gcd`` (its kill) and
``rf_ntru_babai`` at the next edge. A command offered in the flush cycle is
not taken by the core, no command, row request, gcd start or
``solve_done`` follows the flush cycle, and the row-port engine drops its
job and the responses still in flight. The registers of the controller
that hold a value of the solve are clear from the cycle after the flush,
apart from the six data stages of its Montgomery unit, which hold prime
constants for at most 6 more cycles. The scale product in flight is dropped
at the flush, and so is one in flight at the idle step or the wipe. The lanes of the core hold operand
values for at most 8 more cycles (Stopping and wiping). The solver memory, the RAMs and last words of
``rf_ntru_gcd`` and the state of ``rf_ntru_babai`` and ``rf_fft`` are left
for the wipe.

Parts not yet built
~~~~~~~~~~~~~~~~~~~

Every unit of the job is built and instantiated. The following is still
open:

* The top-level ``KEYGEN`` tests run at logn 2 and 3 on the default build.
  The runs at logn 9 and 10 and on the corner builds have not been made.
* The phase lengths are measured only at logn 2 and 3 on a build of
  ``MAX_LOGN`` 10 with two FP pipes. The ``KG_PH_CHECK`` counts of
  ``kgen_check_cycles`` at one FP pipe and at logn 4 to 10 are taken from
  Candidate checks and are not run in the flow.
* The performance run of the job (the phase sums and the 20-seed mean of
  the ``KEYGEN`` target in Solve budget) is not built, and no ``KEYGEN``
  figure is measured.
* ``rf_kgen`` is synthesized only within the whole engine (``make synth``),
  and neither ``rf_kgen`` nor ``rf_ntru`` is laid out.
* No formal proof covers ``rf_kgen`` and its flow units
  (``rf_kgen_seed``, ``rf_kgen_feed``, ``rf_kgen_out``).

Solve budget
~~~~~~~~~~~~

The figures below are derived, not measured. They take the lane operation
counts of the schedule in doc/falcon_math.rst (printed by the model's schedule
module), the NTT and pointwise timing above for every transform of every
prime, the latency above for every residue, CRT step and centering command,
two lane operations a cycle for the other steps, and rf_fft passes of (n/4)
log2 n cycles on two pipes plus 40 cycles each. The twiddle build of each
prime is not counted. The phases are added without overlap. A failed gcd, one
in five, costs the descent and the GCD, which adds a quarter of their cycles
to the solve of a key. The schedule counts 1,484,292 lane operations at logn 9
and 4,900,189 at logn 10 besides the GCD, or 0.74 and 2.45 million cycles at
two lanes in full use. The GCD row is the measured latency of ``rf_ntru_gcd``. The row of
the reduction products is the latency of the two ``NTRU_MSUB`` commands of
every step (Multiply-subtract schedule).

The descent to depth d takes two residue commands a prime (of f_(d-1) and
g_(d-1)) and the K steps and the centering of f_d and of g_d. The lift of
depth d takes four residue commands a lifted prime (of F', G', f_d and g_d)
and the steps and the centering of F and of G. Below degree 16 these commands
leave part of the lanes idle, and they make most of the cost of the deep
depths. The lift of depth 9 at logn 10 converts F and G of degree 2 over 314
primes in 354,242 cycles and runs 1,256 residue commands of 178 and 194
cycles, 587,858 cycles in all against 52,752 for its transforms and
pointwise products.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Phase of the solve
     - logn 9
     - logn 10
     - Basis
   * - Descent to the resultants
     - 179,000
     - 486,000
     - f, g primes per depth
   * - Descent repeated before each depth of the ascent
     - 270,000
     - 690,000
     - keeps two depths in memory
   * - Extended GCD of the resultants
     - 71,000
     - 264,000
     - 306 and 603 rounds
   * - Lift of F and G, depth by depth
     - 475,000
     - 1,337,000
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
     - 62,000
     - 188,000
     - one in five
   * - NTRU solve (budget)
     - 1,983,000 (2,800,000)
     - 6,425,000 (7,000,000)
     -

The solve of a key measured 2,078,134 cycles at logn 9 and 6,475,749 at
logn 10 (``make test-ntru-solve-slow``, Solve cycles), within the budgets of
2,800,000 and 7,000,000. The controller's steps take 1,091,530 and
2,905,801 of them and the reductions the rest. A solve that ends at the gcd
measured 829,442 cycles at logn 10.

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
     - 1,983,000 (2,800,000)
     - 6,425,000 (7,000,000)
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
     - 2,382,000 with the expansion budget (4,000,000)
     - 7,286,000 (10,000,000)
     - mean over 20 fixed TRNG seeds

The sampling row does not hold as built. ``KG_PH_SAMPLE`` is held to 4,500
cycles, above the 4,000 of the budget at logn 9, because sponge 0 squeezes a
block only between permutations (Known issues).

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
