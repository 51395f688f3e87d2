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
   * - Timing at 333 MHz is not met
     - ``make synth`` of the default full-size build gave a worst setup slack
       of -2,000.9 ps (TNS -238,196 ps) at the slow corner. All 244 failing
       endpoints are in rf_keyx, on the path from the pass-state register
       through the LDL stack write select (18 logic levels). The first
       synthesis, before the memory and area changes, gave -2,902.7 ps on the
       same path. Every other unit has positive slack (rf_ntt memory +147 ps is
       the tightest). The figures are taken before placement, with
       high-fanout nets unbuffered and the paths from the reset synchronizer
       and the asynchronous reset checks left out. The synthesized RTL
       predates the last changes to rf_keyx, rf_sign, rf_seq and rf_fctx
       (prompt abort, bus-fault wipe and pass chaining), which have not been
       synthesized. ``make pnr`` is not written, so no layout has been run.
   * - SIGN mean over 1,000 messages is not measured
     - ``make perf`` ran with ``PERF_MESSAGES=100``. The means over 100
       messages are 103,321 cycles at logn 9 and 206,812 at logn 10, well
       inside the targets, but the 1,000-message run (about 330 million
       simulated cycles, six to ten hours on one process) has not been done.
       The run used the design before the final abort and dispatch changes.
       ``make perf-fctx`` on the final design gives one SIGN at 104,293 and
       206,451 cycles.
   * - LOAD_KEY at logn 10 is over its budget
     - ``make perf`` gives 445,792 cycles from descriptor fetch to completion
       write (four keys). That is within the 600,000-cycle requirement but
       over the 440,000-cycle budget of doc/architecture.rst.
   * - Coverage is not measured
     - No coverage target exists, so the 90 % line and branch goal and the
       cover points of doc/test_plan.rst are unchecked.

Features and behaviour
----------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - The rf_dma read buffer is not cleared after an F job
     - The read buffer of rf_dma (its beat RAM, head and hold registers and
       output beat) keeps the last key image or message beats an F job read
       until later reads overwrite them. rf_dma also serves context V and the
       descriptor fetch, and clearing it needs a change there that has not
       been made. The wipe probe does not read it.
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
       ZEROIZE dispatched at once to be dispatched by t0 + 8, a figure that
       doc/interface.rst does not state (``ZEROIZE_DISPATCH_LATEST`` in
       ``dv/top/random_tests.svh``). The TRNG words of a SIGN that a
       ZEROIZE stops, or of a SIGN without a burst that may have been
       completed in its head buffer while another SIGN ran, are not counted,
       and the next SIGN that completes OK finds its place in the stream
       from its salt.
   * - Head-buffer wait known to 6 cycles
     - A descriptor aborted in its head buffer waits from the cycle it is
       complete there to ta. That cycle lies up to 6 cycles after the last R
       beat of its fetch and is not seen at the ports, so the check of its
       ``cycles`` field allows those 6 cycles.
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
   * - Crafted centers use the work-memory layout
     - ``make test-centers`` places the crafted target by a hierarchical
       write into the flop model of the work memory, so it depends on the
       work-memory layout and cannot run on the macro build. A change of the
       layout makes it fail, not pass.
   * - Aborts not combined with other events
     - An abort that meets a slave error, an abort of a logn 10 LOAD_KEY and
       the pre-wipe of a LOAD_KEY into a region being zeroized are not run at
       the top level.
   * - One unexplained top-level failure
     - An early form of ``lite_read_write_together`` failed once on an
       earlier design: with a logn 2 LOAD_KEY, a SIGN_DET and a ZEROIZE of the
       same region in flight beside simultaneous AXI4-Lite reads and writes,
       the LOAD_KEY completed ABORTED and the SIGN_DET INVALID, although every
       register response was right. Both outcomes may be ones the ordering
       rules allow for a ZEROIZE that cuts the LOAD_KEY off. The same jobs and
       accesses, kept as round 0 of the current test, and eight other seeds
       did not repeat it.
   * - Small SIGN jobs slow beside a large VERIFY
     - A logn 2 or 3 SIGN takes about 12,600 cycles while a logn 10 VERIFY
       runs, against 2,000 to 5,000 alone, and a logn 10 LOAD_KEY about
       52,000 cycles more (``verify_during_f_jobs``). No requirement bounds
       either.
