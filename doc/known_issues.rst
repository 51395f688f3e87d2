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
       synthesized. The whole engine is not laid out (see below).
   * - The whole engine is not laid out
     - At about 930,000 cells the engine is beyond this machine, where about
       30,000 cells route in an hour and 60,000 take 18 GB of its 24 GB.
       ``make pnr`` lays out rf_fp_mul, rf_ntt and rf_keyx alone. Paths
       between units are timed only by ``make synth``, before placement.
   * - Unit layouts use the engine's port budget
     - Every port of rf_fp_mul, rf_ntt and rf_keyx has a 900 ps maximum and a
       100 ps minimum delay in ``syn/constraint.sdc``, the budget of the
       engine's own ports. The arrival times at each unit's boundary in the
       whole-engine synthesis (``make pnr-boundary``) are not yet in the
       constraints, because that synthesis of the current RTL has not
       finished.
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
   * - Only part of the NTT partition is cleared after a normal job
     - After a SIGN, LOAD_KEY or VERIFY that completes normally, only the
       first quarter of the context's NTT partition is cleared. Quarters 1 to
       3 can keep key-dependent values until the next job overwrites them or
       an abort, fault or reset wipes them. doc/interface.rst requires the
       full wipe only after an abort, a slave error or a bus fault.
   * - Squared-norm accumulator survives a bus fault
     - The norm accumulator of rf_sign keeps the squared norm of the last
       attempt after a bus fault, because it is cleared only while idle. It
       holds no key material.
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
   * - Interface rules left open
     - doc/interface.rst does not yet say whether a LOAD_KEY dispatched while
       a ZEROIZE still wipes its region waits, runs or ends ABORTED, how many
       TRNG words a SIGN aborted in flight takes (an INVALID SIGN takes none),
       how the completion bounds of an abort grow with entries already in the
       completion FIFO, whether a descriptor aborted in the head buffer
       occupies its context for the cycle count, and from which beat the zero
       data of a write burst cut by an abort starts. It also does not say
       when a finished job stops counting as in flight for dispatch, or
       whether a read that meets a write of the same register sees the old or
       the new value (the design returns the old one). The random, abort and
       corner tests accept every outcome these rules could allow.
   * - Write data before address at the top level
     - The memory model's mode that holds AWREADY until WVALID runs in the
       rf_dma unit test only. The top-level bus monitor reports a W beat before
       its AW as an error, so the mode is not used there.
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
