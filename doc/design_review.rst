Design review
=============

The architecture was reviewed against the requirements before design work
started, by working concrete cases through it and recomputing its budgets, and
again after each later change of the architecture. Each row is a case that the
plan got wrong, its fix, now in Architecture and Interface, and the tests or
runs that cover it with their result on the current tree. The tests of
``make test`` and the proofs of ``make formal`` pass in ``make ci`` on the
current tree. A result of a longer run is given with the RTL it was made on.

.. list-table::
   :header-rows: 1
   :widths: 6 28 8 32 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Keys of logn 2 and 10 are resident, and a SIGN with the logn 10 key runs
       while a logn 9 VERIFY is in flight. With one set of scalars for every
       logn, the VERIFY accepts norms up to the logn 10 bound and the logn 2
       key is normalized with the logn 10 sigma.
     - High
     - The constant store keeps one row per logn (1/sigma, sigma_min, squared
       bound, 1/n mod q) beside the shared items, and each job selects the row
       of its own logn.
     - ``two_degrees`` (``make test``) passes at logn 2 and 3. A
       logn 3 SIGN_DET runs while a logn 2 VERIFY is in flight, and signatures
       whose squared norms lie between the two bounds return VERIFY_FAIL at
       logn 2 and OK at logn 3. ``verify_bound_between_degrees`` (``make
       test-full``, alone ``make test-top-verify_bound_between_degrees``) runs
       the case as stated, with three logn 9 VERIFY jobs inside a logn 10
       SIGN while a logn 2 key is resident. It passed alone on the RTL before
       the NTT memory request registers and has not run on the current tree.
       ``test-const`` reads the rows of two logn at once on the F and V sides
       and passes.
   * - DR-2
     - A SIGN at four lanes ends with speculative tape records still buffered,
       and the next SIGN_DET consumes them. Its signature then depends on the
       lane count and on the previous job.
     - High
     - The tape buffer, read-ahead records, leaf registers and walker stack are
       flushed at the start and end of every job, on abort and on reset.
       Read-ahead records carry only between pairs of one job.
     - ``test-sampz``, ``test-tree``, ``test-tree-sys-p1`` and
       ``test-tree-sys-p2`` give equal results and equal record use at 1, 2
       and 4 lanes, and a flush in mid-pair or mid-walk leaves nothing for the
       next job. ``test-fctx`` checks a SIGN_DET after an aborted SIGN_DET
       against the model and checks that every F job leaves its sponges
       cleared. Top-level tests ``sign_trng`` and ``abort_cases`` (``make
       test``) run a SIGN_DET after SIGN jobs and after an aborted
       SIGN_DET. ``tape_flush_between_jobs`` (``make test``) runs at logn
       2 and 3 a SIGN and then a SIGN_DET of the same message on the same
       key, posted together in one queue, and a SIGN aborted halfway through
       its ffSampling with a SIGN_DET behind it. Every SIGN_DET must return
       the model's signature, the aborted SIGN ABORTED, and every SIGN takes
       13 TRNG words. All of these pass in ``make test``.
       ``make test-slow`` runs ``tape_flush_between_jobs`` on the three corner
       builds and compares its SIGN_DET signatures over the four builds. In
       the ``make coverage`` run on the current RTL, which includes ``make
       test-slow``, it passed on every build and its signatures were
       identical.
   * - DR-3
     - A LOAD_KEY of f with a zero NTT coefficient, of an all-zero image, or of
       a wrong F and G completes OK. A SIGN on that key restarts forever or
       never accepts a trial, and the bounded-completion proof is false.
     - High
     - LOAD_KEY checks that f is invertible mod q, that fG - gF is zero mod q
       and that every normalized leaf is finite and inside [sigma_min,
       sigma_max], and returns INVALID with the region wiped otherwise. A SIGN
       ends with LIMIT at the restart limit or at 64 rounds in one pair. A
       failed verify-after-sign returns VERIFY_FAIL and releases nothing.
     - ``bad_key_invalid``, ``leaf_out_of_range`` and
       ``restart_limit_one`` (``make test``). The first loads f with a
       zero NTT coefficient, a wrong F, swapped F and G, and all-zero images at
       logn 2 and 3. Each returns INVALID, and a later SIGN or SIGN_DET on the
       region returns INVALID. ``leaf_out_of_range`` loads at logn 2 and 3 two
       keys that pass the inverse and NTRU checks in the model and fail only
       on their leaves. Every normalized leaf of the key scaled by 2 fails
       ``mul(leaf, sigma_min) <= 1.0``, and of f = 1, g = 0, F = 0, G = q half
       the leaves fail that test and half fail ``mul(leaf, sigma_max) >=
       1.0``. Each LOAD_KEY returns INVALID, a SIGN_DET on the region then
       returns INVALID, and a good key loads and signs as the model does. That
       test does not check the wipe of the region, and no test loads a key
       with a leaf that is not finite or not positive (Known issues).
       ``restart_limit_one``
       returns LIMIT at ``RESTART_LIMIT`` 0, 1 and 2 and writes no signature.
       ``test-fctx`` repeats a wrong-G key and the LIMIT case, ``test-sampz``
       reaches the 64-round limit and ``test-tree`` ends a walk there. At the
       top level, fault injection in ``fault_verify_fail`` and
       ``fault_sampler_limit`` (``make test``) reaches a failed
       verify-after-sign of SIGN and SIGN_DET and a pair at the 64-round
       limit. Each returns VERIFY_FAIL or LIMIT with the model's restart
       count, the signature buffer meets the checks of Test plan, section
       Fault injection and combined events, and the engine then signs as the
       model does. All of these pass in ``make test``. Formal property F3
       (bounded walk in ``rf_tree``) passes in ``make formal-tree``.
   * - DR-4
     - A slave stops answering a signature write after its address. AXI still
       owes the remaining beats, so the completion write behind them never
       issues and the F context and any ZEROIZE behind it hang. A reset of the
       engine alone in mid-burst leaves the interconnect waiting for beats.
     - High
     - A timeout is a sticky bus fault. The engine stops dispatch, records
       channel, queue and index, raises the interrupt, wipes its internal
       memories and sponges without the master and waits for reset. ``rst_n``
       must be asserted with the reset of the connected AXI port, and firmware
       quiesces before a planned reset. Slave errors stay per job.
     - ``bus_timeout`` and ``reset_mid_traffic`` (``make test``).
       ``bus_timeout`` stalls AR and R of a key read and AW, W and
       B of a signature write and of a completion write, and checks the fault
       time, the ``FAULT`` record, that dispatch stops and that no new address
       is issued. ``reset_mid_traffic`` resets the engine and the memory model
       with bursts in flight. ``test-dma`` and ``test-hostq`` check the
       timeout at unit level, and ``top_smoke`` resets during a logn 9 VERIFY.
       ``bus_fault_sign`` and ``bus_fault_verify`` (``make test``) time out
       each channel in mid-SIGN and mid-VERIFY and check through the wipe probe
       that every store of both contexts holds zero after the stated bound.
       All of these pass.
   * - DR-5
     - A pair waits 2.25 rounds on average at an acceptance of about 0.58 per
       trial. A 78-cycle trial without speculation gives about 183 cycles per
       pair, which puts a logn 9 SIGN at or above its 150,000-cycle target.
     - High
     - Speculative trial issue, a binary64 adder and multiplier per lane, a
       trial latency of at most 80 cycles and a trial start at most every 13
       cycles per lane, for about 105 cycles per pair.
     - ``test-sampz`` (``make test``) times every trial of lane 0 at exactly
       78 cycles and fails if the mean random pair at two lanes exceeds 105
       cycles. It passes with a mean of 101.3 cycles. The start interval of
       13 cycles is not checked (Known issues). ``make perf`` measures SIGN
       over 1,000 fixed-seed messages at logn 9 and 10 and met both targets
       on the RTL before the NTT memory request registers (README, Measured
       results). Formal property F5 (fixed trial latency) passes in ``make
       formal-sampz``, unbounded by k-induction at depth 4.
   * - DR-6
     - A ZEROIZE of a region that a LOAD_KEY is expanding waits for the aborted
       LOAD_KEY, whose abort needs the one zeroizer the ZEROIZE holds. A
       ZEROIZE naming half 0 of a MAX_LOGN key wipes one region and leaves the
       other valid.
     - Medium
     - One wipe sequencer per region, started by the region's owner. A ZEROIZE
       of a region in use takes ownership, and the aborted F job skips its own
       wipe. A ZEROIZE wipes every region of the key. Half 1 of a MAX_LOGN key
       is INVALID.
     - ``seq_unit``, with stand-ins for the F flow, zeroizes a
       region during LOAD_KEY expansion, during the LOAD_KEY pre-wipe and
       under a running SIGN of a MAX_LOGN key. The F job completes ABORTED
       before the ZEROIZE completes OK, both regions of the MAX_LOGN key are
       wiped, and a ZEROIZE naming half 1 of it returns INVALID. At the top
       level ``zeroize_mid_sampling`` (``make test``, logn 2 and 3) cuts a running SIGN_DET off, checks
       the order of the two entries and that a SIGN_DET queued behind returns
       INVALID, and ``max_logn_half_one`` runs a SIGN and a ZEROIZE naming
       half 1 of a MAX_LOGN key. ``zeroize_during_load_key`` (``make
       test``) dispatches a ZEROIZE of the region of a logn 2 and a logn 3
       LOAD_KEY in its first wipe and at 20, 50 and 80 % of its expansion,
       and of half 0 of a logn 10 LOAD_KEY in its first wipe. Every LOAD_KEY
       must complete ABORTED within the stop bounds, with every F store zero
       at its entry and that entry written before the OK entry of the
       ZEROIZE, and a SIGN_DET and a SIGN on the region must then return
       INVALID. After the logn 10 cut, half 1, which held a logn 2 key, must
       be empty too. A ZEROIZE of another region dispatched in the first
       wipe of a LOAD_KEY must complete OK beside it. These pass in ``make
       test``, and ``max_logn_half_one`` passed on the two MAX_LOGN 9 builds
       in the ``make test-slow`` of the ``make coverage`` run on the current
       RTL. ``zeroize_max_logn_key`` (``make test-full``) loads a logn 10
       key, and a ZEROIZE naming half 0 must take both regions, so that a
       ZEROIZE naming half 1 returns OK instead of INVALID. It passed alone
       on the RTL before the NTT memory request registers. The logn 9 form
       of ``zeroize_mid_sampling`` and ``max_logn_half_one`` at the default
       build run in ``make test-full`` and have not run on the current tree.
       Formal property F2 (region exclusion) passes in ``make formal-seq``,
       bounded at 32 cycles (Known issues).
   * - DR-7
     - An abort that names only a ring index arrives while its descriptor is
       being fetched and matches nothing, or arrives in the cycle its job
       completes OK and, once stored, hits an unrelated descriptor 64 entries
       later.
     - Medium
     - A pending-abort mask per queue over the indices between HEAD and TAIL.
       Aborts outside it are dropped and flagged, a bit clears when its
       completion entry is written, and a formed completion is never changed.
     - ``abort_cases`` (``make test``) aborts a
       descriptor before its fetch, in the head buffer, in flight, and outside
       the window (an empty queue and a completed index). ``test-hostq`` adds
       an abort during the fetch, one in the completion cycle, and 48 aborts
       swept across their own completion write, none of which changes a
       formed entry. Both pass. Formal property F1 (ordered, exactly-once
       completions) passes in ``make formal-hostq``, bounded at 28 cycles
       (Known issues).
   * - DR-8
     - A logn 9 VERIFY arrives as a logn 10 SIGN starts its verify-after-sign
       (about 7,600 cycles of NTT work) or during the inversion of a logn 10
       LOAD_KEY by exponentiation (about 18,000), and misses its 9,000-cycle
       target.
     - Medium
     - ``rf_ntt`` is granted per NTT stage or pointwise pass with the V job
       first, and LOAD_KEY inverts by Montgomery's batch trick with one
       exponentiation.
     - ``test-ntt`` (``make test``) runs logn 10 work on the F partition beside
       VERIFY checks at logn 9 and 10 on the V partition, with the wait bound
       of the V job asserted inside ``rf_ntt``, and checks the batch inversion
       and its zero flag, and passes. ``verify_during_f_jobs`` (``make
       test-full``) runs VERIFY jobs at logn 9 and 10 inside a logn 10
       LOAD_KEY and a logn 10 SIGN and checks every count against its
       target. It passed on the RTL before the wipe after every F job and has
       not run on the current tree.
   * - DR-9
     - Two queues each hold a VERIFY. The second waits about 10,000 cycles in
       its head buffer and reports about 20,000 against an 18,000 target. The
       count also ended when the entry was formed, not when it was written.
     - Medium
     - The count runs from the first cycle of ``m_axi_arvalid`` for the
       descriptor read to the first cycle of ``m_axi_awvalid`` for the
       completion write, less the cycles the descriptor waited in the head
       buffer.
     - ``test-hostq`` checks every count exactly against the port interval
       less the head-buffer wait, with jobs in four queues and a full
       completion ring. The top-level testbench checks every count exactly
       for a job that did not wait and within the port interval otherwise,
       and ``full_completion_ring`` checks that time behind a full ring is
       counted. All pass in ``make test``. At the top level the count of a
       job that waited is checked only against the port interval (Known
       issues).
   * - DR-10
     - A SIGN_DET that read its message twice, once for the target and once
       for the seed, pairs one message's target with another's tape if the
       buffer changes between the reads. Two signatures with one tape and
       different targets expose the key.
     - High
     - The message is read once. Each block is absorbed into sponge 0 (after
       the salt) and into sponge 2 (after the restored key prefix) as it
       arrives, so one target always comes with one tape.
     - The bus monitor of the top-level testbench fails a test when a SIGN or SIGN_DET that completes OK reads a different number
       of message beats than its message spans. It runs in every top-level
       test that signs, among them ``sign_det_messages`` (lengths 0 to 200
       bytes, one across a 4 KB boundary) and ``restart_limit_one`` (one and
       two norm restarts), which pass in ``make test``.
   * - DR-11
     - Firmware aborts every pending index of a queue while a ZEROIZE waits in
       the head buffer. The ZEROIZE completes ABORTED without running and the
       key stays resident although firmware asked for it to be wiped.
     - High
     - A ZEROIZE ignores abort at every stage, also before dispatch. Its
       pending bit is cleared when its completion entry is written.
     - ``abort_cases`` (``make test``) aborts a ZEROIZE
       twice in the head buffer and once in flight. Each completes OK, its key
       is wiped and no abort is flagged as dropped. ``test-hostq`` dispatches
       a ZEROIZE whose abort was written before dispatch. Both pass.
   * - DR-12
     - Firmware rewrites the constant store while keys are valid. A later SIGN
       uses a tree normalized with the old 1/sigma against the new sigma_min
       and bound. The key checks then no longer bound the sampler.
     - High
     - Every accepted write into the constant window clears ``CONST_VALID``
       and marks every key region for wiping. Valid keys are lost, a SIGN on
       them returns INVALID, and dispatch waits for the wipe and for
       ``CONST_VALID`` to be set again.
     - ``const_write_wipes_keys`` (``make test``). A
       window write with keys resident clears ``CONST_VALID`` and
       ``WIPE_DONE``, nothing is dispatched until the constants are reloaded,
       and a SIGN or SIGN_DET on an old key returns INVALID. ``test-const``
       checks that every accepted write clears ``CONST_VALID`` and requests the
       wipe, and ``seq_unit`` that the wipe empties every region. All three
       pass.
   * - DR-13
     - The plan had the walker issue tb0 and merge passes while the samplers
       draw the next subtree. At any moment the only passes still to run lie
       on the path from the current leaf to the root, and each needs the
       sample being drawn, so no such pass exists. A walker built to the plan
       waits for every pass to drain and the promised overlap never happens.
     - Medium
     - The overlap is placed in the chains between samples. ``rf_fft`` takes
       the next pass while earlier ones drain and holds a read of a row only
       while a write of that row is pending. The walker issues the next pass
       as soon as the current one is taken, the leaf engine reads its values
       as soon as they are written and issues on every FP pipe, and
       ``rf_keyx`` and ``rf_sign`` issue their pass chains the same way.
     - ``test-fft-p1`` and ``test-fft-p2`` run back-to-back dependent passes
       at row distances 0, 1 and 2 and fail unless the passes overlapped.
       ``test-tree-sys-p1``, ``test-tree-sys-p2`` and ``test-fctx`` stay
       bit-exact against the model on one, two and four lanes. All pass in
       ``make test``. ``make perf-fctx`` gave SIGN at logn 9 as 110,617
       cycles before the change and 104,293 after it, on the RTL before the
       wipe after every F job, and has not run on the current tree.
   * - DR-14
     - A LOAD_KEY of key A at logn 10 completes OK with no other traffic, and a
       ZEROIZE of A then completes OK after the F wipe. The last beats of the
       key image can still be in the read buffer and R skid buffer of
       ``rf_dma``, and words of the key checks in the butterfly and
       multiplier pipelines of ``rf_ntt``. None of these is in the F row of
       the wipe table, yet the specification says that no store holds a word
       derived from the key.
     - High
     - ``rf_dma`` zeroes every read-buffer entry, the hold register and the
       output skid registers of context F while context F has no flow, and
       the wipe ends only once that sweep is done. The shared R skid holds
       zero whenever ``m_axi_rvalid`` is low. The NTT port, core operand and
       lane registers take a word only with a valid operation and drain to
       zero when idle, and the F registers of the core are cleared on a
       flush. The registers judged to hold no key word are listed in Known
       issues.
     - ``wipe_after_jobs`` and the abort tests (``make test``) check every
       store of the F row, the F read buffer of ``rf_dma``
       (``dma_read_buffer_zero``) and the NTT port and core registers
       (``ntt_f_zero``) through the wipe probe, after each F job and at the
       ZEROIZE's entry, and pass.
   * - DR-15
     - A SIGN_DET ends without error, hands its entry on at cycle T, and
       starts its wipe (to about T + 1,042). An abort of its index with
       t0 = T reaches the context by T + 2. An entry counts as formed only
       once the wipe of the context has finished, so the rules for stopping
       a job require ``ABORTED``, while the entry is already in the FIFO with
       ``OK`` and the abort table says it is written unchanged. A ZEROIZE of
       its region dispatched at T + 1 likewise either cuts off a running F
       job or waits for the wipe.
     - Medium
     - For an F job whose flow ends without an abort or a slave error, the
       entry is formed in the cycle context F hands it over, before the wipe,
       and an abort that reaches context F during that wipe changes nothing.
       A ZEROIZE of the job's region dispatched in that cycle or later stops
       no job and waits for the wipe, and one dispatched earlier cuts the job
       off. Interface, section Stopping a job, states this, as the design
       does it.
     - ``wipe_after_jobs`` (``make test``) posts a ZEROIZE of the region
       once each F job's entry is written, while the wipe runs, and checks
       that the ZEROIZE's entry is written after the wipe.
       ``abort_during_f_wipe`` (``make test``) aborts a logn 3 LOAD_KEY,
       SIGN_DET and SIGN that ended normally, 4 and 515 cycles after context
       F handed over the entry, with the completion write held on AW so that
       the abort falls inside the queue window. Each entry must carry the
       model's status, the abort must not be dropped, the context must still
       be wiping at t0 + 2, every store of the F row must read zero through
       the wipe probe once the context is free, and the SIGN_DET that follows
       must match the model. Both pass. An abort with t0 in the hand-over
       cycle itself is not placed.
   * - DR-16
     - Queues 0 and 1 each hold ten VERIFY jobs under strict priority. The V
       context is free in the cycle after queue 0's entry enters the FIFO,
       but queue 0 keeps its job in flight until that entry's write response
       (its write address alone rises 4 cycles after the entry enters the
       FIFO). Queue 1 is then the only waiting queue and takes the context,
       so the two queues alternate. Under weighted round
       robin a turn never lasts more than one dispatch while another queue
       waits, so ``WEIGHT_q`` has no effect. Context F escapes only because
       its wipe outlasts the completion write.
     - Medium
     - A job stops counting as in flight for its queue in the cycle its
       entry enters the completion FIFO, so the queue's next head competes
       for the freed context in that cycle like every other waiting queue,
       and strict and weighted priority order backlogged queues as before.
       Entries of one queue are still written in ring order because the FIFO
       keeps order.
     - ``strict_dispatch`` and ``weighted_dispatch`` (``make test``)
       check this order. ``test-hostq`` requires a dispatch in the
       cycle a queue's previous entry enters the FIFO. All pass.
   * - DR-17
     - A bus timeout hits the signature write of a SIGN. The fault wipe lists
       the work memory, both NTT partitions, the sponges, the stack and leaf
       registers and the sampler and tape registers, but not the key and seed
       registers of ``rf_keyx`` and ``rf_sign`` (the TRNG tape seed), the FP
       pipes and divider, the row buffers of ``rf_fft`` or the squared-norm
       accumulator, which the F row lists. Separately, ``STATUS.IDLE`` does
       not cover the post-job wipe, so a planned reset can cut it, and the
       reset wipe names only the regions, the work memory and the NTT memory.
       Nothing then requires sponge 2 (key prefix and message) or the seed
       registers to be zero.
     - Medium
     - The fault wipe is stated as the rows of the wipe table, which the
       design clears on a fault. ``STATUS.IDLE`` stays clear while context F
       wipes after a job, and after a bus fault it sets only once the fault
       wipe of every context has ended, so a planned reset that waits for
       ``IDLE`` cuts neither wipe. After reset rf_seq runs the F-context wipe
       and the clear of the V partition and sponge 1 beside the key-region
       wipes, and sets ``WIPE_DONE`` only when all have finished.
     - ``bus_fault_sign`` and ``bus_fault_verify`` (``make test``) check
       through the wipe probe that every probed store holds zero after the
       fault bound. ``reset_wipe`` (``make test``) resets the engine during
       ffSampling of a SIGN and during the wipe after a SIGN, and checks
       through the probe that every store reads zero once ``WIPE_DONE`` is
       set. ``idle_during_wipe`` (``make test``) reads ``STATUS`` back to
       back from the completion of a logn 3 LOAD_KEY, SIGN and SIGN_DET and
       through the fault wipe after a timed-out completion write, and checks
       ``IDLE`` against Interface, sections Wipe after a job and Bus
       timeout. ``fault_idle_job``, ``fault_idle_fetch`` and
       ``fault_idle_completion`` (``make test``) time out each AXI channel
       during a job, a descriptor fetch and a completion write, and check
       the cycle in which ``IDLE`` sets, that no new transfer starts and
       that the engine works after the next reset. All pass.
   * - DR-18
     - A SIGN with key A ends and its wipe runs. A ZEROIZE of A in another
       queue is complete in its head buffer 10 cycles later. The dispatch
       conditions give no reason to hold it, so it is dispatched at once,
       waits in context Z and counts about 1,030 cycles of wipe. The section
       on the wipe says that a descriptor held by the wipe counts those cycles
       as waiting, which implies the ZEROIZE is held. The two readings give
       different ``cycles`` and different starts of the LOAD_KEY hold, which
       begins at the ZEROIZE's dispatch.
     - Low
     - The design dispatches the ZEROIZE at once and holds its entry in
       context Z until the wipe has finished. The wipe holds back only F jobs,
       the wait is part of the ZEROIZE's ``cycles`` and not a waiting cycle,
       and the hold of a LOAD_KEY starts at the ZEROIZE's dispatch.
       Interface, sections Dispatch and Wipe after a job, say so.
     - ``wipe_after_jobs`` (``make test``) checks that such a ZEROIZE's
       entry is written after the wipe. ``zeroize_during_f_wipe`` (``make
       test``) posts a ZEROIZE of the key of a logn 2 and a logn 3 SIGN from
       another queue as the SIGN's entry is written, and a LOAD_KEY of that
       region from a third queue once the ZEROIZE has arrived. The ZEROIZE's
       entry must be written after the wipe with every F store zero, and its
       ``cycles`` must equal the interval at the ports. The ``cycles`` field
       of the LOAD_KEY must place its dispatch no earlier than the forming of
       the ZEROIZE's entry, and its entry must follow that of the ZEROIZE.
       At the default build the region wipe of the ZEROIZE itself outlasts
       the F wipe, so the order of its entry and the end of the wipe does
       not show the wait (Known issues). Both pass.
   * - DR-19
     - A LOAD_KEY into slot 0 half 0 fails its key checks, returns
       ``INVALID`` with the region empty, and starts its wipe while the work
       memory still holds the FFTs of f, g, F and G. A ZEROIZE of slot 0
       half 0 finds no key in the region, so the rule that waits for the wipe
       of "a key that the last F job used" does not apply and the ZEROIZE can
       complete ``OK`` during the wipe.
     - Low
     - The wait applies to every ZEROIZE whose regions include one that the
       last F job named, whatever the state of the region and the status of
       the job. Interface, section Key slots, states this, as the design does
       it.
     - ``zeroize_after_rejected_key`` (``make test``) loads keys that fail
       the check on f, the NTRU equation and the leaf range, at logn 2 and
       3, and posts a ZEROIZE of the region from another queue as context F
       hands over the INVALID entry, so that the ZEROIZE arrives during the
       F wipe. The ZEROIZE must complete OK with its entry written after the
       wipe and every F store zero through the wipe probe at that entry, and
       a SIGN_DET and a SIGN on the region must then return INVALID. As for
       DR-18, the order of the entry and the end of the wipe does not show
       the wait at the default build. The test also checks when the INVALID
       entry is written, after the wipe of its regions and where a ZEROIZE
       takes that wipe over, against Interface, section Wipe after a job. It
       passes.
   * - DR-20
     - The F row names "the squared-norm accumulator", and
       the architecture placed the only one it names in ``rf_ntt``, which
       the V job shares. Built that way, the wipe after a SIGN clears it
       during a VERIFY norm pass, and the VERIFY compares only the rest of its
       sum, so it accepts a signature above the bound.
     - Low
     - The F row names the accumulator of ``rf_sign``. ``rf_ntt`` keeps one
       accumulator per partition, and commands of one context never change
       the accumulator of the other, so the F wipe clears only the F one.
       Interface, section Stopping a job, and Architecture, section Units,
       say so, as the design does it.
     - The ``norm_zero`` probe of ``wipe_after_jobs`` (``make test``)
       reads the accumulator of ``rf_sign``.
       ``verify_over_bound_across_sign_end`` (``make test``) runs at logn
       3 and 2 streams of eight VERIFY jobs of a signature whose squared norm
       lies 4 to 5 percent above the bound, each stream in one queue and
       posted as the ffSampling of a SIGN ends. The first VERIFY of a stream
       must end before the SIGN hands over its entry, the last after the F
       wipe has ended and at least one during the wipe, and every VERIFY must
       return VERIFY_FAIL. The norm pass is not visible at the ports, so the
       test places the completion writes of the VERIFY jobs, which follow
       their norm passes, and not the passes themselves. Both pass.
   * - DR-21
     - A SIGN still waits for TRNG words (``trng_valid`` low) when the
       completion write of another queue times out. The SIGN is dropped
       without an entry. It is not aborted, so the rule that such a SIGN
       takes exactly 13 words would have it keep taking words after the
       fault, while the rules for a bus fault stop the job. A TRNG model
       cannot tell whether ``trng_ready`` stays high until reset.
     - Low
     - The design takes no TRNG word from the cycle in which the timeout
       count expires until reset. rf_dma raises a registered warning in any
       cycle in which a count can expire and holds it from the fault on, and
       rf_fctx closes ``trng_ready`` on it. Words that a SIGN dropped by the
       fault took before the expiry are discarded, and the rule of exactly 13
       words does not cover it. Interface, section Salt, seed and the TRNG,
       states this.
     - The assertions ``a_no_trng_when_warned`` and ``a_quiet_after_fault``
       of ``rf_fctx`` check that ``trng_ready`` is low under the warning and
       from the cycle after the fault is recorded, in every top-level test.
       ``fault_during_trng_wait`` (``make test``) holds ``trng_valid`` low
       while a logn 3 SIGN waits for its words, stalls AW of the completion
       write of a ZEROIZE in another queue until the bus timeout, and offers
       a TRNG word in every cycle from 2 cycles before the count is due to
       expire. It fails if a word is taken in or after the expiry cycle, if
       none is taken in the cycle before it, if the SIGN takes more than 13
       words or writes a completion entry, and on a wrong ``FAULT`` record.
       It passes.
   * - DR-22
     - A register write takes effect "in the cycle after" its later AW or W
       handshake at T, and a read returns the value held in the cycle after
       its AR handshake. Read literally, a read with AR at T sees the new
       value in T + 1, the opposite of the rule stated next.
     - Low
     - With the later of the AW and W handshakes in cycle T, the register
       holds the new value from T + 2, when ``s_axil_bvalid`` rises. A read
       with AR at or before T returns the old value, and a later one the new
       value. Interface, section AXI4-Lite slave, states this, as the design
       does it.
     - ``lite_read_write_together`` (``make test``) checks the stated
       rule and passes.
   * - KG-1
     - With sigma = 1.17 sqrt(q/2n) the expected squared norm of (f, g)
       sits on its bound, and about one candidate in ten at logn 9 and one
       in sixteen at logn 10 passes both the norm and the Gram-Schmidt
       checks. With parity, invertibility and failed gcds a key takes about
       26 candidates at logn 9 and 42 at logn 10, not 4, and with
       ``RESTART_LIMIT`` at 16 a ``KEYGEN`` would end ``LIMIT`` about 68 % of
       the time at logn 10.
     - Medium
     - A register of its own, ``KEYGEN_LIMIT``, reset to 1,024. The integer
       checks run during sampling, so a rejected candidate costs only its
       sampling, and the budget counts 26 and 42 candidates.
     - ``test-hostq`` checks the reset value 1,024 and the writes of
       ``KEYGEN_LIMIT`` and passes. ``test-kgen-sample`` checks the range,
       parity and norm of every sampled candidate against the model as the
       coefficients are written and passes. ``test-kgen-flow`` runs
       ``rf_kgen`` at logn 2 and 3 with ``KEYGEN_LIMIT`` 4 and 0, which end
       ``LIMIT`` with 4 and 1 restarts, and checks the restart count of
       every job against the model. It passes. The top-level test
       ``keygen_limit`` (with a ``SIGN_DET`` that still stops at
       ``RESTART_LIMIT``) passes in ``make test-top``. The candidate counts
       of the performance seeds have been compared with the model in runs
       of ``make perf-keygen`` on a testbench that is not the committed one,
       and ``make perf-keygen`` itself has not passed (Known issues).
   * - KG-2
     - 20 seeds at logn 9 and 10 are about 300 million simulated cycles,
       21 to 39 hours at 3,000 to 4,000 cycles a second.
     - Medium
     - Every phase of a ``KEYGEN`` has a fixed cycle count on an idle
       engine. The performance run measures each phase, asserts it in every
       run, runs at least three whole seeds a degree and computes the
       20-seed mean from the phase sums of the model's candidate counts.
     - The fixed counts of the built parts are asserted and checked: a
       candidate of ``rf_kgen_sample`` (2,055 cycles from its first word,
       ``test-kgen-sample``, and timing proved independent of the data by
       ``formal-kgen``), the checks of ``rf_kgen_check``
       (``test-kgen-check``, ``formal-kgen-check``), and every phase of a
       solve in ``rf_ntru_ctrl`` (``test-ntru-solve``, whose counts equal
       Architecture, section Solve cycles). All pass. ``test-kgen-flow``
       checks every phase length of ``rf_kgen`` at logn 2 and 3 on two FP
       pipes, ``KG_PH_SAMPLE`` held to 4,500 cycles and ``KG_PH_CHECK`` to
       its table count plus 2, and the solve exactly on both cycle parities,
       and passes (Architecture, section Phases). ``make perf-keygen`` is
       built but has not passed, and the top-level tests do not yet give the
       phase checker its list of counts (Known issues), so the 20-seed mean
       has no measured figure.
   * - KG-3
     - The expansion absorbs logn and the key image into the F sponges for
       the ``SIGN_DET`` prefix, so no sponge state of the keygen stream
       survives it, and taking the next candidate after a failed expansion
       check would leave the RTL and the model on different streams.
     - Low
     - A failed expansion check ends the ``KEYGEN`` ``INVALID`` with its
       regions wiped, as a ``LOAD_KEY`` whose key fails its checks does
       (Interface, section Key generation).
     - ``test-kgen-flow`` has a stub of ``rf_keyx`` report ``INVALID``
       after the image of a logn 2 key. The job completes ``INVALID`` with
       the model's restart count, writes neither h nor the image and takes
       no further candidate. It passes. The top-level test
       ``keygen_expansion_fail``, which forces a leaf of the real
       expansion, is listed in dv/top/known_failures.txt (no leaf path) and
       is not yet run.
   * - KG-4
     - A 31-bit Montgomery product is three dependent 32 x 32 multiplies
       and a correction, about 10 ns at the slow corner, which four 3 ns
       stages cannot hold with flop overhead.
     - Low
     - ``rf_ntru_mont`` takes six stages, and a lane adds a pre and a post
       stage (Architecture, section Lanes).
     - ``make synth BLOCK=rf_ntru`` of the current RTL gives a worst setup slack of +270.7 ps (317,558 cells) at
       the slow corner before placement. ``rf_ntru`` is not laid out (Known
       issues).
