Design review
=============

The architecture was reviewed against the requirements before design work
started, by working concrete cases through it and recomputing its budgets. Each
finding below is a case that the plan got wrong, with the fix now in
doc/architecture.rst and doc/interface.rst and the test or run that covers it.
DR-10 to DR-12 record three interface rules that were settled afterwards in the
same way. A covering test marked "not written yet" is planned in
doc/test_plan.rst.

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
     - Top-level test ``verify_bound_between_degrees``, not written yet.
   * - DR-2
     - A SIGN at four lanes ends with speculative tape records still buffered,
       and the next SIGN_DET consumes them. Its signature then depends on the
       lane count and on the previous job.
     - High
     - The tape buffer, read-ahead records, leaf registers and walker stack are
       flushed at the start and end of every job, on abort and on reset.
       Read-ahead records carry only between pairs of one job.
     - Top-level test ``tape_flush_between_jobs``, not written yet.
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
     - Top-level tests ``load_key_bad_keys`` and ``sign_restart_limit``, not
       written yet. Formal property F3 (bounded completion), not written yet.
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
     - Top-level tests ``bus_timeout_read``, ``bus_timeout_write`` and
       ``reset_mid_traffic``, not written yet.
   * - DR-5
     - A pair waits 2.25 rounds on average at an acceptance of about 0.58 per
       trial. A 78-cycle trial without speculation gives about 183 cycles per
       pair, which puts a logn 9 SIGN at or above its 150,000-cycle target.
     - High
     - Speculative trial issue, a binary64 adder and multiplier per lane, a
       trial latency of at most 80 cycles and a trial start at most every 13
       cycles per lane, for about 105 cycles per pair.
     - Formal property F5 (fixed trial latency), ``rf_sampz`` unit test
       ``sampz_trial_latency`` and the performance run ``perf_sign``, not
       written yet.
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
     - Top-level tests ``zeroize_during_load_key``, ``zeroize_mid_sampling``
       and ``zeroize_max_logn_key``, not written yet. Formal property F2
       (region exclusion), not written yet.
   * - DR-7
     - An abort that names only a ring index arrives while its descriptor is
       being fetched and matches nothing, or arrives in the cycle its job
       completes OK and, once stored, hits an unrelated descriptor 64 entries
       later.
     - Medium
     - A pending-abort mask per queue over the indices between HEAD and TAIL.
       Aborts outside it are dropped and flagged, a bit clears when its
       completion entry is written, and a formed completion is never changed.
     - Top-level test ``abort_windows`` and ``rf_hostq`` unit test, not written
       yet. Formal property F1 (ordered, exactly-once completions), not
       written yet.
   * - DR-8
     - A logn 9 VERIFY arrives as a logn 10 SIGN starts its verify-after-sign
       (about 7,600 cycles of NTT work) or during the inversion of a logn 10
       LOAD_KEY by exponentiation (about 18,000), and misses its 9,000-cycle
       target.
     - Medium
     - ``rf_ntt`` is granted per NTT stage or pointwise pass with the V job
       first, and LOAD_KEY inverts by Montgomery's batch trick with one
       exponentiation.
     - Top-level test ``verify_during_f_ntt``, not written yet.
   * - DR-9
     - Two queues each hold a VERIFY. The second waits about 10,000 cycles in
       its head buffer and reports about 20,000 against an 18,000 target. The
       count also ended when the entry was formed, not when it was written.
     - Medium
     - The count runs from the AR handshake of the descriptor read to the AW
       handshake of the completion write, less the cycles the descriptor
       waited in the head buffer.
     - Top-level test ``cycle_count_queued``, not written yet.
   * - DR-10
     - A SIGN_DET that read its message twice, once for the target and once
       for the seed, pairs one message's target with another's tape if the
       buffer changes between the reads. Two signatures with one tape and
       different targets expose the key.
     - High
     - The message is read once. Each block is absorbed into sponge 0 (after
       the salt) and into sponge 2 (after the restored key prefix) as it
       arrives, so one target always comes with one tape.
     - Top-level test ``sign_det_single_read``, not written yet.
   * - DR-11
     - Firmware aborts every pending index of a queue while a ZEROIZE waits in
       the head buffer. The ZEROIZE completes ABORTED without running and the
       key stays resident although firmware asked for it to be wiped.
     - High
     - A ZEROIZE ignores abort at every stage, also before dispatch. Its
       pending bit is cleared when its completion entry is written.
     - Top-level test ``zeroize_ignores_abort`` and ``rf_hostq`` unit test,
       not written yet.
   * - DR-12
     - Firmware rewrites the constant store while keys are valid. A later SIGN
       uses a tree normalized with the old 1/sigma against the new sigma_min
       and bound. The key checks then no longer bound the sampler.
     - High
     - Every accepted write into the constant window clears ``CONST_VALID``
       and marks every key region for wiping. Valid keys are lost, a SIGN on
       them returns INVALID, and dispatch waits for the wipe and for
       ``CONST_VALID`` to be set again.
     - Top-level test ``const_write_wipes_keys``, not written yet.
