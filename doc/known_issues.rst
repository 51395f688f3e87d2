Known issues
============

This list holds every missed target, feature not yet built, failing test and
known weakness of the current design, one line each with its reason. No test
is listed as failing in ``dv/top/known_failures.txt``.

Targets and measurements
------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - The whole engine is laid out only unit by unit
     - At about 1,397,000 cells the engine is beyond this machine, where about
       30,000 cells route in an hour and 60,000 take 18 GB of its 24 GB.
       rf_fp_mul, rf_ntt and rf_keyx are laid out and routed alone
       (``make pnr``) under the delays at their boundary in the whole-engine
       synthesis. Paths between units are timed only by ``make synth``,
       before placement, with high-fanout nets unbuffered and the paths from
       the reset synchronizer left out, because the reset net is unbuffered
       before placement. Wires after placement will take part of the setup
       margin that ``make synth`` reports (README, Measured results).
   * - The gate-level replay covers the start of each recording
     - The platform's cell models run a few dozen cycles a second in Icarus,
       so ``make gls`` replays the first ``GLS_CYCLES`` (10,000) cycles of
       each recording (rf_fp_mul 251,392 recorded cycles, rf_ntt 138,086,
       rf_keyx 132,449). rf_keyx is replayed for 23,000 cycles, because the
       F-context test leaves it idle until cycle 20,500.
   * - ``make gls-top`` has run on the smallest build only, and not with ``KEYGEN``
     - ``make gls-top SYNTH_BUILD=1-1-1-9`` passed ``degree_2`` on the netlist
       of ``make synth SYNTH_BUILD=1-1-1-9`` of the RTL before the key
       generation passes of rf_fft. No netlist with ``rf_kgen`` has run a
       top-level test. The default-build netlist of the current RTL
       (1,396,593 cells) passed ``make gls-top-reset`` only, because its
       Verilator run and C++ compile did not fit beside the other runs of the
       machine in the time available.
   * - The gate-level top-level test checks less than the RTL run
     - ``make gls-top`` cannot see the F-context busy flag, so the
       ``cycles`` field of every LOAD_KEY, SIGN and SIGN_DET is checked
       against the bounds of a job that waited rather than for equality.
       The proof properties, the wipe probe, the two hierarchical checks,
       the port assertions of the testbench and the abort, wipe and zeroize
       test groups and the random tests do not run on the netlist (Test
       plan, section Top-level test on the netlist).
   * - LOAD_KEY at logn 10 is over its budget
     - ``make perf`` gives LOAD_KEY at logn 10 within the 600,000-cycle
       requirement but above the 440,000-cycle budget of Architecture,
       section Cycle budgets (README, Measured results).
   * - ``make coverage`` has no complete run on the current tree
     - The run of ``make coverage`` with the unit list of every ``rtl/``
       folder did not end in the time available, because its three corner
       builds took about 55 minutes to compile. It ran on the RTL before the
       region decode mend for slots outside the build and the sizing of the
       NTT twiddle RAMs. A merge of the 88 coverage files written by then
       (every unit run, the 23 corner-build tests and 17 of the top-level
       tests of the default build, without ``make coverage-degrees``) gave
       every folder at least 95.6 % of its lines and 95.5 % of its branches,
       with ``rtl/ntru`` at 98.9 % and 99.1 % and ``rtl/kgen`` at 99.1 % and
       97.5 %. Every test that ran passed. The merge hit 158 of the 223
       functional bins, and the table of Test plan, section Coverage, is of
       an earlier tree.
   * - A keccak round point is counted without a known cause
     - The ``else`` arm of the round number test of ``rf_keccak_round.sv``
       (line 80), which no sponge should reach after reset, was counted once
       in each of ``random_s2`` and ``random_s3`` of ``make coverage``. Both
       start from random register values, and the cycle of the count has
       not been found (Test plan, section Unreachable points).
   * - Function bodies are not measured
     - Verilator 5.052 counts no point inside a function body, so
       ``make coverage`` leaves them out of the figures and counts them
       apart. The logic that uses each function's result is measured.
   * - Runs outside ``make ci`` made on earlier RTL
     - These targets take hours, and their last runs were made before the
       NTT memory request registers and the TRNG change at the bus timeout,
       or earlier: ``make test-full`` (run test by test, and
       ``verify_during_f_jobs`` before the wipe after every F job), the
       wipe tests on the corner builds (``make test-top-wipe-<build>``),
       ``make mutants-full`` (before the clear of the F read buffer of
       rf_dma), ``make sweep-loadkey`` and ``make sweep-lite-rw`` (before
       the wipe after every F job). ``make test-centers-full`` and
       ``make test-fctx-small`` have no recorded result. ``make perf`` ran
       on the RTL before the end of the fault wipe was shown in ``STATUS``,
       ``make test-slow`` has not run on the current RTL,
       and the figure of a fault on the 4-2-3-10 and 4-1-4-9 builds is derived from
       the design (Interface, section Bus timeout).

Features and behaviour
----------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Registers left out of the wipe by design
     - The registers of rf_ntt, rf_keccak, rf_fft and rf_tree were read for
       words that can come from a key or seed. The NTT core twiddle register
       holds public constants, the keccak round is combinational and sees
       zero without a grant, and the registers with asynchronous reset in
       rf_fft, rf_tree and rf_ntt hold counters, tags, addresses and
       commands only. None of these is cleared or probed. The operand and
       lane registers of the NTT core are shared with context V and drain to
       zero only once the core is idle, so a VERIFY that runs while context
       F wipes may leave its own words there.
   * - Only part of the V partition is cleared after a normal VERIFY
     - After a VERIFY that completes normally, only the first quarter of the
       V partition of the NTT memory is cleared. It holds the public key, the
       signature and the hashed message, none of them secret.
   * - The rf_fft flush takes 66 cycles to go idle
     - A divider request that was waiting at the flush must still be taken by
       the divider, which requires a held request. Without that rule the
       flush would take about 35 cycles. The abort bounds of Interface,
       section Stopping a job, include it.
   * - Some results issued before a flush still come out after it
     - These items are not dropped at a flush, and no consumer takes them.
       The lane, word and multiply pipes of rf_ntru_core run on for up to 8
       cycles (Architecture, Stopping and wiping). A row-port read of
       rf_ntru_core accepted in the flush cycle or the one before still
       returns its row, while the row-port engine has no job. When rf_keyx
       stops the image early, only the image unit and rf_ntru are flushed,
       so up to 3 read answers of the candidate store come out of the
       sampler with no reader. rf_keccak_sponge takes a command in a flush
       cycle and drops it, and every issuer is aborted in that cycle. Each
       case was found by reading the RTL, and no assertion claims the
       opposite.
   * - The expansion phase of a ``KEYGEN`` varies by one cycle
     - The expansion ends on an even cycle of the rf_fft pass toggle, so it
       took 2,268 cycles in some runs of the same ``KEYGEN`` and 2,269 in
       others (4, 1, 4, 9 build, logn 2, ``keygen_cutoff_handover``). The
       variation depends on the cycle in which the phase starts, not on the
       key. The counts of Interface, section Phase counts, do not
       state it, and the testbench accepts an ``OK`` outcome where the
       ``ZEROIZE`` lands in the run's own hand-over cycle.
   * - Descriptor fetch and completion writes are serial
     - rf_hostq fetches one descriptor at a time across the queues and writes
       one completion entry at a time, waiting for its write response.
   * - A NaN leaf of unknown cause
     - One early build of rf_fctx returned INVALID for a valid key after a
       leaf scaling by sigma_max produced NaN, and the cause was not found.
       rf_fpu asserts that a NaN result follows only a NaN, infinite or very
       large operand or an invalid operation, and rf_keyx that a NaN leaf is
       always rejected. ``make sweep-loadkey SWEEP_SEEDS=50`` (LOAD_KEY at
       every logn from 2 to 10 with three keys from random initial state)
       passed on RTL before the wipe after every F job, with no NaN and no
       INVALID, and has not been run on the current RTL.
   * - A rejected LOAD_KEY holds context F through its region wipe
     - The INVALID entry of a LOAD_KEY whose key fails its checks is formed
       only once its regions have been wiped again, 2^(MAX_LOGN+1) + 9
       cycles after the hand-over (Interface, section Wipe after a job).
       Context F takes no other job before then, so an F job of another
       queue waits about 1,000 cycles longer than after any other F job.
       That wait follows from the design and has not been run. Where a
       ZEROIZE of the regions takes the wipe over, only the ZEROIZE's entry
       shows that the region is wiped.

Key generation
--------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Top-level ``KEYGEN`` runs not made
     - ``keygen_logn9`` and ``keygen_logn10`` of ``make test-full``, the even
       random seeds of ``make test-full`` that draw ``KEYGEN`` jobs, and the
       ``KEYGEN`` cases of ``make test-slow`` on the corner builds have not
       been run. The ``KEYGEN`` tests of ``make test-top`` pass at logn 2
       and 3 on the default build.
   * - The forced expansion failure is not run
     - ``keygen_expansion_fail`` needs the hierarchical path of a leaf
       register of the expansion for its force, and the testbench is built
       without it, so the test fails and is listed in
       dv/top/known_failures.txt. A failed expansion check during a
       ``KEYGEN`` is checked only with the stand-in of ``rf_keyx`` in
       ``make test-kgen-flow``.
   * - The phase counts are not checked in the top-level tests
     - ``rf_kgen_phases`` is bound into every top-level build and logs each
       phase with its cycles, but the tests do not pass it the list of
       expected counts (``+kgen_phases``), so it checks nothing there.
       ``make test-kgen-flow`` checks every phase count exactly at logn 2 and
       3, including the solve on both cycle parities.
   * - ``make perf-keygen`` has not passed
     - Its counts (dv/tests/cases/keygen_phase_counts.txt) were measured on
       a testbench that is not the committed one, before the solve phase was
       held to one count, and the count of a check that ends with a
       candidate that is not invertible is not measured at logn 10. The
       logn 9 mean computed from those counts and the candidate lists of the
       20 seeds is 2,490,205 to 2,490,206 cycles (target 4,000,000). No logn 10 mean is
       computed, and the target has no measured figure.
   * - ``rf_kgen`` has no mutant rows
     - No row of dv/mutants/mutants.tsv lies in ``rf_kgen``, ``rf_kgen_seed``,
       ``rf_kgen_feed`` or ``rf_kgen_out``, and no top row lies on the
       ``KEYGEN`` paths of ``rf_seq``, ``rf_fctx`` and ``rf_fctx_job``. A draw
       on these files found two lines whose faults ``test-kgen-flow`` cannot
       show: the mark of a sent export command (the write model never holds
       the command back) and the mark of a started phase (every unit takes
       its start in the first cycle offered).
   * - The sampling of one candidate exceeds its budget at logn 9
     - Sponge 0 extracts a 136-byte block only when no permutation runs,
       about one block every 36 cycles, so the 2,048 words of a candidate
       take about 4,340 cycles. ``make test-kgen-flow`` measured 4,336 to
       4,337. The ``KG_PH_SAMPLE`` phase is held to ``KGEN_SAMPLE_CYCLES`` =
       4,500, above the line of 4,000 for one candidate at logn 9
       (Architecture, section Solve budget). The candidate phase of a key
       grows accordingly.
   * - The ``KG_PH_CHECK`` counts are measured only at logn 2 and 3
     - ``make test-kgen-flow`` runs on two FP pipes at logn 2 and 3 on a
       build of ``MAX_LOGN`` 10. The counts at one pipe, at logn 4 to 10 and
       on a build of ``MAX_LOGN`` 9 come from the table of
       ``rf_kgen_check`` and are not run in the flow.
   * - ``rf_kgen.sv`` is longer than the split guide
     - The file has about 1,000 lines, past the guide of about 600 lines of
       logic for one file. It holds the phase sequencer, the port
       sharing among the units, the write client and the wipe.
   * - The whole-engine setup margin before placement is small
     - ``make synth`` of the default build with ``KEYGEN`` passes with a
       worst setup slack of +23.9 ps, on a path of 64 cells from the job
       state of ``rf_fctx_job`` to the norm accumulator of the F port of
       ``rf_ntt``. The solver's worst path, from the conversion unit to the
       bank address of its memory, has +93.3 ps. The run before it, of the
       same RTL but with the bank address loaded only with a request, failed
       at -29.8 ps (TNS -483.7 ps) on that solver path, where an earlier
       synthesis of nearly the same solver had +52.1 ps, so these paths move
       by tens of picoseconds from one synthesis to the next. Both are
       timed before placement with high-fanout nets unbuffered, and the
       wires after placement will take part of that margin. The boundary
       delays of ``syn/constraint.sdc`` come from an earlier synthesis
       without ``rf_kgen``, and no unit has been laid out under the delays
       of this one.
   * - The solver top is simulated only at ``MAX_LOGN`` 10
     - The memory map serves ``MAX_LOGN`` 9 and 10 alike (it plans logn 9
       and below within 1,024 rows). Only the controller runs at
       ``MAX_LOGN`` 9, on stand-ins of its units
       (``make test-ntru-ctrl-max9``). No testbench builds ``rf_ntru`` with
       the real units at ``MAX_LOGN`` 9.
   * - The model rejects about one candidate in eight at logn 10 in the
       reduction
     - In the model, 18 of 150 candidates of logn 10 that passed the
       candidate checks were rejected with reason ``reduction`` (13 at depth
       8 and 5 at depth 7). A search for the cases of ``make test-ntru-solve``
       found one such rejection in 400 candidates at each of logn 8 and 9.
       The binary64 quotient of the Babai reduction loses too many bits at
       these deep depths (doc/falcon_math.rst, Key generation failures).
       Each such candidate costs most of a solve, which the candidate count
       of the ``KEYGEN`` budget (Architecture, section Solve budget) does
       not include.
   * - The conversions of ``rf_ntru`` have only a bounded proof
     - ``make formal-ntru`` proves the lockstep and latency of
       ``rf_ntru_conv`` only to 130 cycles, at logn 2 with up to 3 words
       (task ``bmc_conv``) and at logn 0 with up to 12 words (task
       ``bmc_small``), which reaches the end of every conversion started from
       reset there. Residue chains of 8 and 16 segments and the other logn
       are checked by simulation only. abc pdr did not decide the two-copy
       harness reliably. One run proved it in 3 min 21 s, a run of the
       committed form ran past the 900 s limit, and three variants were
       stopped undecided after 2 to 4 minutes on a loaded machine. That
       every command starts from the state that follows reset is argued from
       the RTL and not machine-checked. The transforms of ``rf_ntru_ntt``
       have the unbounded proof.
   * - The latency of the multiply-subtract is proved for all word counts at
       logn 2 only
     - ``make formal-ntru-msub`` proves the lockstep and the latency of
       ``rf_ntru_msub`` without a bound at every logn of the default build,
       for 1 to 511 words at logn 2 and for 1 to 4 words at the other logn.
       Runs with 1 to 511 words at logn 3 and 4 were still undecided after 7
       and 5 minutes and were stopped. Above 4 words at those logn the cycle
       count of every simulated command is checked against ``op_cycles`` by
       ``make test-ntru`` and ``make test-ntru-slow``.
   * - The new units are synthesized alone but not all laid out
     - ``make synth BLOCK=<unit>`` runs one unit at 333 MHz (3.0 ns) at the
       slow corner, without recovery and removal checks, with the paths
       from the ``rst_n`` port left out. On the current RTL ``rf_ntru`` has
       317,558 cells, 54,624 um2 and twelve macros (eight fakeram_256x128 of
       the solver memory and four fakeram_256x64 of ``rf_ntru_gcd``) and a
       worst setup slack of +270.7 ps, ``rf_kgen_check`` 1,683 cells and
       +1,041.2 ps and ``rf_kgen_image`` 1,989 cells and +1,099.4 ps.
       ``rf_kgen_sample`` has 8,384 cells (four fakeram7_256x32) and
       +864.6 ps. TNS is 0 for each, and each run passes the slack check of
       ``make synth``.
       Of these only the solver's units ``rf_ntru_babai`` and ``rf_ntru_ctrl``
       are laid out. ``rf_ntru_gcd`` (88,738 cells) and ``rf_ntru_core``
       (210,622 cells) are past the size that routes here in the time
       available, and ``rf_kgen_sample``, ``rf_kgen_check`` and
       ``rf_kgen_image`` are not in ``make pnr``.
   * - rf_ntru is not laid out at full size
     - ``make pnr BLOCK=rf_ntru``, run once on an earlier RTL of the solver,
       reached clock tree synthesis in its 75-minute cap. Its best figure is the detailed placement, with the
       317,976 cells and 12 macros at 45 % of a 121,351 um2 core and a setup
       slack of +4.4 ps at WC with an ideal clock. Hold repair after the clock
       tree stood at -636.7 ps when the run was stopped. Of its units
       ``rf_ntru_babai`` and ``rf_ntru_ctrl`` are routed (README, Measured
       results).
   * - The model's gcd failure rate is below the budget's
     - The solve budget counts one failed gcd in five candidates that reach
       the solve (Architecture, section Solve budget). The searches for the
       cases of ``make test-ntru-solve`` found a failed gcd in 2,258 of
       20,002 candidates at logn 2, 3,359 of 20,000 at logn 3 and 852 of
       20,001 at logn 4, and at least one at every logn up to 10. The budget
       keeps one in five.
   * - ``test-ntru-solve`` runs longer than a unit target should
     - Its 16 solves at logn 2 to 8 simulate about 2.0 million cycles, which
       took 85 to 102 s of Verilator time on a shared machine, where the test
       plan asks a unit target to finish well under 90 s. The logn 8 key and
       the logn 8 ``reduction`` rejection take more than half of it. Both are
       kept, because the logn 8 case is the only ``reduction`` rejection in
       ``make test``.
   * - No cover of ``formal-kgen`` reaches the end of a candidate
     - ``done_valid`` first rises 2,056 cycles after reset, beyond the depth
       that a cover task reaches in its time limit, so the unbounded proof of
       its equality in the two copies has no cover that shows a candidate
       ending (Test plan, section Formal properties). ``test-kgen-sample``
       ends 210 candidates.
   * - ``rf_kgen_image`` is tested against a model of the solver's read
     - In ``make test-kgen-image`` its solver side is tested against a model
       of the read handshake and the ``small_out`` stream of ``rf_ntru``.
       Only ``make test-kgen-flow`` runs it with ``rf_ntru`` itself, at logn
       2 and 3.

Verification gaps
-----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Planned checks not written
     - The top-level tests ``reg_access`` and ``cycle_count_queued`` and
       the unit checks of the divider and square root within 32 cycles and
       of a trial start at most every 13 cycles per lane are planned
       (Test plan, sections Unit tests and Top-level tests). The register
       map is checked by ``test-hostq``, and the exact ``cycles`` field of
       a job that waited in its head buffer only at unit level
       (``test-hostq``). At the top level such a field is checked to lie
       within the interval at the ports.
   * - Key checks of a leaf that is not finite or not positive are not run
     - ``leaf_out_of_range`` loads keys whose leaves fail only on their
       range, and does not check the wipe of the region. No test loads a key
       with a leaf that is NaN, infinite or not positive. rf_keyx asserts in
       every simulation that a NaN leaf is rejected.
   * - Some ZEROIZE races are judged from windows
     - The ports do not show when a job is dispatched. The random test
       places the dispatch of a ZEROIZE and of the F job on the same region
       each in a window seen at the ports, and requires the one stated
       outcome only where the windows do not overlap. Where they overlap it
       accepts the outcome of either order and counts the case. It reads the
       dispatch inside ``rf_seq`` only to check the stated dispatch by
       t0 + 6 of a ZEROIZE that finds context Z free. The TRNG words of a
       SIGN without a burst that a ZEROIZE stops, or that may have completed
       in its head buffer while another SIGN ran, are not counted. Each such
       SIGN may add up to 13 words to the count at the end, and the next
       SIGN with a burst finds the place in the stream again.
   * - The wait of a ZEROIZE for the F wipe is not seen at the ports
     - A ZEROIZE wipes 2^(MAX_LOGN+1) rows at one a cycle, and the F wipe
       after a job takes 2^MAX_LOGN + 18 cycles, so at every build the
       ZEROIZE writes its entry after the F wipe even without waiting for
       it (2,064 cycles from the arrival of its descriptor to the rise of
       ``m_axi_awvalid`` for its entry at the default build, ``make
       test-top-zeroize_after_rejected_key``). ``wipe_after_jobs``,
       ``zeroize_after_rejected_key`` and ``zeroize_during_f_wipe`` cannot
       tell whether the ZEROIZE waited.
   * - Dispatch of a held LOAD_KEY taken from its cycles field
     - The ports do not show when a LOAD_KEY held by a ZEROIZE is
       dispatched, and ``rf_fctx`` takes the job only after the first wipe of
       its region. ``zeroize_during_f_wipe`` derives the dispatch from the
       LOAD_KEY's ``cycles`` field to within the 6 cycles the descriptor may
       take to be complete in its head buffer, and takes the ZEROIZE's entry
       as formed 4 cycles before ``m_axi_awvalid`` rises for it. The dispatch
       came 4 to 10 cycles before that rise, so the check holds only with the
       whole 6-cycle allowance.
   * - Head-buffer wait and queue release known only to a window
     - A descriptor aborted in its head buffer waits from the cycle it is
       complete there to ta. That cycle lies up to 6 cycles after the last R
       beat of its fetch and is not seen at the ports, so the check of its
       ``cycles`` field allows those 6 cycles. The cycle in which the entry
       of the previous job of the queue entered the completion FIFO is not
       seen either. The tests place it between the last response of that
       job and the rise of ``m_axi_awvalid`` for its entry, so ta, the
       waiting cycles and the earliest burst of the next job of the queue
       are checked against that window only. Whether an aborted job can have
       been dispatched by t0 - 1 is decided from a later lower bound, 4
       cycles before that rise less the write times of the entries written
       ahead, because the last response of a VERIFY comes thousands of
       cycles before its entry.
   * - Completion bounds grow by entries written after the start
     - The stop bounds grow by the entries in the completion FIFO when the
       stopped job's entry is formed. The ports do not show that cycle, so
       the tests add every entry written ahead of the job's own whose write
       response came no earlier than 6 cycles before the start of the
       bound. This can only lengthen the bound.
   * - An abort that lands after the last response
     - A job whose last response came by t0 + 2 may have formed its entry
       before the abort reached it or not, and the ports do not show which.
       The random and abort tests accept ``ABORTED`` or the normal status for
       it, and require ``ABORTED`` once a response came later.
   * - The larger key of a random seed may never be loaded
     - The key of logn 4 to 9 of a full seed is version 2 of slot 1 half 0,
       and is only loaded when a LOAD_KEY of that region picks version 2.
       In seed 6 none does, so its logn 6 key is never loaded or used. Of
       the 20 full seeds, only seeds 12 and 18 load a key of logn 6.
   * - The last address of a stopped job is not approached
     - Interface, section Stopping a job, bounds the last burst address of a
       stopped job by t0 + 2 (t0 + 9 after a ZEROIZE), later only by the
       address cycles the slave refused since, a figure taken from the
       design. In the abort tests no stopped job presented an address after
       its t0, and the random seeds do not report how close they came. No
       such figure is stated for a job dropped by a bus fault, and the
       testbench checks instead that no new address appears later than 8
       cycles after the fault is recorded.
   * - The aborted ``VERIFY`` check of ``seq_unit`` counts every operation
     - ``make seq_unit`` fails when an aborted ``VERIFY`` issued more than
       nine NTT operations, and does not tell the operations issued before
       the abort from those after it. A case placed ahead of it in the
       sequence shifts the timing of the stand-ins enough to trip it, so the
       case of a slot outside the build runs last.
   * - Crafted centers use the work-memory layout
     - ``make test-centers`` places the crafted target by a hierarchical
       write into the flop model of the work memory, so it depends on the
       work-memory layout and cannot run on the macro build. A change of the
       layout makes it fail, not pass.
   * - Reset in the wipe after a job lands late at small logn
     - ``reset_wipe`` cuts the wipe after a SIGN 2^(MAX_LOGN-1) cycles after
       its entry leaves context F. At logn 3 the probe found every F store
       already zero at that point and only the V partition holding words, so
       that reset shows the V clear only. ``reset_wipe_logn9`` found the F
       partition of the NTT memory not yet cleared at the same point. No cut
       earlier in the wipe has been run.
   * - Timeout edge cases not run
     - The expiry of every count (AR, R, AW, W and B) is checked at the
       ports by ``fault_idle_job``, ``fault_idle_fetch`` and
       ``fault_idle_completion``. The one cycle of low ``trng_ready`` when a
       wait ends just as its count reaches ``DMA_TIMEOUT``, and a
       ``DMA_TIMEOUT`` write while a count runs, follow Interface, section
       Bus timeout, from a reading of rf_dma and are not run by any test.
       After a fault no queued address or newly presented W beat appeared
       in those tests, so the rules for them are not exercised.
   * - The completion bound leaves out an address held by the slave
     - Interface, section Stopping a job, adds to a completion bound the write
       time of every entry ahead plus 6 cycles for the turnaround of the
       writer. When a write address of another client is already held on AW
       by the slave as the writer is ready for its next entry, the entry's
       address can only follow the handshake of that address, so the interval
       from the B handshake of one entry to the address of the next grew to 7
       to 13 cycles in ``test-hostq`` at simulator seeds other than 11 with a
       slave that takes W first. ``test-hostq`` applies the 6-cycle limit
       while the AW channel is free and otherwise requires the address in the
       cycle after the other handshake, and passed seeds 1 to 20 in both
       write orders. The stated bound is unchanged, and the top-level check
       of an entry written ahead (``cpl_ahead_time``) uses the same 6 cycles
       and has not been run against such a slave.
   * - Unexplained ABORTED and INVALID in ``lite_read_write_together``
     - The test failed once, on RTL before the wipe after every F job. With
       a logn 2 LOAD_KEY and a SIGN_DET in queue 0 and a ZEROIZE of another
       region in queue 1 beside simultaneous AXI4-Lite reads and writes, the
       LOAD_KEY completed ABORTED and the SIGN_DET INVALID, although every
       register response was right and no rule of Interface allows either
       outcome there. The cause is not found. The test passes in ``make
       test``. ``make sweep-lite-rw`` (case and simulator seeds 1 to 100)
       passed every seed on RTL before the wipe after every F job and has
       not been run on the current RTL.
   * - Small SIGN jobs slow beside a large VERIFY
     - A logn 2 or 3 SIGN took about 12,600 cycles while a logn 10 VERIFY
       ran, against 2,000 to 5,000 alone, and a logn 10 LOAD_KEY about
       52,000 cycles more (``verify_during_f_jobs``, on RTL before the wipe
       after every F job). No requirement bounds either.
   * - Bounded proofs short of every state
     - k-induction and abc pdr did not close F1, F2 and F4 (the AXI4
       master), which stay bounded model checks from reset
       (Test plan, section Formal properties). ``formal-hostq`` at 28
       cycles reaches neither a ring index past 63 nor a full completion
       FIFO with ring writes. ``formal-seq`` at 32 cycles holds a LOAD_KEY,
       a SIGN and a ZEROIZE of one region but not every order of several
       jobs per context. ``formal-dma`` at 24 cycles splits a write command
       into more than 8 bursts and records a bus timeout, but a read command
       of more than 8 bursts needs about 100 beats through the read buffer
       and is not reached.
   * - Full rf_fft only in a bounded tree proof
     - A walk at logn 3 issues five passes, so the unbounded proofs of
       ``formal-tree`` at logn 2 and 3 never fill rf_fft. A pass waits with
       seven open only from logn 5 on (cycle 59), where the walker is checked
       by a bounded proof of 64 cycles, shorter than a whole walk.
   * - Stack at logn 4 and the logn + 1 cover
     - The stack of the walker never exceeds logn - 2 frames, because leaves
       sit at logn 2, so no cover can reach logn + 1 frames. The covers reach
       the deepest stack instead. At logn 4 the stack is checked by a bounded
       proof of 40 cycles, which is not shown to reach every stack state.
   * - Completion and abort bounds of the KEYGEN flow not proved unbounded
     - ``formal-kgen-flow`` checks the ``rf_kgen`` controller with its
       sampler, checks, solver and image unit cut to bounded answers, but
       only to 48 cycles from reset. That depth holds the seed intake and an
       abort in the first SAMPLE phase, not the later phases, because a
       SAMPLE phase lasts 3,600 cycles. k-induction at 28 (``make
       formal-kgen-flow-prove``) does not close. Its counterexamples start in
       states of the write path that reset does not reach (the write count,
       the beats owed and the image beats out of step), and each invariant
       added to the harness moved the counterexample on, so the task is
       undecided and is not part of ``make formal``. The bound on the whole
       job from start to ``done_valid`` is not stated as a property, because
       it needs a progress invariant for every phase.
