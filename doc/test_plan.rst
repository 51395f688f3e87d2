Test plan
=========

The engine is verified against its specification (doc/interface.rst,
doc/architecture.rst and doc/falcon_math.rst) with self-checking Verilator
testbenches, SymbiYosys proofs at small degrees and a mutant run. Expected
values come from the reference model in ``dv/model`` (package ``rfmodel``) or
from an independent implementation (softfloatpy, hashlib, OpenSSL), never from
the design. Every test uses fixed seeds, runs with assertions on, and prints a
line starting ``TEST PASSED`` only when every check has run and passed. A
missing tool, file or vector, a crash or a time-out is a failure.

The status column reads "exists" once a test has landed and passes in
``make test``, and "planned" before that. At this revision no test of this plan
has landed.

Testbench
---------

The top-level testbench (``dv/top``) instantiates ``rf_falcon`` with the AXI4
memory model and the AXI4-Lite driver of ``dv/common_tb`` and a TRNG model. The
memory model applies random latency and back-pressure on every channel, injects
``SLVERR`` or ``DECERR`` by address range, and can stop answering a channel to
provoke a timeout. The TRNG model serves words from a seeded stream and stalls
at random. Firmware steps are written as testbench tasks that use only the
registers of doc/interface.rst: load the constant image from
``rfmodel.consts.image``, set ``CONST_VALID``, program the rings, post
descriptors and read completions.

Every completion entry is compared field by field with the model, and every
output buffer byte by byte. A ``cycles`` field is compared with the interval the
testbench measures at the ports, as defined in doc/interface.rst. A signature
with status ``OK`` is also checked independently: s1 + s2 h = c mod q and the
squared norm is within the bound.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 12 22 54 12

   * - Unit
     - Test
     - Checks
     - Status
   * - ``rfmodel``
     - ``model-test``
     - Model signatures pass the independent check at logn 2 to 10, SHAKE256
       equals OpenSSL for lengths 0, 1, 135, 136, 137 and 272, float operations
       equal softfloatpy, twiddles and tables equal mpmath, SIGN_DET repeats
       exactly, a pair consumes 2(m + 1) records.
     - planned
   * - ``rf_fpu``
     - ``fpu_ops``
     - Every opcode against softfloatpy, including ties, subnormal inputs and
       results, signed zeros, overflow and cancellation. Latency of exactly 17
       cycles and in-order results at one and two pipes. Divider, square root
       and conversions against softfloatpy within 32 cycles.
     - planned
   * - ``rf_fft``
     - ``fft_passes``
     - Every pass command against ``rfmodel.fpmath`` at logn 2 to 10 and one
       and two pipes, no bank conflict (assertion), leaf-engine priority on the
       issue port, overlap of independent passes.
     - planned
   * - ``rf_keccak``
     - ``keccak_shake``
     - SHAKE256 against hashlib for lengths 0, 1, 135, 136, 137 and 272 and
       random lengths, hash-to-point and tape records against the model, state
       save and restore, sponges running together.
     - planned
   * - ``rf_ntt``
     - ``ntt_ops``
     - NTT, inverse NTT, pointwise product and difference, batch inversion with
       the zero flag, the verify check at the bound and one above it, norm
       saturation, independence of the two partitions, V-first grant.
     - planned
   * - ``rf_const``
     - ``const_store``
     - Model image written and read back, twiddle lanes at their fixed latency,
       ``SLVERR`` while locked, ``CONST_VALID`` cleared and the region wipe
       requested by every accepted write.
     - planned
   * - ``rf_sampz``
     - ``sampz_pairs``
     - Trials and pairs against ``rfmodel.sampler`` for random centers and for
       centers at and within 4 ulps of an integer, positive and negative.
       Records consumed per pair, read-ahead kept for the next pair, the
       64-round limit, equal results at one, two and four lanes.
     - planned
   * - ``rf_sampz``
     - ``sampz_trial_latency``
     - Fixed trial latency of at most 80 cycles and a trial start at most every
       13 cycles per lane, whatever the data.
     - planned
   * - ``rf_tree``
     - ``tree_walk``
     - ffSampling against the model at logn 2 to 6 and 9, with centers crafted
       near an integer at the first two and the last two SamplerZ calls, stack
       depth within logn + 1, flush on abort.
     - planned
   * - ``rf_dma``
     - ``dma_traffic``
     - All read and write clients at once under random latency and
       back-pressure, unaligned message reads of random offset and length,
       bursts within 16 beats and 4 KB, slave errors on a read and on a write,
       a timeout on a read and on a write.
     - planned
   * - ``rf_hostq``
     - ``hostq_rings``
     - Ring wrap-around, doorbell during a fetch, strict and weighted
       dispatch, a full completion ring, aborts in every state of the abort
       table and outside the window, a ZEROIZE with a pending abort, a
       descriptor fetch error, a completion write error, every cycle count.
     - planned
   * - ``rf_seq``
     - ``seq_smoke``
     - Through ``rf_falcon``: VERIFY of a model signature (OK) and of a
       tampered one (VERIFY_FAIL), ZEROIZE of an empty slot, an INVALID
       descriptor, reset in mid-traffic and an access in the first cycle
       after reset. Region ownership by assertion.
     - planned

Top-level tests
---------------

The tests below run on ``rf_falcon``. Unless a build is named they use the
default build. Each test except the performance runs finishes in well under 90
seconds. The full 1,000-message SIGN measurement exceeds the CI budget. CI
runs its first 16 messages and the full run is made before a release. DR
numbers refer to doc/design_review.rst.

.. list-table::
   :header-rows: 1
   :widths: 28 60 12

   * - Test
     - Checks
     - Status
   * - ``reg_access``
     - Reset value of every register, writes to read-only fields ignored,
       ``SLVERR`` on unmapped offsets, W1C and W1S behaviour, ``irq`` against
       ``IRQ_STATUS & IRQ_ENABLE``, constant-window lock.
     - planned
   * - ``end_to_end_logn2``
     - LOAD_KEY, SIGN, SIGN_DET and VERIFY at logn 2 through the rings and the
       DMA, every field compared with the model.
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
     - Message offsets 0 to 15, lengths 0, 1, 135, 136 and 137, and a message
       that crosses a 4 KB boundary.
     - planned
   * - ``verify_bound_between_degrees``
     - DR-1. Keys of logn 2 and 10 resident, SIGN and VERIFY of different logn
       in flight together, and a logn 9 VERIFY of a signature whose squared
       norm lies between the logn 9 and logn 10 bounds returns VERIFY_FAIL.
     - planned
   * - ``tape_flush_between_jobs``
     - DR-2. SIGN then SIGN_DET of one message at one, two and four lanes, and
       an aborted SIGN then SIGN_DET, all equal to the model's SIGN_DET.
     - planned
   * - ``load_key_bad_keys``
     - DR-3. LOAD_KEY of f with a zero NTT coefficient, of an all-zero image,
       of a wrong F and G, and of a key with a leaf outside [sigma_min,
       sigma_max] returns INVALID, and a later SIGN on the region returns
       INVALID.
     - planned
   * - ``sign_restart_limit``
     - DR-3. ``RESTART_LIMIT`` of 1 with a message that the model says needs a
       restart returns LIMIT with nothing released.
     - planned
   * - ``bus_timeout_read``, ``bus_timeout_write``
     - DR-4. A slave that stops answering a read, and one that stops after a
       write address, raise the fault with the right channel, queue, index and
       address within the stated window, and dispatch stops.
     - planned
   * - ``reset_mid_traffic``
     - DR-4. Reset of the engine together with the memory model while jobs of
       every context run, then an AXI4-Lite access in the first cycle after
       reset, reset values, wipe done, and a clean run of new jobs.
     - planned
   * - ``zeroize_during_load_key``
     - DR-6. ZEROIZE of a region while a LOAD_KEY expands it, and while a
       LOAD_KEY pre-wipes one region a ZEROIZE of another region completes
       in parallel.
     - planned
   * - ``zeroize_mid_sampling``
     - DR-6. ZEROIZE of the region of a SIGN in mid-ffSampling. The SIGN
       completes ABORTED before the ZEROIZE completes OK, and a later SIGN on
       the region returns INVALID.
     - planned
   * - ``zeroize_max_logn_key``
     - DR-6. ZEROIZE of a MAX_LOGN key, then SIGN on either half returns
       INVALID, and ZEROIZE or SIGN naming half 1 of a MAX_LOGN key returns
       INVALID.
     - planned
   * - ``abort_windows``
     - DR-7. Aborts during the fetch, in the head buffer, in flight, in the
       completion cycle and outside the window, each with its outcome from
       the abort table.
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
     - DR-9. VERIFY jobs in two queues and a full completion ring. Each
       ``cycles`` field against the testbench's own measurement.
     - planned
   * - ``sign_det_single_read``
     - DR-10. Each byte of a SIGN_DET message is read once on the master, and
       the signature equals the model.
     - planned
   * - ``zeroize_ignores_abort``
     - DR-11. A ZEROIZE aborted before dispatch and in flight completes as if
       not aborted, its key is wiped, and the abort is not flagged as dropped.
     - planned
   * - ``const_write_wipes_keys``
     - DR-12. A window write with keys resident clears ``CONST_VALID`` and
       ``WIPE_DONE``, nothing is dispatched until both are set again, and a
       SIGN on an old key returns INVALID.
     - planned
   * - ``sign_crafted_centers``
     - Keys and messages chosen with the model at logn 2 and 3 so that each of
       the four sensitive SamplerZ calls (the first two and the last two) has a
       center within a few ulps of an integer. SIGN_DET equals the model at
       every lane and pipe count.
     - planned
   * - ``restart_during_verify``
     - A SIGN whose message needs a norm restart, while a VERIFY from another
       queue is in flight. Both equal the model.
     - planned
   * - ``load_key_queued_sign``
     - LOAD_KEY into a slot that a SIGN in another queue names, in both
       orders. The SIGN uses the key present at its dispatch.
     - planned
   * - ``sig_write_slverr``
     - A slave error on the signature write completes DMA_ERROR, and no entry
       reports OK for it.
     - planned
   * - ``fetch_and_completion_errors``
     - A descriptor fetch error completes DMA_ERROR with a zero tag. A
       completion write error sets ``CPL_ERROR`` and stops the ring.
     - planned
   * - ``weighted_dispatch``
     - Dispatch order under weighted round robin with unequal weights.
     - planned
   * - ``random_traffic``
     - A random mix of every opcode over four queues with back-pressure and
       latency on every channel, all against the model.
     - planned
   * - ``perf_sign``, ``perf_verify``, ``perf_load_key``
     - Mean SIGN cycles over 1,000 fixed-seed 48-byte messages at logn 9 and
       10 with two lanes, VERIFY and LOAD_KEY cycles, and the mean cycles per
       sampler pair, each against its target.
     - planned

Cover points
------------

Coverage must reach 90 % of lines and branches and hit every point below.

* Every status code for every opcode that can return it.
* Every row of the abort table in doc/interface.rst, and a dropped abort.
* Ring wrap-around on every queue and on the completion ring, and a full
  completion ring.
* Each bus fault channel (AR, R, AW, W, B).
* Pairs that end in round 0, in round 1 and in round 2 or later, read-ahead
  records carried to the next pair, and a pair at the 64-round limit.
* A SIGN with one restart or more.
* A ZEROIZE that cuts the F job during expansion, during sampling and during
  the signature write.
* A VERIFY that waits for the F job on ``rf_ntt``.
* A DMA burst split at a 4 KB boundary, and every message offset 0 to 15.
* ``SLVERR`` on a constant-window access, and a window write with keys resident.
* Weighted dispatch with every weight at 1 and with unequal weights.

Formal properties
-----------------

The proofs run SymbiYosys at logn 2 and 3. Every property is written as an
immediate assertion or a clocked assertion of one expression, and each is also
a concurrent assertion in simulation. The depths below are the bounds each
proof must reach.

.. list-table::
   :header-rows: 1
   :widths: 6 16 54 12 12

   * - ID
     - Block
     - Property
     - Depth
     - Status
   * - F1
     - ``rf_hostq``
     - Completions return in descriptor order per queue, none lost or
       duplicated, with aborts.
     - 40 cycles
     - planned
   * - F2
     - ``rf_seq``, ``rf_key_regions``
     - Only the owner reaches a region port, and no job reads a region that is
       being expanded or wiped.
     - 32 cycles
     - planned
   * - F3
     - ``rf_tree``
     - The stack stays within logn + 1 frames, and a walk completes within its
       bound when the samplers and passes answer.
     - 160 cycles at logn 2, 400 at logn 3
     - planned
   * - F4
     - ``rf_dma``, ``rf_hostq``
     - AXI4 and AXI4-Lite handshake rules: valid held and payload stable until
       ready, burst length and 4 KB rule, outstanding bursts within 8.
     - 24 cycles
     - planned
   * - F5
     - ``rf_sampz``
     - Each trial has the same fixed latency.
     - 100 cycles
     - planned

Mutants
-------

``make mutants`` applies 30 one-line faults to copies of the RTL and runs each
against the test named for it. ``scripts/mutants.py`` draws the lines once across
the units, half of them in control logic, and picks each fault from a fixed
list of operators. The table in ``dv/mutants/mutants.tsv`` holds the old text,
the new text and the catching test, and is committed before any run. A row
leaves it only if the mutant does not build or its line is gone, and later
draws only add rows. A surviving mutant gets a new test or is shown equivalent
with eqy or mcy, and at most two are waived, each with a reason. A unit's
mutants join CI when its own tests first pass. No mutant has been run at this
revision.
