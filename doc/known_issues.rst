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
   * - Shared datapath registers outside the F-context wipe
     - The wipe after an F job clears the stores listed in doc/interface.rst
       and the wipe probe reads each of them. Registers shared with context
       V or with the bus were not audited or probed: the butterfly and
       modular multiplier pipelines of rf_ntt, the read buffer of rf_dma
       (key image and message beats) and the round pipeline of rf_keccak.
       They can keep words of the last F job until other traffic overwrites
       them.
   * - ``abort_latency`` fails after the wipe was added
     - The SIGN and the LOAD_KEY aborted at 200 per mille now arrive while
       context F still wipes after the reference job, so they are aborted in
       the head buffer and complete at once. At their entries the probe reads
       ``fp_pipes_zero`` and ``sampler_lanes_zero`` low, because the FP pipe
       and lane registers are held at zero only outside the wipe state and
       take values from zero operands during it. The LOAD_KEY never reached
       its region, so the old key stays valid and the next SIGN_DET completes
       OK where the case expects INVALID. Holding the datapath clear during
       the wipe as well and letting the case accept a head-buffer abort are
       the likely fixes. Neither has been made or run. Listed in
       ``dv/top/known_failures.txt``.
   * - Only part of the V partition is cleared after a normal VERIFY
     - After a VERIFY that completes normally, only the first quarter of the
       V partition of the NTT memory is cleared. It holds the public key, the
       signature and the hashed message, none of them secret.
   * - The rf_fft flush takes 66 cycles to go idle
     - A divider request that was waiting at the flush must still be taken by
       the divider, which requires a held request. Without that rule the bound
       would be about 35 cycles. The abort bounds of doc/interface.rst include
       it.
   * - Strict and weighted dispatch order between busy queues
     - A queue keeps its job in flight until the write response of its
       completion entry, while the context is free once the entry enters the
       completion FIFO. When several queues have a backlog, the context is
       therefore freed before the queue that ran last can compete again, and
       another waiting queue takes it. Under strict priority queue 0 then
       alternates with queue 1, and under weighted round robin a turn never
       lasts more than one dispatch while another queue waits. Both orders
       are allowed by doc/interface.rst, which leaves the order between
       queues free, but the top-level tests ``strict_dispatch`` and
       ``weighted_dispatch`` expect the order of a queue that competes again
       at once and fail. They are not in dv/top/known_failures.txt.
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
