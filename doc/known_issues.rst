Known issues
============

This list holds every missed target, feature not yet built, failing test and
known weakness of the current design, one line each with its reason. A release
needs every feature built and no known data corruption or hang.

Targets and measurements
------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Timing at 333 MHz is shown after placement for three units only
     - ``make synth`` of the default full-size build of the current RTL gives
       a worst setup slack of +450.9 ps (no failing endpoint) at the slow
       corner before placement, with high-fanout nets unbuffered. The
       tightest endpoints are the squared-norm register of the rf_ntt
       context port (+450.9 ps, 56 levels from the rf_keyx state through the
       coefficient input) and the rf_fft item register (+633.6 ps). Paths
       from the reset synchronizer are left out, because the reset net is
       unbuffered before placement, and are timed as recovery and removal
       checks only in a layout. Wires after placement will eat into these
       margins. rf_fp_mul, rf_ntt and rf_keyx are laid out and routed alone
       (``make pnr``), and paths between units are timed only by ``make
       synth``.
   * - The whole engine is not laid out
     - At about 976,000 cells the engine is beyond this machine, where about
       30,000 cells route in an hour and 60,000 take 18 GB of its 24 GB.
   * - Two unit layouts were made under earlier boundary delays
     - rf_fp_mul and rf_keyx were laid out under the boundary delays of a
       synthesis of the RTL before the revised in-flight rule, the zero hold
       of the F datapath and the rf_dma read-buffer clear. The delays now in
       ``syn/constraint.sdc`` come from a ``make synth`` of the RTL before the
       NTT memory request registers and the TRNG change. Both units meet
       every check under either set (``make pnr-report`` with and without
       ``PNR_RETIME_SDC``, README), but their hold repair worked to the
       earlier delays. No boundary delay was taken from the synthesis of the
       current RTL, whose changes are inside rf_ntt, rf_dma and rf_fctx and
       change no port of the three units.
   * - The gate-level replay covers the start of each recording
     - The platform's cell models run a few dozen cycles a second in Icarus,
       so ``make gls`` replays the first 10,000 cycles of each recording
       (rf_fp_mul 251,392 recorded cycles, rf_ntt 138,086, rf_keyx 132,449),
       and rf_keyx 23,000 (``GLS_CYCLES=23000``), because the F-context test
       leaves it idle until cycle 20,500.
   * - ``make gls-top`` has not run to its end on a whole-engine netlist
     - The netlist of the smallest build (``make synth SYNTH_BUILD=1-1-1-9``, of
       the RTL before the NTT memory request registers and the TRNG change) has 699,222 cells, 627,621 of them combinational.
       ``make gls-top SYNTH_BUILD=1-1-1-9`` was started five times, with the
       combinational cells written as assign lines, on a machine shared with
       layout and synthesis runs. In the furthest run Verilator wrote 1.2 GB
       of C++ in about 16 minutes and started the C++ compile, and 1,045 s
       after its start the out-of-memory killer stopped it at 6.5 GB, which it
       held while the compile ran. The target now compiles in a separate step
       after Verilator has exited. Three runs were stopped earlier, at 3.2 to
       4.7 GB. One stopped
       on testbench errors, because the zeroize tests and ``abort_cases`` need
       the abort helpers, which the gate-level build leaves out, and those
       tests were then left out too. Two of the runs used hierarchical
       Verilation of the netlist's modules, which was not kept because its
       first pass alone passed 4.7 GB. The default build (976,010
       cells) was not tried. A run needs 6.5 GB for Verilator and then the
       compile of 1.2 GB of C++, which has not been timed.
   * - The gate-level top-level test checks less than the RTL run
     - ``make gls-top`` cannot see the F-context busy flag, so the
       ``cycles`` field of every LOAD_KEY, SIGN and SIGN_DET is checked
       against the bounds of a job that waited rather than for equality.
       The proof properties, the wipe probe, the two hierarchical checks and
       the port assertions of the testbench do not run on the netlist.
   * - LOAD_KEY at logn 10 is over its budget
     - ``make perf`` gives 445,761 to 445,801 cycles from descriptor fetch to
       completion write (24 jobs). That is within the 600,000-cycle requirement but
       over the 440,000-cycle budget of doc/architecture.rst.
   * - A keccak round point counted without a known cause
     - The ``else`` arm of the round number test of ``rf_keccak_round.sv``
       (line 80), which no sponge should reach after reset, was counted once in
       each of ``random_s2`` and ``random_s3`` of ``make coverage``. Both start
       from random register values, and the cycle of the count has not been
       found.
   * - Function bodies are not measured
     - Verilator 5.052 counts no point inside a function body, so
       ``make coverage`` leaves them out of the figures and counts them apart.
       The logic that uses each function's result is measured.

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
       the divider, which requires a held request. Without that rule the bound
       would be about 35 cycles. The abort bounds of doc/interface.rst include
       it.
   * - Descriptor fetch and completion writes are serial
     - rf_hostq fetches one descriptor at a time across the queues and writes
       one completion entry at a time, waiting for its write response.
   * - Unexplained NaN seen once
     - One early build of rf_fctx returned INVALID for a valid key after a
       leaf scaling by sigma_max produced NaN. The cause is still unknown.
       ``make sweep-loadkey`` runs LOAD_KEY at every logn from 2 to 10 with
       random initial state and checks every row against the model. On the
       current design it passed seeds 1 to 50 with three keys (``make
       sweep-loadkey SWEEP_SEEDS=50``). On an earlier design ten of seeds 1 to
       50 stopped at the first clock edge on the address assertion of the
       walker stack, because the testbench gave reset no falling edge and the
       stack enables saw the random power-up state. Both the testbench and the
       stack enables were fixed. No NaN and no INVALID was
       seen. rf_fpu now asserts that a NaN result follows only a NaN,
       infinite or very large operand or an invalid operation, and rf_keyx that
       a NaN leaf is always rejected.
   * - A rejected LOAD_KEY holds context F through its region wipe
     - The INVALID entry of a LOAD_KEY whose key fails its checks is formed
       only once its regions have been wiped again, and ``m_axi_awvalid``
       rises for it 2^(MAX_LOGN+1) + 9 cycles after the hand-over (2,057 at
       the default build). Context F takes no other job before the entry
       has entered the completion FIFO, so an F job of another queue on
       another key waits about 1,000 cycles longer than after the wipe of
       1,042 cycles that follows any other F job. This follows from the
       design and has not been run. A ZEROIZE of the
       regions dispatched during that wipe takes it over, and the INVALID
       entry is then written 8 cycles after the ZEROIZE's dispatch, while
       the region is still being wiped. Only the ZEROIZE's entry, written
       after its wipe, shows that the region is wiped, as for an F job that a
       ZEROIZE cuts off (doc/interface.rst).
   * - ``STATUS.IDLE`` does not show the end of a fault wipe
     - After a bus fault the transfer that timed out keeps ``IDLE`` clear
       as long as its owner waits for it, which after a fault on a job's
       transfer or a completion write is until reset. Firmware that waits
       for ``IDLE`` before a planned reset waits for ever once a fault is
       recorded, and must time the fault wipe (2^(MAX_LOGN+1) + 256 cycles
       after the timeout count expires) instead. The case of a completion
       write is run by ``idle_during_wipe``, and the other cases were found
       by reading the design.

Verification gaps
-----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Some ZEROIZE races are judged from windows
     - The ports do not show when a job is dispatched. The random test
       places the dispatch of a ZEROIZE and of the F job on the same region
       each in a window seen at the ports, and requires the one stated
       outcome only where the windows do not overlap. Where they overlap it
       accepts the outcome of either order and counts the case. It takes a
       ZEROIZE dispatched at once to be dispatched by t0 + 6, as
       doc/interface.rst states, and reads the dispatch inside ``rf_seq``
       only to check that figure. The TRNG words of a SIGN without a
       burst that a ZEROIZE stops, or that may have been completed in its
       head buffer while another SIGN ran, are not counted. Each such SIGN
       may add up to 13 words to the count at the end, and the next SIGN
       with a burst finds the place in the stream again from the words
       taken before its first burst.
   * - The wait of a ZEROIZE for the F wipe is not seen at the ports
     - A ZEROIZE of an empty region took 2,064 cycles from the arrival of
       its descriptor to the rise of ``m_axi_awvalid`` for its entry
       (``make test-top-zeroize_after_rejected_key``), because it wipes
       2^(MAX_LOGN+1) rows at one a cycle, while the F wipe after a job takes
       1,042 cycles. A ZEROIZE dispatched during that wipe would therefore
       write its entry after the wipe even without waiting for it, and the F
       stores that the probe reads at its entry are zero by then.
       ``wipe_after_jobs``, ``zeroize_after_rejected_key`` and
       ``zeroize_during_f_wipe`` cannot tell whether the ZEROIZE waited.
       The F wipe takes 2^MAX_LOGN + 18 cycles and the region wipe
       2^(MAX_LOGN+1) rows at every build (doc/interface.rst), so the region
       wipe is the longer at every build.
   * - Dispatch of a held LOAD_KEY taken from its cycles field
     - The ports do not show when a LOAD_KEY held by a ZEROIZE is
       dispatched, and ``rf_fctx`` takes the job only after the first wipe of
       its region. ``zeroize_during_f_wipe`` derives the dispatch from the
       LOAD_KEY's ``cycles`` field to within the 6 cycles the descriptor may
       take to be complete in its head buffer, and takes the ZEROIZE's entry
       as formed 4 cycles before ``m_axi_awvalid`` rises for it, the writer
       latency that doc/interface.rst states for an entry completed in its
       head buffer. The dispatch came 4 to 10 cycles before that rise, so the
       check holds only with the whole 6-cycle allowance.
   * - Head-buffer wait and queue release known only to a window
     - A descriptor aborted in its head buffer waits from the cycle it is
       complete there to ta. That cycle lies up to 6 cycles after the last R
       beat of its fetch and is not seen at the ports, so the check of its
       ``cycles`` field allows those 6 cycles. The cycle in which the entry of
       the previous job of the queue entered the completion FIFO is not seen
       either. The tests place it between the last response of that job and
       the rise of ``m_axi_awvalid`` for its entry, so ta, the waiting cycles
       and the earliest burst of the next job of the queue are checked
       against that window only. Whether an aborted job can have been
       dispatched by t0 - 1 is decided from a later lower bound, 4 cycles
       before that rise less the write times of the entries written ahead,
       because the last response of a VERIFY comes thousands of cycles
       before its entry.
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
   * - The random test's watchdog is not derived from its jobs
     - The drain limit of ``random_s<seed>`` is the sum of the bounds of the
       jobs still without a completion (doc/test_plan.rst), 4,396,165 cycles
       for seed 21, but the watchdog of the random test still stops every
       seed 3,000,000 cycles after the test starts. Seed 21 ends at cycle
       2,312,137. A seed whose jobs need longer would stop at the watchdog
       although within its drain limit.
   * - The larger key of a random seed may never be loaded
     - The key of logn 4 to 9 of a full seed is version 2 of slot 1 half 0,
       and is only loaded when a LOAD_KEY of that region picks version 2.
       In seed 6 none does, so its logn 6 key is never loaded or used. Of
       the 20 full seeds, only seeds 12 and 18 load a key of logn 6.
   * - The last address of a stopped job is not approached
     - doc/interface.rst states that a stopped job presents its last burst
       address by t0 + 2 (t0 + 9 after a ZEROIZE), later only by the address
       cycles the slave refused since, a figure taken from the design. In
       the abort tests no stopped job presented an address after its t0, and
       the random seeds do not report how close they came, so no run has
       come near the limit. No such figure is stated for a job dropped by a
       bus fault. The testbench checks instead that no new address appears
       later than 8 cycles after the fault is recorded.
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
     - ``fault_during_trng_wait`` checks the expiry cycle on a stalled AW
       only. The expiry of the R and B counts, the one cycle of low
       ``trng_ready`` when a wait ends just as its count reaches
       ``DMA_TIMEOUT``, and a ``DMA_TIMEOUT`` write while a count runs follow
       doc/interface.rst from a reading of rf_dma and are not run by any test.
       ``test-dma`` places the R and B faults within 100 to 112 cycles of a
       100-cycle timeout only.
   * - The buffer of a failed SIGN is checked only for a released signature
     - doc/interface.rst says that a SIGN or SIGN_DET ending VERIFY_FAIL or
       LIMIT releases nothing and that its buffer then holds undefined data,
       but not whether the job may write the buffer. ``fault_verify_fail``
       and ``fault_sampler_limit`` therefore fail only on a changed 16-byte
       block that equals the model's signature. In their runs no such job
       changed its buffer.
   * - Unexplained ABORTED and INVALID in ``lite_read_write_together``
     - An early form of this test failed once on an earlier design. With a
       logn 2 LOAD_KEY and a SIGN_DET in queue 0 and a ZEROIZE in queue 1
       beside simultaneous AXI4-Lite reads and writes, the LOAD_KEY completed
       ABORTED and the SIGN_DET INVALID, although every register response was
       right. The ZEROIZE names slot 1 half 0 and the LOAD_KEY slot 0 half 0,
       so the ZEROIZE cannot cut the LOAD_KEY off, and no rule of
       doc/interface.rst allows either outcome there. ``make sweep-lite-rw``
       runs the case with case and simulator seeds 1 to 100 (seed 1 is the
       default case, and the other seeds move rounds 1 to 3 to random
       delays). On the current design every seed passed, so the cause is
       not found.
   * - Small SIGN jobs slow beside a large VERIFY
     - A logn 2 or 3 SIGN takes about 12,600 cycles while a logn 10 VERIFY
       runs, against 2,000 to 5,000 alone, and a logn 10 LOAD_KEY about
       52,000 cycles more (``verify_during_f_jobs``). No requirement bounds
       either.
   * - Bounded proofs short of every state
     - k-induction and abc pdr did not close F1, F2 and F4 (the AXI4
       master), which stay bounded model checks from reset
       (doc/test_plan.rst). ``formal-hostq`` at 28 cycles reaches neither a
       ring index past 63 nor a full completion FIFO with ring writes.
       ``formal-seq`` at 32 cycles holds a LOAD_KEY, a SIGN and a ZEROIZE
       of one region but not every order of several jobs per context.
       ``formal-dma`` at 24 cycles splits a write command into more than 8
       bursts and records a bus timeout, but a read command of more than 8
       bursts needs about 100 beats through the read buffer and is not
       reached.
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
