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
   * - Timing at 333 MHz is unchecked
     - No synthesis or layout target exists yet (``make synth`` and
       ``make pnr`` are not written). The stage splits were chosen for 3 ns,
       but no timing report backs them. The paths most at risk are the BerExp
       high-half sum and the table compare with its count in rf_sampz, the
       second Barrett stage (a 28 x 32 product) in rf_ntt, and the read
       multiplexer of the flop-based RAM model in rf_fft.
   * - SIGN mean over 1,000 messages is not measured
     - ``make perf-fctx`` times one SIGN and one SIGN_DET per degree inside
       the F context (109,920 and 110,617 cycles at logn 9). The 1,000-message
       mean from descriptor fetch to completion write has not been run.
   * - LOAD_KEY at logn 10 is over its budget
     - One LOAD_KEY at logn 10 takes 515,181 cycles inside the F context
       (``make perf-fctx``). That is within the 600,000-cycle requirement but
       over the 440,000-cycle budget of doc/architecture.rst. The batch
       inversion runs as a serial chain of about 12,500 cycles at n = 1,024.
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
   * - A bus fault does not wipe the F context
     - rf_fctx has no bus-fault input, so after a timeout the work memory, the
       F partition of rf_ntt and sponges 0 and 2 keep their contents until
       reset. The fault record, the interrupt and the dispatch stop work.
   * - Abort waits for ffSampling
     - An abort of a SIGN or SIGN_DET takes effect only after rf_tree has
       finished the current ffSampling, and an abort that arrives once the
       signature write has started is ignored. A VERIFY is aborted only
       between NTT steps, so an abort during a long message waits for the
       whole message.
   * - No pass overlaps sampling
     - rf_tree waits for each pass before it issues the next, and rf_fft runs
       one pass at a time. The leaf engine uses FP pipe 0 only.
   * - Descriptor fetch and completion writes are serial
     - rf_hostq fetches one descriptor at a time across the queues and writes
       one completion entry at a time, waiting for its write response.
   * - Unexplained NaN seen once
     - One early build of rf_fctx returned INVALID for a valid key after a
       leaf scaling by sigma_max produced NaN. The run could not be repeated
       on later builds or with five random initial states, and the cause is
       unknown.

Verification gaps
-----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - The top level runs the default build only
     - Deterministic output across lane counts and FP pipes is shown at the
       subsystem level (``make test-tree-sys-p1``, ``make test-tree-sys-p2``,
       ``make test-sampz``). The F context on the smallest build is tested by
       ``make test-fctx-small``, which is not part of ``make test``.
   * - Corner cases not run at the top level
     - A VERIFY at logn 9 or 10 started during a logn 10 SIGN or LOAD_KEY
       (the wait bound is asserted in rf_ntt's own test), a norm restart while
       another queue's VERIFY is in flight, crafted centers near an integer at
       the first two and last two SamplerZ calls (run only on rf_sampz alone),
       a SIGN or ZEROIZE naming half 1 of a MAX_LOGN key (a LOAD_KEY naming it is run), a key with a leaf outside
       [sigma_min, sigma_max], descriptor-fetch and completion-write errors
       (run only on rf_hostq alone), and simultaneous AXI4-Lite reads and
       writes.
   * - Area is not optimized
     - The FFT twiddle table is held once per FP pipe (two 128 Kbit copies),
       and the RAM wrapper places 128-bit arrays on 256-bit macros.
