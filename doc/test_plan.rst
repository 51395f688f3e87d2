Test plan
=========

The engine is verified against its specification (doc/interface.rst,
doc/architecture.rst and doc/falcon_math.rst) with self-checking Verilator
testbenches, SymbiYosys proofs at small degrees and a mutant run. Expected
values come from the reference model in ``dv/model`` (package ``rfmodel``) or
from an independent implementation (softfloatpy, hashlib, OpenSSL, the host's
IEEE double arithmetic, or plain Python written in a generator from doc/),
never from the design. Every test uses fixed seeds, runs with assertions on,
and prints a line starting ``TEST PASSED`` only when every check has run and
passed. A missing tool, file or vector, a crash or a time-out is a failure.
Each unit target must finish in well under 90 seconds. The build of the
top-level testbench alone takes several minutes (doc/known_issues.rst).

The status column reads "passes" for a target that is part of ``make test``
and passed on the current tree, and "planned" for a test that has not been
written. A proof reads "passes" when its target proved every task at the stated
depth on the current tree.

Top-level testbench
-------------------

The top-level testbench (``dv/top/tb_rf_falcon.sv``) instantiates
``rf_falcon`` at the default build with the AXI4 memory model and the
AXI4-Lite driver of ``dv/common_tb`` and a TRNG model. The memory model applies
random latency and back-pressure on every channel, injects ``SLVERR`` or
``DECERR`` by address range, and can stop answering a channel to provoke a
timeout. The TRNG model serves words from a fixed stream and stalls at random.
Firmware steps are testbench tasks that use only the registers of
doc/interface.rst: load the constant image from ``rfmodel.consts.image``, set
``CONST_VALID``, program the rings, post descriptors and read completions.

``dv/top/gen_cases.py`` writes each test's jobs and expected results from
``rfmodel``. Every model signature with status OK is first checked by a plain
verification written in the generator apart from ``rfmodel`` (s1 + s2 h = c
mod q and the squared norm within the bound). The testbench compares every
completion entry field by field and every signature buffer byte by byte.
Completions must arrive in descriptor order per queue. A ``cycles`` field must
equal the interval at the ports for a job that never waited, and must lie
within that interval otherwise.

A bus monitor fails the test on any of the following:

* A read outside the buffers of a running job, or a write outside its output
  buffer.
* A descriptor fetched twice, or a ring entry fetched that was not posted.
* A SIGN or SIGN_DET that completes OK after reading a different number of
  message beats than its message spans, so every block is read exactly once,
  also across norm restarts.
* An output buffer written by a job that completes with a status other than
  OK, DMA_ERROR or ABORTED.
* A burst other than 16-byte INCR of at most 16 beats from an aligned address,
  a protocol error counted by the memory model (including a 4 KB crossing), or
  more than 8 bursts in flight in either direction.
* A new address, or ``m_axi_rready`` or ``m_axi_bready`` low, after a bus
  fault. An output high during reset, or ``trng_ready`` high with no SIGN
  posted.

The concurrent forms of the proof properties (``formal/<block>/*_sva.sv``) are
bound into the units of this testbench, so every top-level test also checks
them in simulation. ``make test-top`` builds the testbench once, runs the
fifteen tests and judges them against ``dv/top/known_failures.txt``, which is
empty.
``make test-top-<name>`` runs one test and counts any failure.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 12 18 58 12

   * - Unit
     - Target
     - Checks
     - Status
   * - ``rfmodel``
     - ``model-test``
     - Float add, subtract, multiply, divide, square root, halving and
       conversions against softfloatpy, with ties and subnormals. The CDT,
       FFT twiddles and scalar constants against mpmath, and the constant
       image fields. SHAKE256 of hashlib against OpenSSL for lengths 0, 1,
       135, 136, 137 and 272, and the tape stream. ``fpmath`` against a flat
       word-array reference at logn 2 to 7 and 9, bit for bit. Key generation,
       signing with an independent verification, and SIGN_DET repeating
       exactly at logn 2 to 10. The key checks, the restart limit, and the pair
       rule of 2(m + 1) records with its 64-round limit.
     - passes
   * - ``rf_fpu``
     - ``fpu_p1``, ``fpu_p2``
     - Every pipe opcode and every divider operation (DIV, SQRT, I2F,
       F2I_RNE, FLOOR, CMP_LE) against softfloatpy, bit for bit, with ties,
       subnormal operands and results, signed zeros, overflow, NaN and random
       operands. Every pipe result returns exactly 17 cycles after issue, in
       order and with its tag, under random load on the pass and leaf ports,
       and the leaf port takes priority. One and two pipes.
     - passes
   * - ``rf_fft``
     - ``test-fft`` (``test-fft-p1``, ``test-fft-p2``)
     - Every pass command against ``rfmodel.fpmath`` at one and two pipes.
       FFT, inverse FFT, split and merge at logn 2 to 10, pointwise passes,
       LDL and leaf normalization at logn 1 to 9, coefficient streams, and
       key-region and constant operands. Dependent passes back to back,
       leaf-port traffic during a logn 10 FFT, a flush in mid-pass, and a
       cycle limit on the logn 10 FFT.
     - passes
   * - ``rf_keccak``
     - ``test-keccak``
     - SHAKE256 against hashlib, cross-checked with OpenSSL, for lengths 0, 1,
       135, 136, 137 and 272 and random lengths up to 600 bytes with split
       squeezes, on all three sponges. Hash-to-point for four moduli, tape
       records across rate blocks, save and restore after a partial absorb,
       a flush in mid-absorb, and the latency of a lone final block.
     - passes
   * - ``rf_ntt``
     - ``test-ntt``
     - NTT, inverse NTT, pointwise product and difference at logn 2 to 10
       against a plain NTT in the generator, itself checked against
       ``rfmodel.ntt``. Zero check, batch inversion with its zero flag, signed
       loads, norm accumulation with saturation, and the verify step with
       valid and tampered inputs at logn 2, 4, 9 and 10. Both partitions run
       at once with the wait bound of the V partition asserted, and each ends
       with a flush in mid-transform.
     - passes
   * - ``rf_const``
     - ``test-const``
     - The model image written through the window in shuffled order and read
       back, the per-logn scalar views of the F and V sides for every logn,
       the exponent and CDT tables, and random twiddle lookups on every lane,
       answered two cycles after the request, with the lock held. A locked
       window refuses reads and writes and keeps its contents, a rewritten
       table word keeps its neighbours, and every accepted write clears
       ``CONST_VALID`` and requests the region wipe.
     - passes
   * - ``rf_sampz``
     - ``test-sampz-fp``
     - The sampler's binary64 add, subtract and multiply on 60,000 vectors
       against the host's IEEE double arithmetic.
     - passes
   * - ``rf_sampz``
     - ``test-sampz``
     - Pairs against ``rfmodel.sampler``, cross-checked with a plain SamplerZ
       written from doc/falcon_math.rst. There are 300 random pairs, centers
       at and within 3 ulps of integers and half-integers with leaves at their
       limits, a tape that reaches the 64-round limit, and an abort in
       mid-pair. Results and records consumed are equal at 1, 2 and 4 lanes
       with the tape throttled. Every trial of lane 0 takes exactly 78 cycles,
       and the mean random pair at two lanes must stay within 105 cycles.
     - passes
   * - ``rf_tree``
     - ``test-tree``
     - ffSampling against ``rfmodel`` at logn 2 to 6 with testbench models of
       ``rf_fft`` and ``rf_fpu``. The z values bit for bit and the records
       consumed at 1, 2 and 4 lanes, an abort in mid-walk at logn 4 followed
       by a clean job, and a walk that ends at the 64-round limit.
     - passes
   * - ``rf_tree`` with ``rf_sampz``, ``rf_fft``, ``rf_fpu``
     - ``test-tree-sys-p1``, ``test-tree-sys-p2``
     - The jobs of ``test-tree`` with the real ``rf_fft`` and ``rf_fpu`` at
       one and two pipes, at 1, 2 and 4 lanes.
     - passes
   * - ``rf_dma``
     - ``test-dma``
     - Three read and two write clients at once under random latency and
       back-pressure, with reads of random offset and length up to 4,000
       bytes, ``SLVERR`` and ``DECERR`` ranges on reads and writes, and 8 write
       bursts in flight. A hang on each of AR, R, AW, W and B raises the fault
       within 100 to 112 cycles of a 100-cycle timeout with its channel,
       address and client, and nothing is issued afterwards. A command in the
       first cycle after reset. Run once with a slave that holds WREADY until
       the address is accepted and once with one that holds AWREADY until
       WVALID.
     - passes
   * - ``rf_hostq``
     - ``test-hostq``
     - Register map, reset values, responses and the constant window. Random
       jobs on four queues with strict priority and wrapping rings against a
       sequencer model, with every entry and every ``cycles`` field checked.
       Aborts before and during the fetch, in the head buffer, in flight, in
       the completion cycle and outside the window, aborts swept across their
       own completion write, and a ZEROIZE with a pending abort. A descriptor
       fetch error, weighted dispatch with weights 3, 1, 2 and 1 against an
       arbitration model, a full completion ring, a completion write error,
       reset in mid-traffic and a hung descriptor read. Run with both slaves
       of ``test-dma``.
     - passes
   * - ``rf_seq``
     - ``seq_unit``
     - ``rf_seq`` with stand-ins for the F flow, DMA, sponge and NTT, at
       MAX_LOGN 9 and two slots. The wipe after reset, INVALID descriptors
       that make no access, LOAD_KEY and SIGN through the key regions, a
       MAX_LOGN key across both regions, ZEROIZE and abort during LOAD_KEY and
       SIGN, a failed key check, VERIFY operands and statuses, a VERIFY abort
       between NTT steps, a constant write that empties every region, and
       reset in mid-traffic.
     - passes
   * - ``rf_falcon``
     - ``top_smoke``
     - VERIFY of model signatures at logn 2, 3, 9 and 10, a tampered message,
       a public key coefficient equal to q, a ZEROIZE of an empty slot, three
       refused descriptors, and a reset during the logn 9 VERIFY followed by a
       clean VERIFY.
     - passes
   * - ``rf_fctx``
     - ``test-fctx``
     - The F context with ``rf_keyx``, ``rf_sign``, ``rf_keccak``,
       ``rf_ntt``, ``rf_dma`` and ``rf_const`` at logn 2 and 3. LOAD_KEY
       region rows and SIGN_DET and SIGN signatures against the model, an
       empty message, LIMIT at ``RESTART_LIMIT`` 1, a key with a wrong G,
       aborts of LOAD_KEY and SIGN_DET, and slave errors on the message read
       and the signature write, each followed by a clean job. Every F job
       must leave its sponges cleared.
     - passes

Two further targets are outside ``make test`` and have no result recorded
here. ``test-fctx-small`` runs the jobs of ``test-fctx`` on the smallest build
(one lane, one pipe, one slot, MAX_LOGN 9). ``perf-fctx`` runs them with keys of
logn 9 and 10 for cycle figures and takes minutes. The corner builds of
``rf_falcon`` (lanes 1 and 4, one pipe, slots 1 and 4, MAX_LOGN 9) are linted
but not simulated.

The unit checks below are planned.

.. list-table::
   :header-rows: 1
   :widths: 14 74 12

   * - Unit
     - Check
     - Status
   * - ``rf_fpu``
     - Divider, square root and conversions complete within 32 cycles.
     - planned
   * - ``rf_sampz``
     - A trial starts at most every 13 cycles per lane, whatever the data.
     - planned
   * - ``rf_tree``
     - ffSampling at logn 9, with centers crafted near an integer at the first
       two and the last two SamplerZ calls.
     - planned

Top-level tests
---------------

The tests below run on ``rf_falcon`` at the default build with keys of logn 2
and 3, through ``make test-top``. DR numbers refer to doc/design_review.rst.

.. list-table::
   :header-rows: 1
   :widths: 28 60 12

   * - Test
     - Checks
     - Status
   * - ``verify_good_and_tampered``
     - VERIFY at logn 2 and 3 of model signatures, of signatures with a
       changed salt or s2 bit, of a changed message, with a public key
       coefficient equal to q, with an s2 coefficient out of range, and of an
       empty message. Then VERIFY jobs of 1, 135 and 136 bytes posted together
       in one queue.
     - passes
   * - ``zeroize_then_sign_invalid``
     - LOAD_KEY, SIGN_DET and ZEROIZE on two regions, after which SIGN_DET
       and SIGN return INVALID without taking a TRNG word and a second
       ZEROIZE returns OK.
     - passes
   * - ``invalid_descriptors``
     - Unknown opcodes, logn 0, 1, 11 and 15, slot and half out of range,
       half 1 of a MAX_LOGN key, SIGN on empty regions and misaligned buffers
       return INVALID. Fields that an opcode does not use are ignored.
     - passes
   * - ``load_key_regions``
     - Keys of logn 2 and 3 in four regions, one message signed with each,
       then one region reloaded with another key and both halves of its slot
       signed again.
     - passes
   * - ``sign_det_messages``
     - DR-10. SIGN_DET in four regions of messages of 0, 1, 47, 135, 136
       and 137 bytes at random offsets, and of 200 bytes across a 4 KB
       boundary. One key in two slots gives the same signatures, and repeats
       posted together in one queue match.
     - passes
   * - ``sign_trng``
     - SIGN at logn 2 and 3 of messages of 0, 48 and 137 bytes with the TRNG
       stalling at random. Exactly 13 TRNG words are taken per SIGN, and three
       SIGN jobs and a SIGN_DET run together in one queue.
     - passes
   * - ``bad_key_invalid``
     - DR-3. LOAD_KEY of f with a zero NTT coefficient, of a wrong F, of
       swapped F and G, and of all-zero images at logn 2 and 3 returns
       INVALID, and a later SIGN or SIGN_DET on the region returns INVALID.
       A good key then loads and signs.
     - passes
   * - ``restart_limit_one``
     - DR-3. SIGN_DET of messages that the model says need 0, 1 or 2
       restarts, at ``RESTART_LIMIT`` 0, 1, 2 and 65535. LIMIT is returned
       with its restart count and nothing written.
     - passes
   * - ``two_degrees``
     - DR-1. A logn 3 SIGN_DET in flight with a logn 2 VERIFY, and
       signatures whose squared norms lie between the logn 2 and logn 3
       bounds, which return VERIFY_FAIL at logn 2 and OK at logn 3.
     - passes
   * - ``reset_mid_traffic``
     - DR-4. Reset of the engine and the memory model with SIGN, SIGN_DET,
       VERIFY and ZEROIZE jobs and bursts in flight, a register read in the
       first cycle after reset, reset values and the wipe. New jobs then find
       the regions empty, and a new key loads and signs.
     - passes
   * - ``abort_cases``
     - DR-7 and DR-11. Aborts in the head buffer, in flight and before the
       fetch complete ABORTED, or normally for a job that finished before a
       safe point. A ZEROIZE aborted twice in the head buffer and once in
       flight completes OK and wipes its key. Aborts of an empty queue and of
       a completed index are dropped, flagged and raise ``irq``, and write no
       completion.
     - passes
   * - ``const_write_wipes_keys``
     - DR-12. A window write with keys resident clears ``CONST_VALID`` and
       ``WIPE_DONE``, the window returns ``SLVERR`` with dispatch on, nothing
       is dispatched until the constants are reloaded, and a SIGN or
       SIGN_DET on an old key returns INVALID.
     - passes
   * - ``slave_error_on_signature_write``
     - ``SLVERR`` and ``DECERR`` on the signature write of a SIGN_DET at logn
       2 and 3 complete DMA_ERROR and set no ``CPL_ERROR``, and later jobs
       complete OK.
     - passes
   * - ``full_completion_ring``
     - DR-9. The completion ring filled to 255 entries. Jobs behind it write no
       entry for 40,000 cycles, then complete once the ring is released and
       report at least that wait in ``cycles``.
     - passes
   * - ``bus_timeout``
     - DR-4. A stall on AR and R of a key read and on AW, W and B of a
       signature write and of a completion write. The fault is raised within
       the window after ``DMA_TIMEOUT`` with its channel, queue, index and
       address, ``STATUS.FAULT`` stays set, and no descriptor is fetched and
       no completion written afterwards.
     - passes

The top-level tests below are planned.

.. list-table::
   :header-rows: 1
   :widths: 28 60 12

   * - Test
     - Checks
     - Status
   * - ``reg_access``
     - Reset value of every register, writes to read-only fields ignored,
       ``SLVERR`` on unmapped offsets, W1C and W1S behaviour, ``irq`` against
       ``IRQ_STATUS & IRQ_ENABLE``. The register map is checked today by
       ``test-hostq``.
     - planned
   * - ``sign_det_every_logn``
     - LOAD_KEY, SIGN_DET and VERIFY at every logn from 2 to 10, signatures
       equal to the model bit for bit.
     - planned
   * - ``sign_det_builds``
     - One set of SIGN_DET jobs at one, two and four lanes, one and two pipes,
       and in every slot and half, all equal to the model.
     - planned
   * - ``message_alignment``
     - Every message offset from 0 to 15.
     - planned
   * - ``verify_bound_between_degrees``
     - DR-1. Keys of logn 2 and 10 resident, and a logn 9 VERIFY of a
       signature whose squared norm lies between the logn 9 and logn 10
       bounds returns VERIFY_FAIL.
     - planned
   * - ``tape_flush_between_jobs``
     - DR-2. SIGN then SIGN_DET of one message at one, two and four lanes,
       all equal to the model's SIGN_DET.
     - planned
   * - ``load_key_bad_keys``
     - DR-3. LOAD_KEY of a key with a leaf outside [sigma_min, sigma_max]
       returns INVALID.
     - planned
   * - ``zeroize_during_load_key``
     - DR-6. ZEROIZE of a region while a LOAD_KEY expands it, and a ZEROIZE
       of another region completing while a LOAD_KEY pre-wipes its own.
     - planned
   * - ``zeroize_mid_sampling``
     - DR-6. ZEROIZE of the region of a SIGN in mid-ffSampling. The SIGN
       completes ABORTED before the ZEROIZE completes OK.
     - planned
   * - ``zeroize_max_logn_key``
     - DR-6. ZEROIZE of a MAX_LOGN key, then SIGN on either half returns
       INVALID, and ZEROIZE or SIGN naming half 1 returns INVALID.
     - planned
   * - ``abort_mid_sampling``
     - Abort of a SIGN in mid-ffSampling completes ABORTED, and a following
       SIGN_DET equals the model.
     - planned
   * - ``verify_during_f_ntt``
     - DR-8. VERIFY at logn 9 and 10 started during a logn 10
       verify-after-sign and during a logn 10 LOAD_KEY, each within its cycle
       target.
     - planned
   * - ``cycle_count_queued``
     - DR-9. VERIFY jobs waiting in two queues, each ``cycles`` field equal
       to the testbench's own count less the head-buffer wait.
     - planned
   * - ``sign_crafted_centers``
     - Keys and messages chosen with the model at logn 2 and 3 so that each of
       the first two and the last two SamplerZ calls has a center within a few
       ulps of an integer. SIGN_DET equals the model at every lane and pipe
       count.
     - planned
   * - ``restart_during_verify``
     - A SIGN whose message needs a norm restart, while a VERIFY from another
       queue is in flight. Both equal the model.
     - planned
   * - ``load_key_queued_sign``
     - LOAD_KEY into a slot that a SIGN in another queue names, in both
       orders. The SIGN uses the key present at its dispatch.
     - planned
   * - ``fetch_and_completion_errors``
     - A descriptor fetch error completes DMA_ERROR with a zero tag, and a
       completion write error sets ``CPL_ERROR`` and stops the ring. Both are
       checked today by ``test-hostq``.
     - planned
   * - ``weighted_dispatch``
     - Dispatch order under weighted round robin with unequal weights, checked
       today by ``test-hostq``.
     - planned
   * - ``random_traffic``
     - A random mix of every opcode over four queues with back-pressure and
       latency on every channel, all against the model.
     - planned
   * - ``perf_sign``, ``perf_verify``, ``perf_load_key``
     - Mean SIGN cycles over 1,000 fixed-seed 48-byte messages at logn 9 and
       10 with two lanes, VERIFY and LOAD_KEY cycles, and the mean cycles per
       sampler pair, each against its target. The full SIGN measurement
       exceeds the CI budget, so CI will run its first 16 messages.
     - planned

Cover points
------------

Line and branch coverage must reach 90 % and every point below must be hit. No
coverage target exists yet, so nothing has been measured. The table names the
tests that reach each point by construction.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Point
     - Reached by
   * - Every status code for every opcode that can return it
     - In part. No test reaches VERIFY_FAIL of a SIGN or LIMIT of a SIGN with
       TRNG input.
   * - Every row of the abort table in doc/interface.rst, and a dropped abort
     - ``test-hostq``, and ``abort_cases`` for every row but the formed
       entry.
   * - Ring wrap-around on every queue and on the completion ring, and a full
       completion ring
     - ``test-hostq`` and ``full_completion_ring``.
   * - Each bus fault channel (AR, R, AW, W, B)
     - ``bus_timeout`` and ``test-dma``.
   * - Pairs that end in round 0, in round 1 and in round 2 or later,
       read-ahead records carried to the next pair, and a pair at the
       64-round limit
     - ``test-sampz`` reaches the limit. The other points are not counted.
   * - A SIGN with one restart or more
     - ``restart_limit_one`` and ``sign_trng``.
   * - A ZEROIZE that cuts the F job during expansion, during sampling and
       during the signature write
     - ``seq_unit`` with a stand-in F flow. Not reached at the top level.
   * - A VERIFY that waits for the F job on ``rf_ntt``
     - ``test-ntt``. Not reached at the top level.
   * - A DMA burst split at a 4 KB boundary, and every message offset 0 to 15
     - ``test-dma`` and ``sign_det_messages`` split bursts. Message offsets
       are random, so not every offset is certain to occur.
   * - ``SLVERR`` on a constant-window access, and a window write with keys
       resident
     - ``const_write_wipes_keys``, ``test-const`` and ``test-hostq``.
   * - Weighted dispatch with every weight at 1 and with unequal weights
     - ``test-hostq`` with unequal weights. Every weight at 1 is not reached.

Formal properties
-----------------

The proofs run SymbiYosys through ``make formal``, which is part of
``make ci``. Each harness in ``formal/<block>/`` states its properties as
immediate assertions and constrains the inputs with assumptions, and the same
properties are bound as concurrent assertions into the top-level testbench.
Every task except F6 is a bounded model check. The depths of F1 and F3 are still
below the planned ones (40 cycles for F1, 160 at logn 2 and 400 at logn 3 for
F3). ``make formal-cover`` runs the longer reachability tasks outside
``make ci``.

.. list-table::
   :header-rows: 1
   :widths: 6 14 42 24 14

   * - ID
     - Block
     - Property
     - Target and depth
     - Status
   * - F1
     - ``rf_hostq``
     - Completion entries leave in descriptor order per queue, no job or
       completion names an index that has already been written, and a queue
       has at most one job in flight. The proof limits host writes to ``CTRL``,
       ``ABORT`` and queues 0 and 1.
     - ``formal-hostq``, 28 cycles
     - passes
   * - F2
     - ``rf_seq``, ``rf_key_regions``
     - Only the F job that owns a region reaches its port, never while the
       region is wiped. A ZEROIZE never shares a region with the F job, and a
       ZEROIZE of an F region takes it over in the next cycle.
     - ``formal-seq``, 32 cycles at logn 2 and 3
     - passes
   * - F3
     - ``rf_tree``
     - The stack stays within logn + 1 frames, and a walk completes within its
       bound when the passes and the leaf engine answer in time.
     - ``formal-tree``, 40 cycles at logn 2 (bound 24), 100 at logn 3 (bound
       80), and the stack alone at logn 4 to 40 cycles
     - passes
   * - F4
     - ``rf_dma``
     - AXI4 master rules: address and data held stable until ready, bursts of
       16-byte INCR beats, at most 16 beats, no 4 KB crossing, at most 8
       bursts outstanding, ``m_axi_rready`` and ``m_axi_bready`` high. The
       AXI4-Lite slave of ``rf_hostq`` is not included.
     - ``formal-dma``, 24 cycles
     - passes
   * - F5
     - ``rf_sampz``
     - Each trial returns its result exactly the fixed latency after its
       start, with its own call. The lane datapath is cut.
     - ``formal-sampz``, 100 cycles
     - passes
   * - F6
     - ``rf_fifo``, ``rf_skid``
     - Count, ready and valid match the entries held, and entries leave in
       order with their data. Unbounded proofs, the FIFO at depths 3 and 4.
     - ``formal-fifo``
     - passes

Mutants
-------

``make mutants`` applies one-line faults from ``dv/mutants/mutants.tsv`` to
copies of the tree and runs each against the test named for it, as part of
``make ci``. ``scripts/mutants.py`` draws the lines per unit, half in control
logic, and picks each fault from a fixed list of operators. The table holds the
old text, the new text and the catching test of every row. A row leaves it only
if the mutant does not build or its line is gone, and later draws only add
rows. A surviving mutant gets a new test or is shown equivalent, and at most
two are waived, each with a reason.

The table holds 30 rows (M01 to M31 without M20) over the units ``rf_fpu``,
``rf_keccak``, ``rf_ntt``, ``rf_const``, ``rf_fft``, ``rf_hostq``,
``rf_dma``, ``rf_sampz``, ``rf_tree``, ``rf_seq``, ``rf_keyx`` and
``rf_sign``, 15 in control logic and 15 in datapath. On the current tree 29
mutants are killed. M31 in ``rf_sampz`` survives and is waived as equivalent,
with the argument given in its row.
