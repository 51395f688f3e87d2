Test plan
=========

The engine is verified against its specification (Interface, Architecture
and Arithmetic and operation order) with self-checking Verilator
testbenches, SymbiYosys proofs at small degrees and a mutant run. Expected
values come from the reference model in ``dv/model`` (package ``rfmodel``) or
from an independent implementation (softfloatpy, hashlib, OpenSSL, the host's
IEEE double arithmetic, or plain Python written in a generator from doc/),
never from the design. Every test uses fixed seeds, runs with assertions on,
and prints a line starting ``TEST PASSED`` only when every check has run and
passed. A missing tool, file or vector, a crash or a time-out is a failure.
Each unit target must finish in well under 90 seconds. The build of the
top-level testbench alone takes several minutes.

The status column reads "passes" for a target that is part of ``make test``
and passed on the current tree, and "planned" for a test that has not been
written. A proof reads "passes" when its target proved every task at the stated
depth on the current tree.

Top-level testbench
-------------------

The top-level testbench (``dv/top/tb_rf_falcon.sv``) instantiates
``rf_falcon`` at the build given by its parameters with the AXI4 memory model and the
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
* A write beat without all strobes set. A beat accepted before its address
  belongs to the address then presented on AW, or to the next one accepted.
* A new address, or ``m_axi_rready`` or ``m_axi_bready`` low, after a bus
  fault. An output high during reset, or ``trng_ready`` high with no SIGN
  posted.

Two checks read internal state through hierarchical references, because the
faults they catch leave the ports unchanged. When ``rst_n`` rises, the wipe
flags and wipe step of ``rf_fctx_job`` must be clear. The sponge 2 flag
``s_sent`` of ``rf_sign_front`` may rise only in the cycle after the sponge
took a command.

The concurrent forms of the proof properties (``formal/<block>/*_sva.sv``) are
bound into the units of this testbench, so every top-level test also checks
them in simulation. ``make test-top`` builds the testbench at the default
build, runs the tests of ``TOP_TESTS`` (``dv/top/unit.mk`` and the group
fragments ``dv/top/*.mk``), two at a time, and judges them against
``dv/top/known_failures.txt``. A line of that list names a test, or
``test@build`` for one build only, with its reason.
``make test-top-<name>`` runs one test and counts any failure.

Wipe probe
~~~~~~~~~~

``dv/top/rf_wipe_probe.sv`` reads the stores of the F and V contexts through
hierarchical references and reports for each whether it holds zero. The
testbench binds it into ``rf_falcon``:

.. code-block:: text

   bind rf_falcon rf_wipe_probe #(.CFG(CFG)) u_wipe_probe (.clk(clk));

Scanning the memories in every cycle would slow every test, so the flags are
refreshed only while the probe's variable ``sample`` is set. The work memory
and NTT flags combine a per-bank scan and follow their stores two cycles
behind, and the other flags one cycle behind. A test sets
``u_dut.u_wipe_probe.sample``, waits three cycles and reads the flags. The
probe reads the flop model of the RAM wrappers and does not build with
``RF_ASAP7_MACROS``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Signal
     - High when
   * - ``work_memory_zero``
     - Every row of every bank of the rf_fft work memory is zero.
   * - ``ntt_f_zero``
     - All 4 x 2^MAX_LOGN coefficients of the F partition of the NTT memory,
       the input and read registers of its four banks, the load and norm
       registers of the F port, the done record of context F, the F
       accumulator, norm, chain and power registers of the NTT core, and the
       operand and lane registers that the core shares with context V are
       zero. The shared registers are zero only while the core is idle, so
       the flag is read where no VERIFY runs.
   * - ``ntt_v_zero``
     - All 4 x 2^MAX_LOGN coefficients of the V partition are zero.
   * - ``sponge0_zero``, ``sponge1_zero``, ``sponge2_zero``
     - The 1,600-bit state, the byte queue, the output and coefficient FIFOs
       and the hash-to-point reduction stages of that sponge are zero.
   * - ``tree_stack_zero``
     - Every frame of the ffSampling stack in rf_tree is zero.
   * - ``leaf_registers_zero``
     - The operand, butterfly and result registers of the leaf engine in
       rf_tree are zero.
   * - ``tape_buffer_zero``
     - The tape record buffer of rf_sampz and the record FIFO of sponge 0 are
       zero.
   * - ``sampler_registers_zero``
     - Both centers of the pair in rf_sampz, with their floor and float
       values, the leaf value and both accepted offsets are zero.
   * - ``fp_pipes_zero``
     - Every stage register of the adders, multipliers and delay lines of
       each FP pipe, and the registers of the divider and converter in
       rf_fpu, are zero.
   * - ``fft_registers_zero``
     - The row buffers of the feed and operand FIFOs, the region write FIFO,
       the held divider request, the write-back, delayed and half rows, the
       leaf response register, and the sum register and adder stages of the
       feeder of rf_fft are zero.
   * - ``norm_zero``
     - The squared-norm accumulator of rf_sign, its square and magnitude
       stages and its flags are zero.
   * - ``sampler_lanes_zero``
     - The adder and multiplier registers of every sampler lane and the
       Horner result registers are zero.
   * - ``flow_registers_zero``
     - The public-key row and the key-image gearbox of rf_keyx, its leaf
       registers, and the saved sponge state of rf_sign are zero.
   * - ``dma_read_buffer_zero``
     - The data of the F client read buffer of rf_dma (store, head, hold and
       both skid registers) and of the shared R skid register, while it
       holds a beat, are zero.
   * - ``all_zero``
     - Every flag above is high.

After an aborted F job, or one cut off by a ``ZEROIZE``, every flag but
``ntt_v_zero`` and ``sponge1_zero`` must be high once the completion entry has
been written, unless a VERIFY is running. After any other F job the same
flags must be high once context F has finished its wipe, and at the
completion entry of a ``ZEROIZE`` of the job's key issued during that wipe. After an aborted ``VERIFY``,
``ntt_v_zero`` and ``sponge1_zero`` must be high. After a bus fault,
``all_zero`` must be high within the bound of Interface, section Bus
timeout.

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
       key-region and constant operands. The key generation passes at logn 1
       to 10, each with its ``done.flag``: the binary64 stream with signed
       zeros, infinities and NaN payloads, divisions by zero, the rounding of
       factors on both sides of and exactly at 2^31 - 1 in either half, with
       infinities and NaN, Gram-Schmidt sums of candidates on either side of ``GS_BOUND``
       compared at, just above and just below the sum, and one reduction step
       issued back to back. The flag of one pass is not carried to the next,
       and a flush during a sum is followed by the sum again. Dependent passes back to back,
       leaf-port traffic during a logn 10 FFT, also leaf reads back to back
       of which some must wait long enough to be granted ahead of the pass
       reads, a flush in mid-pass, a flush while key-region reads are
       outstanding, whose late responses must be dropped, and a cycle limit
       on the logn 10 FFT.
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
     - The model image of page 0 and random values of every page 1 field
       written through the window in shuffled order and read back, the
       per-logn scalar views of the F and V sides and the keygen view for
       every logn, the exponent, CDT and base key tables, and random twiddle,
       prime and schedule lookups on every lane, answered two cycles after
       the request, with the lock held. A locked window refuses reads and
       writes on both pages and keeps its contents, a rewritten table or
       prime word keeps its neighbours, bits outside a page 1 field and
       words outside its tables read as zero, and every accepted write
       clears ``CONST_VALID`` and requests the region wipe. The test runs
       again on a build of ``MAX_LOGN`` 9 with that build's image. On both
       builds the page 0 words outside every item (word 511, the first word
       after each NTT table, word 2560, the unused words among the scalars
       and a random spread up to word 4095) read as zero before and after a
       write of 0x00005A5A, and every NTT twiddle keeps its value. At
       ``MAX_LOGN`` 9 every word from 1024 to 1535 and from 2048 to 2559,
       which the model image also writes, must read as zero after the load.
     - passes
   * - ``rf_sampz``
     - ``test-sampz-fp``
     - The sampler's binary64 add, subtract and multiply on 60,000 vectors
       against the host's IEEE double arithmetic.
     - passes
   * - ``rf_sampz``
     - ``test-sampz``
     - Pairs against ``rfmodel.sampler``, cross-checked with a plain SamplerZ
       written from Arithmetic and operation order. There are 300 random
       pairs, centers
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
       address and client, and nothing is issued afterwards. The fault
       warning ``fault_due`` must rise exactly one cycle before ``fault_valid``,
       stay high until reset and never rise in the error-free traffic. Write cancels
       with sparse client data and behind a stalled WREADY, where every beat
       first presented a cycle or more after the cancel must be zero. A
       command in the first cycle after reset. Run once with a slave that holds WREADY until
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
       arbitration model, a full completion ring with the FIFO full and a
       finished job held in its context, a completion write error, reset in
       mid-traffic and a hung descriptor read. No dispatch before the entry of
       the previous job of the queue enters the completion FIFO, and at least
       one dispatch in that same cycle. A write and a read of one
       register at 300 offsets, where the read must return the old value up
       to the later write handshake and the new one after it. LOAD_KEYs held
       by a ZEROIZE of a region they overwrite while other F jobs go ahead,
       and a LOAD_KEY of slot 3, a KEYGEN of slot 5 and a LOAD_KEY of half 2,
       which name no region, dispatched while that ZEROIZE holds slot 1, the
       completion writer turnaround of at most 6 cycles, a completion
       address that waits behind another client's address held on AW
       following in the cycle after that address's handshake, and head-buffer
       aborts entering the FIFO no earlier than ta. Completion writes whose
       beat waits behind the write data of the F client, and bus faults on a
       completion write, a V read and an F write, each of which must name the
       queue and index of its owner. After a final reset, the reset values of
       ``KEYGEN_LIMIT`` and ``CONST_PAGE``, a ``KEYGEN_LIMIT`` write that
       leaves ``RESTART_LIMIT`` alone, and window accesses on page 1 that reach
       the page 1 words, leave page 0 unchanged and are refused with dispatch
       enabled, while a ``CONST_PAGE`` write keeps ``CONST_VALID``. Run with
       both slaves of ``test-dma``.
     - passes
   * - ``rf_seq``
     - ``seq_unit``
     - ``rf_seq`` with stand-ins for the F flow, DMA, sponge and NTT, at
       MAX_LOGN 9 and two slots. The wipe after reset, INVALID descriptors
       that make no access, LOAD_KEY and SIGN through the key regions, a
       MAX_LOGN key across both regions, ZEROIZE and abort during LOAD_KEY and
       SIGN, a LOAD_KEY offered in the cycle a ZEROIZE of its region is taken
       (refused, and held until the ZEROIZE's entry leaves the context), a
       LOAD_KEY of slot 3, which names no region, taken in the cycle a ZEROIZE
       of slot 1 is taken and completing ``INVALID``, a failed key check,
       VERIFY operands and statuses, a VERIFY abort in mid-message (no DMA
       command after the abort, completion within 100 cycles, all four
       quarters of the partition cleared), a constant write that empties
       every region, reset in mid-traffic, and a bus fault during
       a VERIFY (no completion, partition cleared, sponge 1 flushed, context
       held until reset). A ZEROIZE sent 0 to 7 cycles after the last row of
       a LOAD_KEY's first wipe, so that one claim lands as the wipe ends and
       cuts the job before the F flow starts. VERIFY aborts whose first
       message beat with a slave error is held by the sponge until the abort
       arrives and is then taken during the drain (``ABORTED``). A bus fault
       during the first wipe of a LOAD_KEY, after which the job neither
       starts nor completes. A VERIFY entry held behind a ZEROIZE entry that
       the completion port does not take, and constant writes, one of them
       in the cycle in which a background wipe of an earlier write starts,
       after which every region is empty and zero.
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
       ``rf_ntt``, ``rf_dma`` and ``rf_const`` at logn 2, 3 and 4, with the
       TRNG stalling at random. LOAD_KEY region rows and SIGN_DET and SIGN
       signatures against the model, an empty message, LIMIT at
       ``RESTART_LIMIT`` 1, a key with a wrong G, a key whose leaves are out
       of range, aborts of LOAD_KEY (also during the key read) and SIGN_DET,
       and slave errors on the key read, the message read and the signature
       write, each followed by a clean job. Two SIGN_DET jobs run on region
       rows that the testbench changes before the job and restores after it,
       with the outcome the model gives for the changed key: the basis times
       2^12 ends in LIMIT, and NTT(h) plus 6,144 at every point fails the
       verify-after-sign. The rows are changed in the flop model of the
       region RAM, so the test does not build with ``RF_ASAP7_MACROS``. Every
       F job must leave its sponges cleared, and sponges 0 and 2 must
       already hold zero in the cycle ``rf_keyx`` or ``rf_sign`` reports done,
       before the context wipe starts.
     - passes
   * - ``rf_ntru``
     - ``test-ntru``
     - At logn 2 to 8, the forward and inverse NTT, pointwise product and
       scale and their round trip on eight primes (six random primes,
       p_0 = 2147473409 and 12289), with operands 0, 1, p - 1 and random.
       4,000 random lane operations in all four modes, with every Montgomery
       product checked by a bound checker (y R = a b mod p). The twiddle build
       against powers of the root, over a table first loaded with garbage,
       and a forward NTT on the built table. Residues of W = 1, 2 and 5 words
       (12 at logn 2) with the extremes -2^(31W-1), 2^(31W-1) - 1, 0, +-1 and
       +-p. The CRT at K = 1, 2 and 3 primes (12 at logn 2, 6 at logn 4),
       with the words of x mod P and the P vector checked after the last
       step, then the centering at the largest bound (all values fit, edges
       -2^B and 2^B - 1) and at a random bound with values over it (size
       flag set), in place and over its own residues. A flush in
       mid-operation at logn 8 and 2, and in the middle of a residue command
       at logn 8 with the cleared registers checked two cycles later and the
       command run again. The transforms and pointwise products at logn 1,
       and the inverse and pointwise products at logn 0. The field norm and
       lift pairings at logn 1 to 8, apart and in place, with the pairings
       checked in the generator against the norm and lift of polynomials
       evaluated directly up to logn 6. The approximation stream at logn 1 to
       8 for the word counts and bounds of the schedule at each degree and
       for W = 1, 2, 9, 10, 11 and 314 where they fit, with exact ties and
       near-ties of the rounding, a sticky bit below the three-word window,
       negative values with zero low words, the extremes and bit 31 set at
       random, each run with ready held high and again with ready dropped at
       random and in bursts of up to 24 cycles, every beat checked against
       ``rfmodel.keygen.approximate``, and a stream cut off by a flush and run again. The memory clear cut off by
       a flush (the top rows still hold their pattern) and then run whole,
       with every row read back as zero. The cycle count of every command
       against ``op_cycles``, for an approximation only when run with ready
       held high. ``NTRU_MSUB`` and ``NTRU_SUBSH`` (``cases_msub.py``) at
       logn 0 to 8 with the word counts, shifts and bounds of the first,
       middle and last reduction step of each depth of that degree at logn 9
       and 10: results inside the bound with the edges -2^B and 2^B - 1
       (also with k at full width and f narrowed where the bound leaves room),
       one coefficient just outside it, and y, k and f at full width (k up to
       2^31 - 1 in magnitude, both signs), where the product may leave the
       words of y. Degree 1 and 2 with 209 words, the shift 9,700 on 314
       words, operands on random rows, noise in the unused words of planes
       below degree 4 that must survive, and k read back unchanged. Flushes
       of an ``NTRU_MSUB`` in its setup (logn 0), its load of k (logn 5),
       its slots (logn 4) and its drain (logn 2), each with the cleared
       registers checked and followed by the operation run whole and an
       ``NTRU_SUBSH`` right after it. From ``cases_conv.py``, for each logn 2
       to 8 and each degree of its schedule up to 16 coefficients (commands
       at logn 0 to 4): the residues at the largest word count of the depth,
       and the CRT steps at the largest prime count with the centering at
       the bound of the depth (all values fit) and at a bound up to 70 bits
       lower with values over it (size flag set), on bases that are not
       multiples of four rows, in place and over their own residues, and a
       flush of a split residue chain at logn 0 in its segment rounds and at
       logn 1 in its fold, each followed by the whole command. Commands
       cut off by a flush in each of their first 40 cycles (48 for
       ``NTRU_MSUB``), each followed in the cycle after the flush by a
       command whose result is checked: a forward transform or a pointwise
       product at logn 4 followed by a pointwise product, residues at logn 4
       of one word and at logn 2 of five followed by the same residue, the
       centering at logn 4 over three primes followed by the same centering,
       and ``NTRU_MSUB`` at logn 2 followed by the same operation on a copy
       of y. In the first two cycles of the following command the read
       stages of the sequencers must hold zero. The cycle count of every
       command against ``op_cycles``. 2,296 operations.
       Expected values come from Python integers in the generator, which
       forms the prime list and the reduction steps again.
     - passes
   * - ``rf_ntru``
     - ``test-ntru-slow``
     - The checks of ``test-ntru`` at logn 9 and 10 (twiddle build, residues
       of 1 and 3 words, CRT of 2 and 3 primes with the centering), K = 40 at
       logn 2, K = 24 at logn 5, and the widest values of the schedule at
       logn 2: residues of 209 words and a CRT of 314 primes centered at
       B = 9706 (W = 314) over its own residues. The pairings and the
       approximations at logn 9 and 10 for the word counts of the schedule
       that fit the memory, and the memory clear. ``NTRU_MSUB`` at the first
       and last reduction step of degree 512 (logn 9 and 10) and 1024, within
       the bound and at full width, and ``NTRU_SUBSH``. The cases of
       ``cases_conv.py`` at the schedules of logn 9 and 10, up to residues of
       209 words at degree 1 and a CRT of 314 primes at degree 2. 2,956
       operations.
     - passes (``make test-slow``)
   * - ``rf_ntru_gcd``
     - ``test-ntru-gcd``
     - 392 cases at logn 2 to 8: random pairs with one odd input, common
       factors 3, 5, 7, 97, 2^31 - 1 and 2^61 - 1, both inputs even, both
       odd, 1 and 2, powers of two and the largest values. Expected values
       from Python ``pow(Rf, -1, Rg)`` and integer arithmetic, checked in the
       generator against the model's binary GCD (``rfmodel.keygen.bezout``)
       for every case with exactly one odd input. The cycle count of every
       case against ``gcd_latency``. A wipe, after which every RAM row and
       the datapath registers read back as zero and the wipe count is
       checked, and a kill at a random cycle at each logn followed by more
       jobs. One case of logn 2 is killed in each cycle of its run and one
       past its done, and after each kill it runs again from the next cycle
       and is checked in full, then is killed at the same point and wiped
       from the next cycle. The memory model drops the reads in flight on a
       kill, as ``rf_ntru_ctrl_rows`` does on a flush.
     - passes
   * - ``rf_ntru_gcd``
     - ``test-ntru-gcd-slow``
     - Logn 9 and 10, 16 fixed and 10 random cases each.
     - passes (``make test-slow``)
   * - ``rf_kgen_sample``
     - ``test-kgen-sample``
     - 129 candidates in 37 runs at logn 2 to 10, from keygen streams of
       ``rfmodel.keygen.Stream`` drawn as ``generate()`` draws them and from
       words written in the generator. Every coefficient of f and g read
       back through the read port or, for candidates started back to back,
       from the store RAM, and the reason of every candidate, against
       ``sample_poly`` and ``candidate_checks`` of the model. Runs with a
       stream that never stalls (16-byte beats, ``done_valid`` exactly
       2,055 cycles after the first word is taken in the cycle after the
       start) and with 30 % stalls and 8-byte beats mixed
       in, so that candidates end inside a beat. Each reason at least once
       (the generator fails otherwise), range failures from seeds searched at
       logn 2 and 3. Written words put r on both ends of every table
       interval and coefficients on plus and minus 2^(b-1) - 1 and
       2^(b-1) at logn 2 and 10, and a logn 10 candidate of squared norm
       16823 with the parity met is run at the bounds 16822 and 16823. A
       flush partway through a candidate at logn 2 and 10, and at logn 2 a
       flush in each cycle from 2,045 to 2,056 after the start of a steady
       candidate, which spans the take of its last word and its done. After
       every flush the unit must be idle with no store access and give no
       done. A wipe follows reset and every run, after which every store
       row, the RAM outputs and every register that held a sample or a stream
       word are zero, with the ``wipe_done`` count checked. The runs of logn 2 to 9 (105 candidates)
       then run again on a build of ``MAX_LOGN`` 9.
     - passes
   * - ``rf_kgen_check``
     - ``test-kgen-check``
     - 61 candidates in 16 runs at logn 2 to 8, each sampled by
       ``rf_kgen_sample`` from a keygen stream of ``rfmodel.keygen.Stream``
       and then checked by ``rf_kgen_check`` with the real ``rf_fft``,
       ``rf_fpu`` (two pipes) and ``rf_ntt``, whose twiddles, q and keygen
       scalars come from the model's constant images. The result of every
       candidate, whatever the sampler found, against ``gram_schmidt_sum``
       and ``is_invertible`` of the model, which the generator checks against
       ``candidate_checks`` where the sampler passes the candidate. Each
       result at every logn: seeds are searched for a pass and a
       Gram-Schmidt failure where the fixed seed lacks one, and for an
       invertibility failure at every logn. Words written in the generator
       leave in the store, at logn 2 and 8, an f whose NTT is zero only at
       its first output and one zero only at its last, both meeting the
       Gram-Schmidt bound, and f = g = 0, whose Gram-Schmidt norm is
       infinite (23 passes, 27 Gram-Schmidt and 11 invertibility failures in
       all). The cycle count of every check from the start
       handshake against the table of Architecture, section Candidate checks,
       plus one for a start on an odd cycle of ``rf_fft``, with the starts
       of a run placed on even and odd cycles in turn. For the first
       candidate of each run, a flush 20 cycles into the passes and one 3
       cycles into the NTT (or the passes, for a Gram-Schmidt failure),
       after which the unit must be idle with no request and its registers
       clear, with no ``done_valid`` in the next 80 cycles, then the check
       again from an odd cycle with the same result and count, and a wipe.
       The last candidate of each run is checked once more with the read
       port refusing about 40 % of cycles and context V of ``rf_ntt``
       running transforms of degree ``MAX_LOGN`` back to back, and must give
       the same result in no fewer cycles. Every register that held a
       coefficient is checked clear at ``done_valid``, and the unused ports
       of ``rf_fft`` and ``rf_ntt`` must stay quiet.
     - passes
   * - ``rf_kgen_check``
     - ``test-kgen-check-slow``
     - The checks of ``test-kgen-check`` on 10 candidates at logn 9 and 10
       (2 passes, 4 Gram-Schmidt and 4 invertibility failures, with the
       written candidates at logn 10), on 3 candidates of logn 9 on a build
       of ``MAX_LOGN`` 9 with the same counts, and on 39 candidates of logn
       2 to 10 (with the written ones of logn 2 and 8) on a build of
       ``FP_PIPES`` 1 with the counts of one pipe. The one-pipe count of a
       candidate of logn 9 that reaches the NTT was seen only from an odd
       start (14,233), so its even figure is that count less one.
     - passes (``make test-slow``)
   * - ``rf_kgen_image``
     - ``test-kgen-image``
     - 18 keys, two at each logn 2 to 10, from ``rfmodel.keygen.generate``
       with fixed seeds. The 2,048 stream words of the accepted candidate are
       sampled by ``rf_kgen_sample`` into its store (the sampler must pass
       them), and a model of the solver answers the read request with F and
       G of the key on ``small_out``. Every beat against the key source
       image of ``rfmodel.engine.key_image``, the bytes that ``LOAD_KEY``
       test cases write: all 128 data bits, ``bytes`` 16, ``err`` 0 and
       ``last`` on the final beat only, with exactly n/2 beats and one
       solver read per image. Each key is imaged twice, once with no stall
       and a cycle count of exactly 4n + 6 from the start handshake to the
       last beat, and once with the consumer ready in about 60 % of cycles,
       the store port in about 60 %, the solver read taken in about 50 % and
       F and G offered in about 70 %. For the first key of each logn, a
       flush 5 cycles into the store reads and one after the solver stream
       has started, after which the unit must be idle with no request or
       beat and its registers clear, with no beat in the next 20 cycles,
       then a steady image, a wipe (``wipe_done`` in the next cycle,
       registers clear) and a stalled image. Every register that held a
       coefficient is checked clear after the last beat of every image. The
       16 keys of logn 2 to 9 then run again on a build of ``MAX_LOGN`` 9.
     - passes
   * - ``rf_ntru_babai``
     - ``test-ntru-babai``
     - The reduction of every depth of logn 2 to 8 of a key the model
       generates, with f_d, g_d and the lifted F and G of the model's solve. Stand-ins of the op engine and of
       ``rf_fft`` check every field of every core command and pass, stream
       the model's approximations and factors, and write the model's F and G
       after each MSUB. Every trace is checked, with the k planes and the
       W_(t+1) planes of F and G read from memory three cycles later, and the
       result and word count of the completion. Rejects: F lifted with
       2^(B_0 - 2) added (size, logn 2 to 8), f = g = 0 (NaN factors,
       reduction) and f = 1, g = 0 with F at 2^(B_0 - 1) - 1 at the depth of
       the largest lo (factors beyond 2^31, reduction, logn 4 to 8). The
       stand-ins hold back a quarter of the pass requests, factor rows and
       factor beats at random. Four runs are cut off by a flush (in the
       prologue and inside the steps of logn 8 depths 7 and 0 and logn 6
       depth 0), after which the unit must issue nothing and complete nothing
       for 200 cycles, and each is followed by the whole case. 62 runs.
       The case of logn 2 and depth 1 is then flushed after each count of
       1 to 1,010 cycles from its start, which covers its whole run, and
       each time runs again from the cycle after the flush with every check
       above.
     - passes
   * - ``rf_ntru_babai``
     - ``test-ntru-babai-units``
     - The same 62 runs, without holding back, on ``rf_ntru_core``
       (``NTRU_APPROX``, ``NTRU_MSUB``), ``rf_fft`` and ``rf_fpu`` with the
       twiddle table of the model. Every approximation beat, every factor,
       every pass flag, the k planes and F and G after every step are checked
       against the model. A case run again after a flush must take the same
       count from the start handshake to the completion as before, whatever
       the parity of its start cycle. The cycles of each step and the excess of each
       approximation over ``op_cycles`` are printed.
     - passes
   * - ``rf_ntru_babai``
     - ``test-ntru-babai-slow``
     - The checks of ``test-ntru-babai-units`` at every depth of logn 9 and
       10, with the size, NaN and range rejects. At logn 10 the perturbed F of
       depth 9 gives factors out of range at step 10 instead of a size
       reject. 25 runs.
     - passes (``make test-slow``)
   * - ``rf_ntru_ctrl``
     - ``test-ntru-ctrl``
     - Two keys a logn at logn 2 to 7 from ``rfmodel.keygen``, f and g fed
       with random gaps for one key of each logn, on stand-ins of the core,
       ``rf_ntru_gcd`` and ``rf_ntru_babai`` that keep ``op_cycles``,
       ``gcd_latency`` and a fixed reduction time and log every command, row
       write, row job, start and trace pulse. ``ctrl_check.py`` replays the
       log on a model of the solver memory with the operations as
       documented (transforms by direct evaluation, pairings, residues, CRT
       steps, centering, multiply-subtract), the gcd by
       ``rfmodel.keygen.bezout`` and each reduction by
       ``rfmodel.keygen.reduce``. It checks the twiddle table under every
       transform, the prime, constant and product vector of every CRT step,
       the scale of every inverse transform and the schedule fields of every
       reduction start, and compares every traced value, the result and the
       final F and G with ``rfmodel.keygen.solve``. The controller asserts
       its cycle counts against the stand-ins. Two reads of F and G with a
       random ready and a wipe follow each solve. A third key of each logn
       is cut off by a flush at a random cycle of its first 4,000 after the
       intake, after which the controller and the stand-ins must stay idle
       for 20 cycles and a wipe must complete. One more key at logn 2 and 4
       is solved again 14 times and cut off by a flush in the cycle of the
       first scale product issued in ``ST_D_TWID`` or ``ST_L_TWID``, or 1 to 6
       cycles after it, so that every cycle of ``MONT_LATENCY`` with the
       product in flight is cut, with the same checks after the flush. One
       more key at logn 2 and 3 is solved again and cut off by a flush in the
       issue cycle of each command of the controller in turn, and in the cycle
       after it. A key at logn 4 is cut off in each cycle of the schedule
       fetch of ``ST_D_SCHED``, ``ST_G_SCHED`` and ``ST_A_SCHED`` and followed
       at once by a solve of another logn, and three wipes are cut off in
       their first, second and middle cycle. Like the core, the stand-in core
       takes no command in a flush cycle, and the stand-in schedule store
       answers for the logn held at the request. It reads rows back as zero, so the copies of F and G are
       replayed from the logged job and the range check always passes in
       this test.
     - passes
   * - ``rf_ntru_ctrl``
     - ``test-ntru-ctrl-max9``
     - The build of ``MAX_LOGN`` 9, one key each at logn 2, 5 and 9, with
       the checks of ``test-ntru-ctrl``, the 14 cut-off solves of a key at
       logn 2 and no other flush, and the wipe length of that build.
     - passes
   * - ``rf_ntru_ctrl``
     - ``test-ntru-ctrl-slow``
     - One key each at logn 8, 9 and 10, with the checks of
       ``test-ntru-ctrl`` and no flush.
     - passes (``make test-slow``)
   * - ``rf_ntru`` (solver top)
     - ``test-ntru-solve``
     - Keys that solve at logn 2 to 8, the rejections for ``gcd`` and
       ``FG range`` at logn 2, a ``size`` rejection in the descent from
       crafted inputs and a ``reduction`` rejection at logn 8, with every
       value of the solve, the result, F and G, a flush, the wipe and the
       phase cycle counts (Solve testbench below).
     - passes
   * - ``rf_ntru`` (solver top)
     - ``test-ntru-solve-slow``
     - One key each at logn 9 and 10, a ``reduction`` rejection at logn 9,
       and the rejections for ``gcd`` and ``reduction`` at logn 10, with the
       checks of ``test-ntru-solve``.
     - passes (``make test-slow``)

``test-ntru-slow`` and ``test-ntru-gcd-slow`` run in ``make test-slow``,
because their expected values and runs take longer. Both passed on the
current tree. Only the default build (``MAX_LOGN`` 10) of ``rf_ntru`` and
``rf_ntru_gcd`` is simulated. The test keys of the other testbenches still
come from the unchanged generator ``rfmodel.ntru``.
``test-kgen-check-slow`` runs in ``make test-slow`` as well, because its
checks of logn 10 take about 25,000 cycles each.
The ``KEYGEN`` job itself is modelled by ``rfmodel.keygen``, which follows
doc/falcon_math.rst, and ``model-test`` checks it (row ``rfmodel`` above).

Two further targets are outside ``make test`` and have no result recorded
here. ``test-fctx-small`` runs the jobs of ``test-fctx`` on the smallest build
(one lane, one pipe, one slot, MAX_LOGN 9). ``perf-fctx`` runs them with keys of
logn 9 and 10 for cycle figures and takes minutes.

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

Crafted centers
~~~~~~~~~~~~~~~

The crafted-center test in ``dv/unit/centers`` drives the F context as
``test-fctx`` does and exercises SamplerZ at the centers where a rounding
difference between two signings of one message can reveal the key ("Do Not
Disturb a Sleeping Falcon", Sections 4.3 and 5.1). These are the two calls of
the first pair in walk order and the two calls of the last pair. Each SIGN_DET
job replaces the target in the work memory with a crafted one, which puts both
centers of one of these pairs 3 ulps or 1 ulp below an integer, on an integer,
1 ulp or 3 ulps above an integer, or on a half-integer. A key of each logn gets
twelve such jobs after its LOAD_KEY.

``gen_centers.py`` takes the target of a message from ``rfmodel`` and moves it
by e B^-1, where B is the basis of the key and no coefficient of e exceeds 0.4.
The rounded t B is unchanged, so verify-after-sign still holds for the hashed
c. The centers of the first pair are coefficients n/2 - 1 and n - 1 of t1.
Those of the last pair move with the projections of the shift of t B on (g, -f)
and x^(n/2) (g, -f), as long as the other samples stay the same. Single entries
of t0 or t1 are then moved by a few ulps until the forward computation of
``rfmodel`` gives exactly the wanted centers. Messages are tried in order, and
the generator fails when no message reaches a relation. The first message that
works for each case is stored in the generator as the start of its search. The
generator prints the wanted and the reached relation of every crafted call.

From the start of each SIGN_DET the testbench watches the t0 and t1 entries of
the work memory. In the cycle in which an entry first holds the model's value,
the testbench writes the crafted value into the RAM model, before any later pass
can read it. No idle cycle lies between the target passes and the copies for the
walker, so the value cannot be placed at a fixed point of the job. An entry that
never holds the model's value is an error, which also checks the engine's
target. The testbench follows the bank map of ``rf_fft_mem`` and the flop model
of ``rf_ram_sp``, so it does not build with ``RF_ASAP7_MACROS``. Every pair at
the sampler port (both centers, the leaf, both results and the round count), the
status, the restart count and the signature must equal the model.

.. list-table::
   :header-rows: 1
   :widths: 22 30 14 34

   * - Target
     - Builds
     - logn
     - Status
   * - ``test-centers``
     - 1, 2 and 4 lanes, each at 1 and 2 pipes
     - 2 and 3
     - passes
   * - ``test-centers-full``
     - The same six builds
     - 2, 3 and 9
     - Outside ``make test``, no result recorded

A build with its logn 2 and 3 run took up to 102 seconds under a load of 15 to
20 on eight cores, and ``make test-centers`` took 3 to 8.5 minutes for the six
builds, depending on how much of each earlier build Verilator could reuse. The
logn 9 runs of ``make test-centers-full`` took 78 to 149 seconds per build.

Solve testbench
~~~~~~~~~~~~~~~

The solve testbench in ``dv/unit/ntru_solve`` runs whole NTRU solves on the
solver top ``rf_ntru``. The pass port of ``rf_ntru`` drives an ``rf_fft``
directly, as the F pass arbitration connects them, with an ``rf_fpu`` on its
pipes. The approximation stream goes into the binary64 input of ``rf_fft``,
and the coefficient output of ``rf_fft`` returns the rounded factors k. A
model of ``rf_const`` serves the prime table, the schedule rows of the solve's
logn and the FFT twiddles from files that ``gen_cases.py`` writes from the
model's constant image. Every read returns its row two cycles after the
request, and the ports carry all ones in every other cycle. A request to the
key region port of ``rf_fft`` is an error.

``gen_cases.py`` draws candidates as ``KEYGEN`` draws them, with the keygen
stream, the base key table and the candidate checks of ``rfmodel.keygen``,
from fixed seeds. Each candidate that passes the checks is solved by
``rfmodel.keygen.solve`` with a kept trace. For a key the generator takes the
accepted candidate of a ``KEYGEN`` stream and every candidate of that stream
rejected inside the solve. It checks that the key equals the one of
``rfmodel.keygen.generate`` and that f G - g F = q, with a schoolbook
negacyclic product of its own. The rejections inside the solve were found by the
generator's ``--search`` option, and their seed and candidate index are kept
in the generator, which fails when the model gives another reason for them.

The testbench sends the solve command and f and g with random gaps between
the beats. At every trace pulse it reads the traced planes from the solver
memory three cycles later, through the flop model of the four banks, and
compares them with the model's values of that depth and step.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Trace
     - Words
     - Model value
   * - ``TRACE_FG``
     - f, g words of the depth
     - f_d and g_d, at every pulse of the depth (the descent runs again
       before each depth of the ascent). All 32 bits of every word.
   * - ``TRACE_FG_TOP``
     - F, G words of depth logn
     - F = q v and G = q u. Every depth from 1 to logn must have been traced
       before.
   * - ``TRACE_LIFT``
     - lifted words
     - F and G of the depth after the lift. All 32 bits of every word.
   * - ``TRACE_K``
     - 2
     - k of the step, one polynomial, ``base_f`` equal to ``base_g``
   * - ``TRACE_STEP``
     - W_(t+1)
     - F and G after step t

Bits 30 to 0 of each word are compared, and bit 31 as well where the value
comes from ``NTRU_CENTER``, which writes 0 into it in the lower words and the
sign in the top word. A value that fails its bound is compared as its
truncation to the traced words. Pulses other than ``TRACE_FG`` must follow the
order of the model: ``TRACE_FG_TOP``, then for each depth of the ascent
``TRACE_LIFT`` and ``TRACE_K`` and ``TRACE_STEP`` of each step from step 0.
``trace.words`` must equal the word count of the table. A ``size`` rejection
may end the trace with the value that failed or without it, and a
``reduction`` rejection may trace the factors of the step that failed, which
are not compared. The testbench reads the flop model of the banks, so it does
not build with ``RF_ASAP7_MACROS``.

After the completion the testbench checks the result code and the tag, reads
F and G twice with random gaps on ``small_out_ready`` and compares them with
the model, and then starts a wipe. Every row of the solver memory must read
zero after ``wipe_done``, and every wipe must take the same number of cycles.
Before the first case of
each logn the testbench runs that case once and flushes the solver and
``rf_fft`` 1 to 400 cycles after the last beat of g. The solver must be idle
with ``solve_ready`` high in the cycle after the flush and must raise no
completion, request, stream beat or trace pulse in the 40 cycles after it.
A wipe follows, and the case then runs in full.

The testbench times the phases of each solve from the last beat of g, using
the trace pulses as marks: ``descent`` up to the first ``TRACE_FG`` of depth
logn, ``gcd`` up to ``TRACE_FG_TOP``, ``lift_d`` up to ``TRACE_LIFT`` of depth
d, ``reduce_d`` up to the ``TRACE_STEP`` of the last step of depth d,
``final`` up to the completion, and ``solve`` for the whole. A phase that a
rejection cuts short is not timed, and a solve that ends at the gcd is timed
whole as ``gcd_end``. Each phase must take the same number of cycles in every
solve of a logn. The phases of the controller must also equal the counts of
Architecture, section Solve cycles: ``descent``, ``gcd``, the first lift
``lift_(logn-1)`` and ``final`` from its table, and ``gcd_end`` and the wipe
from its text, which the generator reads from the document, and every other
``lift_d`` from its formula, 4 + ``move_cycles`` + ``descent_cycles`` +
``lift_cycles`` of ``rf_ntru_solve_pkg``, which the testbench calls. That
section leaves 1 or 2 alignment cycles out of the descent and of a solve that
ends at the gcd, so ``descent`` and ``gcd_end`` must exceed their counts by 1
or 2, and ``solve`` is compared between solves without those cycles. A
controller phase without a documented count is an error. ``rf_ntru_babai``
states no count for a whole depth, so ``reduce_d`` and ``solve`` are only
checked for being the same in every solve. The wipe must take the documented
count from the cycle in which ``wipe`` is sampled high to ``wipe_done``.
The testbench prints the counts of every phase per logn.

``test-ntru-solve`` simulated about 2.0 million cycles in 85 to 102 s and
``test-ntru-solve-slow`` about 13 million in 607 to 705 s, on a machine shared
with other runs. A whole solve took 758,017 cycles at logn 8, 2,078,134 at
logn 9 and 6,475,749 at logn 10, from the last beat of g to the completion.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Target
     - logn
     - Cases
   * - ``test-ntru-solve``
     - 2 to 8
     - Two keys a logn up to 6 and one at 7 and 8, a ``gcd`` and an
       ``FG range`` rejection at logn 2, a ``reduction`` rejection at logn 8,
       and a ``size`` rejection in the descent at logn 2 from crafted inputs
       (f = 30000, -30000, 30000, 1 and g = 20000, 1, -20000, 20000)
   * - ``test-ntru-solve-slow``
     - 9 and 10
     - One key a logn, a ``reduction`` rejection at logn 9, and a ``gcd``
       and a ``reduction`` rejection at logn 10

No drawn candidate was rejected for ``size`` anywhere in the solve, in
20,000 candidates that passed the checks at each of logn 2, 3 and 4 and 400
at each of logn 5 to 10, so the bound of F and G at depth logn and the bounds
after a reduction step are never exceeded in these tests. The crafted case
reaches only the bound of the descent. Random f and g with coefficients of up
to 6 to 9 bits, 3,000 pairs for each width at logn 2 and at logn 3, were
rejected by the model for ``size`` only in the descent. F and G of depth logn
cannot leave their bound once the descent has passed, because 0 <= u < Rg
and the magnitude of v is at most Rf, so the magnitudes of q u and q v stay
below 2^(hi + 14). In the same candidates a
``reduction`` rejection was found at logn 8, 9 and 10 only. A ``gcd``
rejection was found at every logn, and the one of logn 2 is used.

Top-level tests
---------------

The tests below run on ``rf_falcon`` at the default build with keys of logn 2
and 3, through ``make test-top``. DR numbers refer to Design review.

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
       fetch complete ABORTED, or normally for a job whose entry was
       formed before the abort reached it, which requires its last response
       by t0 + 2. The descriptor aborted in the head buffer waits until ta in
       its ``cycles`` field, and its entry write starts 4 to 7 cycles after
       ta. A ZEROIZE aborted twice in the head buffer and once in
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
       report at least that wait in ``cycles``. The jobs are posted once the
       wipe of context F after the last LOAD_KEY is over.
     - passes
   * - ``bus_timeout``
     - DR-4. A stall on AR and R of a key read and on AW, W and B of a
       signature write and of a completion write. The fault is raised within
       the window after ``DMA_TIMEOUT`` with its channel, queue, index and
       address, ``STATUS.FAULT`` stays set, and no descriptor is fetched and
       no completion written afterwards.
     - passes
   * - ``wipe_after_jobs``
     - A LOAD_KEY, a SIGN_DET and a SIGN at logn 2 and 3, each followed by
       the wipe probe once context F is free, and each again with a ZEROIZE
       of its key posted as its entry is written, checked at the ZEROIZE's
       entry. The wipe after each of the first six jobs must last exactly
       what Interface, section Wipe after a job, states for the build,
       counted from the
       hand-over of the entry to the first cycle in which context F is
       free. Two SIGN and two SIGN_DET jobs back to back in one queue are
       compared with the model. ``wipe_after_jobs_logn9`` does the same at
       logn 9 in ``make test-full``. On a build with one key slot the
       second key goes to half 1 of slot 0.
     - passes (32 jobs, 166,444 cycles, every wipe 1,042 cycles, ``make
       test-top-wipe_after_jobs``). On the corner builds it passed with
       every wipe 1,042 cycles at 4, 2, 3, 10 and 530 cycles at 1, 1, 1, 9
       and 4, 1, 4, 9 (``make test-top-wipe-<build>``) on the RTL before the
       NTT memory request registers. ``wipe_after_jobs_logn9`` passed (16
       jobs, 1,956,540 cycles) on the RTL before the wipe after reset and has
       not run on the current RTL.
   * - ``reset_wipe``
     - A logn 3 SIGN cut by ``rst_n`` halfway through ffSampling, timed by
       the ffSampling run of a SIGN_DET before it, and a SIGN whose entry is
       written and whose wipe is then cut by ``rst_n`` 2^(MAX_LOGN-1) cycles
       after the entry left context F. A VERIFY before each cut leaves words
       in the V partition. At the cut the probe must find the work memory and
       both NTT partitions not zero (the V partition only for the cut wipe),
       and three cycles after ``WIPE_DONE`` rises every probed store must
       read zero. ``WIPE_DONE`` must rise exactly the stated
       2^(MAX_LOGN+1) + 6 cycles after ``rst_n`` rises. A LOAD_KEY and a
       SIGN after each reset must match the model. ``reset_wipe_logn9``
       does the same at logn 9 in ``make test-full``.
     - passes (10 jobs, 84,134 cycles, ``WIPE_DONE`` 2,054 cycles after
       ``rst_n`` rose at both cuts, ``make test-top-reset_wipe``). On the
       corner builds it passes with 2,054 cycles at 4, 2, 3, 10 and 1,030
       cycles at 1, 1, 1, 9 and 4, 1, 4, 9 (``make
       test-top-wipe-<build>``) on the RTL before the NTT memory request
       registers. ``reset_wipe_logn9`` passed (10 jobs, 1,168,415 cycles)
       when the wipe after reset was added and has not run on the current
       RTL.
   * - ``abort_during_f_wipe``
     - DR-15. A logn 3 LOAD_KEY, SIGN_DET and SIGN each end normally and are
       aborted while context F wipes after them, once 4 cycles and once 515
       cycles after the entry is handed over. The completion write is held on
       AW until t0 + 3, so the abort lies inside the queue window and is not
       dropped. Each entry must carry the model's status, the context must
       still be wiping at t0 + 2, the wipe probe must find every store of the
       F row zero once the context is free, and a SIGN_DET after each job
       must match the model.
     - passes
   * - ``idle_during_wipe``
     - DR-17. ``STATUS`` is read back to back, about every 4 cycles, from the
       completion of a logn 3 LOAD_KEY, SIGN and SIGN_DET until a read falls
       in the cycle after context F is free again or later. Each read is
       judged by the cycle after its AR handshake. Every read before that
       cycle must return ``IDLE`` clear and the first read from it on must
       return ``IDLE`` set. Then AW of the completion write of a ZEROIZE in
       queue 1 stalls until a bus timeout of 200 cycles, and ``STATUS`` is
       read as in the bus-timeout tests of `Fault injection and combined
       events`_, with one read placed on cycle E + 2^MAX_LOGN + 22. Every
       read must return ``FAULT`` set, ``IDLE`` must be clear before that
       cycle and set from it on although the write stays outstanding, and
       context F must be seen wiping after the fault.
     - passes (4 jobs, 60,875 cycles, ``make test-top-idle_during_wipe``).
       The first read with ``IDLE`` set fell 1 to 3 cycles after context F
       was free. After the fault the read placed on E + 1,046 returned
       ``IDLE`` set, and every read before it returned it clear.
   * - ``fault_during_trng_wait``
     - DR-21. A logn 3 SIGN waits for TRNG words with ``trng_valid`` low, and
       AW of the completion write of a ZEROIZE in queue 1 stalls until the
       bus timeout of 200 cycles. The TRNG offers a word in every cycle from
       2 cycles before the count is due to expire. The expiry is taken as the
       first cycle of ``m_axi_awvalid`` for the write plus ``DMA_TIMEOUT``,
       with AW waiting from then up to the fault. No word may be taken in or
       after the expiry cycle, and one must be taken in the cycle before it.
       The SIGN may take at most 13 words and writes no entry, and ``FAULT``
       names the completion write. The SIGN took 2 words, the last in the
       cycle before the expiry, and ``irq`` rose 2 cycles after the expiry
       (``make test-top-fault_during_trng_wait``). On a scratch copy whose
       rf_fctx ignored the fault warning, the test failed on 3 words taken
       from the expiry cycle to the cycle ``irq`` rose.
     - passes
   * - ``tape_flush_between_jobs``
     - DR-2. At logn 2 and 3, a SIGN_DET, then a SIGN and a SIGN_DET of the
       same message posted together in one queue, then a SIGN aborted
       halfway through its ffSampling with a SIGN_DET behind it. The abort is
       timed by the ffSampling run of the job before, and ffSampling must
       still run at t0 + 2. Every SIGN_DET must equal the model, the aborted
       SIGN must return ABORTED, and 13 TRNG words are taken per SIGN. The
       corner builds of ``make test-slow`` run it too and compare its
       SIGN_DET signatures (see `Builds, degrees and corner cases`_).
     - passes at the default build (12 jobs, 92,802 cycles, ``make
       test-top-tape_flush_between_jobs``) and on the three corner builds,
       with its 24 SIGN_DET signatures identical over the four builds
       (``make test-slow``)
   * - ``verify_over_bound_across_sign_end``
     - DR-20. At logn 3 and 2, a SIGN and an over-bound VERIFY each timed
       alone, then twice a SIGN whose TRNG words need no norm restart, with
       eight VERIFY jobs posted in another queue. The VERIFY signature has
       a squared norm 4 to 5 percent above the bound. The stream is posted
       from the end of ffSampling so that its first VERIFY writes its entry
       before the SIGN hands its entry over, its last after the F wipe has
       ended, and at least one during the wipe. Every VERIFY must return
       VERIFY_FAIL, and a model signature then returns OK.
     - passes (44 jobs, 86,470 cycles, ``make
       test-top-verify_over_bound_across_sign_end``). The completion writes
       of the four streams fell from 429 cycles before the SIGN's handover
       to 3,276 after it, with two or three of each stream during the wipe
       of 1,042 cycles.
   * - ``zeroize_during_load_key``
     - DR-6. A ZEROIZE of the region of a logn 2 and a logn 3 LOAD_KEY from
       another queue, timed from the LOAD_KEY's arrival to land in its first
       wipe and from the cycle ``rf_fctx`` takes it to land at 20, 50 and
       80 % of its expansion (the expansion of a reference LOAD_KEY). The
       LOAD_KEY must complete ABORTED within the stop bounds of a LOAD_KEY
       cut by a ZEROIZE, with every F store zero at its entry, which must be
       written before the ZEROIZE's OK entry. A SIGN_DET queued behind the
       ZEROIZE and a SIGN after it return INVALID. The same in the first wipe
       of a logn 10 LOAD_KEY into half 0 of a slot whose half 1 held a logn 2
       key, after which half 1 must be empty (ZEROIZE OK, SIGN_DET and SIGN
       INVALID). A ZEROIZE of another region dispatched in the first wipe of
       a LOAD_KEY completes OK, and the LOAD_KEY loads a key that signs.
     - passes (75 jobs, 262,214 cycles)
   * - ``zeroize_after_rejected_key``
     - DR-19. LOAD_KEY of keys that fail the check on f, the NTRU equation
       and the leaf range, at logn 2 and 3, each followed by a ZEROIZE of its
       region from another queue, posted as context F hands over the INVALID
       entry so that it arrives during the wipe of the region. The LOAD_KEY
       must complete INVALID, with ``m_axi_awvalid`` rising for its entry 9
       to 14 cycles after the last R beat of the ZEROIZE's fetch (the
       ZEROIZE's dispatch by t0 + 6, then 8 cycles), plus the write times of
       entries written ahead. The ZEROIZE must complete OK with its entry
       written after context F has left its wipe and every F store zero at
       that entry, and a SIGN_DET and a SIGN on the region return INVALID. A
       rejected key is then run alone, and ``m_axi_awvalid`` must rise for
       its entry 2^(MAX_LOGN+1) + 9 cycles after the hand-over, plus the
       write times of entries written ahead. A ZEROIZE of an empty region is
       run alone, and the test prints its length.
     - passes (20 jobs, 120,711 cycles, ``make
       test-top-zeroize_after_rejected_key``). The ZEROIZE jobs arrived 43,
       52 and 55 cycles after the hand-over, and each INVALID entry was
       written 14 cycles after the arrival. The rejected key alone was
       written 2,057 cycles after the hand-over.
   * - ``zeroize_during_f_wipe``
     - DR-18. A logn 2 and a logn 3 SIGN, a ZEROIZE of its key from a second
       queue posted as the SIGN's entry is written, and a LOAD_KEY of a new
       key into that region from a third queue posted once the ZEROIZE has
       arrived. The ZEROIZE must arrive at least 100 cycles before the wipe
       ends, its entry must be written after it with every F store zero, and
       its ``cycles`` must equal the interval at the ports. The LOAD_KEY's
       ``cycles`` must place its dispatch, within the 6 cycles the descriptor
       may take to be complete in its head buffer, no earlier than 4 cycles
       before ``m_axi_awvalid`` rises for the ZEROIZE's entry, and its entry
       must follow. A SIGN_DET then signs with the new key, and each SIGN
       takes 13 TRNG words.
     - passes (10 jobs, 89,697 cycles)
   * - ``zeroize_max_logn_key``
     - DR-6. A logn 2 key in half 1, then a logn 10 key into half 0 of the
       same slot. A ZEROIZE naming half 1 returns INVALID, one naming half 0
       OK, and then one naming half 1 OK, because both regions are empty.
       SIGN_DET on either half returns INVALID, and a logn 2 key then loads
       into half 1 and signs. Runs in ``make test-full``.
     - passed alone (9 jobs, 507,150 cycles) on the RTL before the NTT
       memory request registers, not run on the current RTL

Key generation tests
~~~~~~~~~~~~~~~~~~~~

The ``KEYGEN`` tests take their expected keys, public keys, images and
rejected-candidate counts from ``rfmodel.engine.keygen``, which runs
``rfmodel.keygen.generate``. A ``KEYGEN`` descriptor carries its own
``flags`` byte and ``export_addr``, and the output buffers are preloaded with
a pattern, so a write that should not happen is seen. Every stopped job is
also checked against the stop bounds of Interface, section Stopping a job,
with the completion bound of a ``KEYGEN`` (2^(MAX_LOGN+3) + 192 cycles). The
tests that stop a job in a given phase read the phase of ``rf_kgen``
(``u_fctx.u_kgen.phase``), which the testbench sees only when
``rtl/rf_falcon.f`` builds ``rf_kgen``. The statuses below are from
``dv/top/run_tests.py`` on the default build of this branch merged with the
integrated ``KEYGEN`` RTL.

``random_s24`` runs the random traffic of ``make test`` with a ``KEYGEN`` from
a memory seed in place of about 3 % of the jobs, each generating the key that
becomes a third key version of its region. The even seeds of ``make
test-full`` do the same, and seeds 1 to 3 and the odd seeds draw no
``KEYGEN``.

.. list-table::
   :header-rows: 1
   :widths: 28 60 12

   * - Test
     - Checks
     - Status
   * - ``keygen_memory_seed``
     - A ``KEYGEN`` at logn 2 and 3 from a seed in memory at a random offset,
       with random bits in ``flags`` 7:2, whose stream rejects 1 to 12
       candidates. The public key and the exported image must equal the
       model's and ``restarts`` its rejected count. A SIGN_DET and a SIGN
       with the new key match the model, a VERIFY reads the public key and
       the signature that the engine wrote, and a LOAD_KEY of the exported
       image into another region signs the message exactly as the generated
       key. A ``KEYGEN`` without the export flag ignores a misaligned
       ``export_addr``.
     - passes (16 jobs, 234,707 cycles)
   * - ``keygen_trng_seed``
     - A ``KEYGEN`` at logn 2 and 3 seeded from the TRNG takes exactly 6
       words and a SIGN after it the next 13. A ``KEYGEN`` from memory takes
       none.
     - passes (10 jobs, 472,969 cycles)
   * - ``keygen_abort``
     - An abort of a ``KEYGEN`` at logn 3 and 2 during the sampling, the
       solve, the expansion and, with slow write responses, once its first
       output write is on the bus. Each completes ``ABORTED`` within the
       bounds, takes no TRNG word after the stop, leaves its region empty
       (a SIGN_DET after it returns INVALID), every F store is zero at its
       entry and every probed store reads zero after it.
     - passes (34 jobs, 392,476 cycles)
   * - ``keygen_zeroize_during_solve``
     - A ZEROIZE of the region of a running ``KEYGEN``, posted once the
       solve runs, cuts it off. The ``KEYGEN`` completes ``ABORTED`` before
       the ZEROIZE and every F store is zero at the ZEROIZE's entry. A
       ZEROIZE of another region during the solve stops nothing.
     - passes (13 jobs, 209,239 cycles)
   * - ``keygen_cutoff_lift``
     - A logn 2 ``KEYGEN`` of slot 0, half 0 from a memory seed with the
       image exported, posted on queue 2, and a ZEROIZE of that region on
       queue 3 whose last descriptor beat lands exactly 8,527 cycles after
       the ``KEYGEN``'s, in the lift of its solve on the 4, 1, 4, 9 build. The
       memory is always ready and answers in the cycle after each handshake,
       and the register port never waits, so each run of the ``KEYGEN`` takes
       the same cycles. A reference run of the same seed comes first and
       gives the cycle in which context F hands over the entry. The
       ``KEYGEN`` must complete ``ABORTED`` within the bounds of a stop, take
       no transfer after it, and have every F store zero at its entry. The
       ZEROIZE completes OK after it with the F stores zero, a SIGN_DET of the
       region then returns INVALID, and no assertion of the design may fail.
       On the 4, 1, 4, 9 build in ``make test-slow``.
     - passes on the 4, 1, 4, 9 build (6 jobs, 80,166 cycles)
   * - ``keygen_cutoff_points``
     - The checks of ``keygen_cutoff_lift`` at 19 points, each given as a
       cycle from the last descriptor beat, from the start of a phase of
       ``rf_kgen`` on the reference run or from its hand-over: the first
       wipe, the seed read, the sampling, the checks, the solve at 300, 1,500,
       2,497, 2,613, 2,614, 2,617, 2,618 and 2,619 cycles, the expansion, both
       output writes and 8 cycles before, at and 40 cycles after the
       hand-over. A ZEROIZE dispatched before the hand-over (t0 + 6 ahead of
       it) must cut the ``KEYGEN`` off, unless the ``KEYGEN`` completes
       ``OK`` with its own hand-over by t0 + 6, because a run may hand over
       one cycle off the reference: the EXPAND phase took 2,268 cycles in
       some runs and 2,269 in others on the 4, 1, 4, 9 build (``make
       test-top-one-4-1-4-9 TEST=keygen_cutoff_handover``). One whose
       t0 + 1 lies after the hand-over must leave it ``OK`` with its outputs
       equal to the model's, and either outcome is accepted between the
       two. On every build.
     - passes (60 jobs, 406,333 cycles), and on the 4, 1, 4, 9 build (60
       jobs, 314,553 cycles)
   * - ``keygen_cutoff_handover``
     - The checks of ``keygen_cutoff_points`` at every cycle from 40 cycles
       before the hand-over of the reference run to the cycle after it, so
       that the ZEROIZE is dispatched in each cycle of the last phases and
       of the hand-over itself. A ``KEYGEN`` cut off there has ended its
       flow, and its entry must still find every F store zero. On every
       build.
     - passes (129 jobs, 1,092,924 cycles), and on the 4, 1, 4, 9 build
       (129 jobs, 907,616 cycles)
   * - ``keygen_slave_errors``
     - SLVERR and DECERR on the seed read, the public key write and the
       image write complete ``DMA_ERROR``, leave the region empty and the F
       stores zero.
     - passes (14 jobs, 192,762 cycles)
   * - ``keygen_bus_timeout``
     - A descriptor fetch refused on AR while a logn 3 ``KEYGEN`` solves,
       with ``DMA_TIMEOUT`` 16. The count must expire in the solve, the
       fault is recorded with the channel, queue, index and address, the
       ``KEYGEN`` writes no entry, and every probed store, the solver
       memory among them, reads zero after the fault wipe. After reset every
       region is empty and a ``KEYGEN`` runs again.
     - passes (8 jobs, 170,430 cycles)
   * - ``keygen_limit``
     - ``KEYGEN_LIMIT`` reads 0x400 after reset. Limits of 2, 0 (as 1) and 2
       end ``KEYGEN`` jobs ``LIMIT`` with ``restarts`` equal to the limit,
       nothing written and the region empty, a limit above the stream's
       count lets the key through. ``RESTART_LIMIT`` 1 then stops a SIGN_DET
       at one restart while ``KEYGEN_LIMIT`` is 1, and does not stop a
       ``KEYGEN``.
     - passes (17 jobs, 278,714 cycles)
   * - ``keygen_invalid_descriptors``
     - Every INVALID rule of the ``KEYGEN`` descriptor: logn 0, 1,
       MAX_LOGN + 1, 15 and 255, slot ``SLOTS`` and 255, half 2 and 255,
       half 1 at MAX_LOGN, ``key_addr`` off by 8 and 1, and ``export_addr``
       off by 4 and 8 with the export flag. No memory access, no TRNG word,
       and the keys in the regions still sign.
     - passes (18 jobs, 78,964 cycles)
   * - ``keygen_slots``
     - A ``KEYGEN`` at MAX_LOGN into a slot holding two smaller keys, ended
       after one rejected candidate by ``KEYGEN_LIMIT`` 1, leaves both
       halves empty. A ``KEYGEN`` at MAX_LOGN naming half 1 returns INVALID
       and names no region. A SIGN_DET from a second queue, posted once a
       ``KEYGEN`` of its region has read its seed, completes after it and
       signs with the new key.
     - passes (14 jobs, 155,552 cycles)
   * - ``keygen_beside_verify``
     - VERIFY jobs at logn 9 and 10 from a second queue while a logn 3
       ``KEYGEN`` runs. Each must stay within its target (9,000 cycles at
       logn 9, 18,000 at logn 10) by its ``cycles`` field and at the ports.
     - passes (26 jobs, 153,122 cycles)
   * - ``keygen_expansion_fail``
     - KG-3. A ``KEYGEN`` whose expansion sees a leaf forced out of range
       (``+keygen_leaf=<hex>``, zero by default, on the register that the
       macro ``RF_KG_LEAF`` names) completes INVALID with the model's count,
       writes nothing and leaves the region empty.
     - listed known failure (no leaf path)
   * - ``keygen_build``
     - One memory seed at logn 2 and one at logn 3. Their public keys and
       images are written to the signature file and compared across the
       builds by ``make test-slow``.
     - passes on the default build (2 jobs, 116,335 cycles), not run on the corner builds
   * - ``keygen_logn9``, ``keygen_logn10``
     - A memory-seed ``KEYGEN`` at logn 9 and 10 on the default build, a
       SIGN_DET with the key, and a LOAD_KEY of the exported image signing
       the same. Run in ``make test-full``.
     - not run

Fault injection and combined events
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A SIGN or SIGN_DET ends VERIFY_FAIL only when its datapath produces a wrong
signature, and LIMIT in one sampler pair only when a tape rejects every trial
of 64 rounds, so no stimulus at the ports reaches either outcome in a correct
design. ``fault_verify_fail`` and ``fault_sampler_limit`` reach them by fault
injection. The testbench forces one internal signal by hierarchical path
(``force`` and ``release`` in ``dv/top/fault_tests.svh``) for a bounded number
of cycles, and the RTL holds no switch for it. The expected status and restart
count come from the model, run with the same fault where it has one. A SIGN
or SIGN_DET that ends VERIFY_FAIL or LIMIT must present no address on AW while
it runs, no W beat may reach its buffer, and every byte of the buffer must read
as before the job. The generator fills the buffer with a random pattern, so a
write of any data shows.

``fault_idle_job``, ``fault_idle_fetch`` and ``fault_idle_completion`` stall
one channel of one transfer with a hang range of the memory model, at a
``DMA_TIMEOUT`` of 200 cycles. Each phase starts from a reset and a logn 2
LOAD_KEY, then posts the job that owns the stalled transfer. The testbench
keeps the five timeout counts of doc/interface.rst from the ports alone, and
E is the first cycle in which one of them reaches ``DMA_TIMEOUT``. That count
must be the one of the stalled channel, and in every phase:

* ``irq`` rises for the fault in cycle E + 2. ``FAULT`` names a channel whose
  count expired in E and the queue and index of the owner, and
  ``FAULT_ADDR`` the stalled burst.
* ``STATUS`` is read back to back from the fault until 64 cycles after
  E + 2^MAX_LOGN + 22. Every read returns ``FAULT`` set, ``IDLE`` clear when
  it returns a cycle before E + 2^MAX_LOGN + 22 and ``IDLE`` set otherwise.
  Two reads are never one cycle apart, so one read is placed on the cycle
  before in the even phases and on that cycle in the odd ones.
* An address first presented from E + 2 on must be presented in the cycle
  after the address ahead of it on its channel was taken, at most two per
  direction, and a W beat first presented from E + 2 on must carry zero data
  with all strobes set.
* The count of the stalled channel still runs at the end of the phase, so on
  AR, AW and W the raised valid is still up, with the stalled address on AR
  and AW. The handshake assertions of the testbench fail on any valid that
  falls, or payload that changes, before its handshake.
* A register write and its read back complete ``OKAY``, a constant-window
  read ``SLVERR``, clearing ``IRQ_STATUS.FAULT`` lowers ``irq``, and no
  completion entry is written.

After the last phase the engine is reset again and a LOAD_KEY and a SIGN_DET
must match the model. In the runs below no address and no W beat was first
presented from E + 2 on in any phase, so the checks of the third point have
not yet met a case. The other tests of the group combine an abort or a
ZEROIZE with a second event at the ports. All run through ``make test-top``,
except ``abort_load_key_logn10``, which runs in ``make test-full``.

.. list-table::
   :header-rows: 1
   :widths: 28 60 12

   * - Test
     - Checks
     - Status
   * - ``fault_verify_fail``
     - Fault injection. In the final norm attempt of a SIGN_DET and a SIGN
       at logn 2 and 3, and of a logn 3 SIGN_DET after two norm restarts,
       the last s2 coefficient that rf_sign loads into the NTT partition
       (``ntt_load``) is forced to its value plus 1 for one cycle. The norm
       unit takes the true value from the same beat. No further s2
       coefficient may follow, the verify-after-sign must start, and the job
       must complete VERIFY_FAIL with the model's restart count and write
       nothing (above). The generator checks, in the model and in the plain
       check, that s2 with any one coefficient moved by 1 fails. A SIGN_DET
       of the same message then equals the model, and every SIGN starts at
       the TRNG word that 13 words per earlier SIGN give.
     - passes (14 jobs, 122,523 cycles). No failed job presented a write
       address or changed a byte of its buffer.
   * - ``fault_sampler_limit``
     - Fault injection. ``accepted[0]`` of rf_sampz is forced low from the
       request of the first pair of norm attempt 1 of a SIGN_DET and of
       attempt 0 of a SIGN, at logn 2 and 3, until that pair answers. The
       pair must answer with the limit flag after 64 rounds, and the job
       must complete LIMIT with restarts 1 and 0, as the model gives with the
       same pair held, and write nothing. A SIGN_DET of the same message
       then equals the model, and the TRNG rule is that of
       ``fault_verify_fail``.
     - passes (12 jobs, 109,176 cycles). Each held pair answered 1,487
       cycles after its request, and no failed job presented a write
       address or changed a byte of its buffer.
   * - ``abort_meets_slave_error``
     - A logn 3 SIGN_DET whose signature write gets ``SLVERR`` and a logn 3
       VERIFY whose message read gets ``DECERR``, each aborted once before
       and once after the error response. For the abort first, the last W
       beat (or the message AR) is held by the memory model, the abort is
       written, and the hold is let go 2 cycles after t0, so the error
       response must arrive after t0 + 2 and by t0 + 12. The job must
       complete ABORTED, because the abort reached it first. For the error
       first, the abort is written as soon as the error response is seen,
       with t0 at most 12 cycles later, and the job may complete DMA_ERROR
       or ABORTED. Each job must write exactly one entry, never OK, within
       the stop bounds of an aborted job, with every F or V store zero at an
       ABORTED entry. A SIGN_DET or VERIFY behind each in its queue equals
       the model, no abort is dropped, and every queue ``HEAD`` meets its
       tail.
     - passes (11 jobs, 87,872 cycles). With the abort first the error
       came at t0 + 6 (write) and t0 + 5 (read). With the error first it
       came 4 cycles before t0, and both jobs completed ABORTED.
   * - ``abort_load_key_logn10``
     - An abort of a logn 10 LOAD_KEY into half 0, timed at 50 % of the
       expansion of a reference LOAD_KEY from the end of its key read. The
       LOAD_KEY must complete ABORTED within the stop bounds of a LOAD_KEY
       with every F store zero at its entry. SIGN_DET on half 0 and half 1
       then return INVALID, and a new LOAD_KEY of the key and a SIGN_DET
       equal the model. Runs in ``make test-full``.
     - passed alone (6 jobs, 1,396,704 cycles, ``make
       test-top-abort_load_key_logn10``) on the RTL before the NTT memory
       request registers, not run on the current RTL. The abort landed
       219,347 cycles into an expansion of 438,693.
   * - ``load_key_during_zeroize``
     - A ZEROIZE of a logn 3 region from queue 2 and a LOAD_KEY of a new key
       into that region from queue 0, posted once the ZEROIZE has arrived and
       again half-way between its arrival and its entry write. The LOAD_KEY
       must arrive while the ZEROIZE holds the region, and it must not be
       dispatched before the ZEROIZE's entry is formed, by its ``cycles``
       field and by the cycle ``rf_fctx`` takes it. Both complete OK, the
       ZEROIZE's entry first with every F store zero, and a SIGN_DET behind
       the LOAD_KEY equals the model with the new key. A LOAD_KEY of another
       region, arriving in the same way, must be dispatched before the
       ZEROIZE's entry is formed, and the zeroized region then returns
       INVALID. The testbench cannot see the hold, so the ``cycles`` field of
       a held LOAD_KEY is judged as that of a job that waited, inside the
       interval at the ports.
     - passes (12 jobs, 96,674 cycles). Each ZEROIZE wrote its entry 2,064
       cycles after it arrived, and the held LOAD_KEYs were dispatched 2,054
       to 2,060 cycles after that arrival.
   * - ``fault_idle_job``
     - Bus timeout (above) on AR of the key read of a logn 2 LOAD_KEY, on R
       of the message read of a logn 2 VERIFY in queue 1, and on AW, W and B
       of the signature write of a logn 2 SIGN_DET, five phases.
     - passes (12 jobs, 306,296 cycles, ``make test-top-fault_idle_job``).
       The reads placed on E + 1,045 (AR, AW and B) returned ``IDLE`` clear
       and those on E + 1,046 (R and W) returned it set.
   * - ``fault_idle_fetch``
     - Bus timeout on AR and on R of the descriptor fetch of a ZEROIZE in
       queue 2, two phases.
     - passes (6 jobs, 148,544 cycles). The read placed on E + 1,045 (AR)
       returned ``IDLE`` clear and the one on E + 1,046 (R) returned it set.
   * - ``fault_idle_completion``
     - Bus timeout on AW, W and B of the completion write of a ZEROIZE of an
       empty region in queue 2, three phases.
     - passes (8 jobs, 204,029 cycles). The reads placed on E + 1,045 (AW
       and B) returned ``IDLE`` clear and the one on E + 1,046 (W) returned
       it set.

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
   * - ``cycle_count_queued``
     - DR-9. VERIFY jobs waiting in two queues, each ``cycles`` field equal
       to the testbench's own count less the head-buffer wait.
     - planned

The tests that were planned here for ZEROIZE and abort in mid-ffSampling,
crafted centers, random traffic and performance now exist. They are
``zeroize_mid_sampling``, ``abort_mid_sampling``, ``abort_latency``,
``abort_signature_write``, ``bus_fault_sign`` and ``bus_fault_verify``
(``make test``, logn 9 forms in ``make test-full``), ``make test-centers``
(below), ``random_s1`` to ``random_s3`` (``make test``) and ``make perf``.
Every message offset from 0 to 15 is run by ``message_shapes``, and the tests
of DR-1, DR-2 and DR-6 are ``verify_bound_between_degrees``,
``tape_flush_between_jobs``, ``zeroize_during_load_key`` and
``zeroize_max_logn_key`` (above).
``make perf`` runs outside CI. It reports SIGN and VERIFY of every message and
LOAD_KEY per key, each against its target. The mean cycles per sampler pair
cannot be seen at the ports and is reported by ``make test-sampz`` only.

The perf tests run one job at a time and post the next job only once
``STATUS.IDLE`` is set, so no LOAD_KEY, SIGN or SIGN_DET waits in its head
buffer for the wipe after the job before it. Each chunk prints one ``PERF``
line per opcode and logn with the count, sum, minimum and maximum of the
``cycles`` fields, the sum of the intervals at the ports, the jobs that waited
(``waited``) and the jobs that did not wait and whose ``cycles`` differ from
their interval (``mismatch``). The summary of ``make perf`` and ``make
perf-summary`` fails on a chunk without its log or without ``TEST PASSED``, on
an unparsed line, on a missing ``PERF`` line or job, on a nonzero mismatch and
on a missed target. It lists the waited jobs without failing on them, because
the testbench has checked each one to lie within its interval.

KEYGEN cut-off sweep
--------------------

``make sweep-cutoff`` runs outside CI. It times a ``KEYGEN`` alone at each
logn with the stimulus of ``keygen_cutoff_lift``, then cuts the same
``KEYGEN`` off with a ZEROIZE of its region at every ``SWEEP_CUTOFF_STEP``
cycles from its last descriptor beat to 200 cycles past its entry, and at
every cycle of the windows of ``SWEEP_CUTOFF_DENSE`` (by default 2,400 to
2,900 cycles after the start of the solve). Each point runs the checks of
``keygen_cutoff_points``. Points are run 20 to a testbench run, in
``SWEEP_CUTOFF_JOBS`` processes, with ``+verilator+error+limit`` raised so
that a failed assertion is counted against its point and the run goes on. A
run that stops early is started again after the point it stopped in, which
counts as failed. ``summary.txt`` lists every point, and the failing points
are printed by phase.

Note that the landing cycle does not fix the cycle in which the ZEROIZE is
dispatched, which may lie up to 6 cycles later and is not seen at the ports,
so a point near the edge of a failing window can pass in one run and fail in
another.

``make sweep-cutoff`` (logn 2 and 4, step 50, the default window, three
processes) passed every point on the current RTL.

.. list-table::
   :header-rows: 1
   :widths: 20 15 15 50

   * - Build
     - Points
     - Failed
     - Outcomes
   * - 2, 2, 2, 10
     - 2,327
     - 0
     - 2,318 ``ABORTED`` (1,855 in the solve), 9 ``OK`` after the hand-over
   * - 4, 1, 4, 9
     - 2,296
     - 0
     - 2,288 ``ABORTED`` (1,860 in the solve), 8 ``OK`` after the hand-over

The two builds and the sweep took 2 h 29 min of wall-clock time beside other
runs. On the RTL before the clear of the solver's scale product and the
corrected ``a_core_ready``, a run of 1,805 of the 2,296 points on the 4, 1, 4,
9 build failed 47 points of the solve at ``a_mont_result`` or
``a_core_ready``, with the documented outcome otherwise met.

Builds, degrees and corner cases
--------------------------------

The testbench takes ``SAMPLER_LANES``, ``FP_PIPES``, ``KEY_SLOTS`` and
``MAX_LOGN`` as module parameters and hands them to ``rf_falcon`` as its
configuration struct. ``make test-top`` builds it at the default build.
``make test-slow`` (``make test-top-builds``) builds three more with ``-G`` overrides, each in its
own folder, and generates their cases with ``gen_cases.py --build``, so the
model knows the slot count and ``MAX_LOGN`` of the build. A case file records
the build it was written for, and the testbench stops when it runs on another
build. Every boot checks the ``BUILD`` register against the parameters.

.. list-table::
   :header-rows: 1
   :widths: 22 18 30 30

   * - Build (lanes, pipes, slots, ``MAX_LOGN``)
     - Folder
     - ``make test`` (default build) or ``make test-slow``
     - ``make test-full`` adds
   * - 2, 2, 2, 10 (default)
     - ``top``
     - every test of ``make test-top``
     - ``degree_9``, ``degree_10``, ``max_logn_half_one``,
       ``verify_during_f_jobs``, ``verify_bound_between_degrees``
   * - 1, 1, 1, 9
     - ``top-1-1-1-9``
     - ``build_sign_det``, ``degree_2``, ``degree_3``,
       ``tape_flush_between_jobs``, ``wipe_after_jobs``, ``reset_wipe``,
       ``keygen_cutoff_points``, ``keygen_cutoff_handover``,
       ``max_logn_half_one``, ``const_table_bounds``
     - ``degree_4`` to ``degree_9``
   * - 4, 2, 3, 10
     - ``top-4-2-3-10``
     - ``build_sign_det``, ``degree_2``, ``degree_3``,
       ``tape_flush_between_jobs``, ``wipe_after_jobs``, ``reset_wipe``,
       ``keygen_cutoff_points``, ``keygen_cutoff_handover``
     - ``degree_4`` to ``degree_10``
   * - 4, 1, 4, 9
     - ``top-4-1-4-9``
     - ``build_sign_det``, ``degree_2``, ``degree_3``,
       ``tape_flush_between_jobs``, ``wipe_after_jobs``, ``reset_wipe``,
       ``keygen_cutoff_points``, ``keygen_cutoff_handover``,
       ``max_logn_half_one``, ``const_table_bounds``, ``keygen_cutoff_lift``
     - ``degree_4`` to ``degree_9``

``wipe_after_jobs`` and ``reset_wipe`` check the wipe lengths that
Interface, section Wipe after a job, states for the build they run on,
which ``gen_cases.py``
writes into their cases, and are left out of the comparison below. ``make
test-top-wipe-<build>`` runs the two on a corner build that is already
built. ``make test-top-one-<build> TEST=<test>`` builds one corner build and
runs one test on it, where any failure counts.

Each SIGN_DET of ``build_sign_det``, of the degree tests and of
``tape_flush_between_jobs`` carries a name made of its key and message. A
test that passes writes the signature bytes that the engine wrote, one line
per job, to ``<test>.sig`` in its build folder. After the runs, ``run_tests.py --compare`` reads the files of every
build and fails on a missing or empty file, on a name that one build lacks,
and on two signatures of one name that differ, whatever their build, slot,
half or queue. ``make test-top-builds`` compares ``build_sign_det``,
``degree_2``, ``degree_3`` and ``tape_flush_between_jobs`` over the four
builds, and ``make test-full`` compares ``degree_4`` to ``degree_10`` over
the builds that run them.

The degree and build tests below also run through ``make test-top`` at the
default build, ``degree_9`` and ``degree_10`` through ``make test-full``.

.. list-table::
   :header-rows: 1
   :widths: 28 60 12

   * - Test
     - Checks
     - Status
   * - ``degree_2`` to ``degree_10``
     - LOAD_KEY of a key of that logn, SIGN_DET of a 40 + logn byte message,
       a SIGN, and VERIFY of the SIGN_DET signature and of one with a changed
       s2 bit, with the F and V jobs posted together over three queues. Up to
       logn 8 the message is signed again from a fourth queue. Every entry
       and signature equals the model.
     - passes, ``degree_9`` and ``degree_10`` in ``make test-full``
   * - ``build_sign_det``
     - Keys of logn 2 and 3 in every region of the build, then swapped, and
       four messages of 0, 33, 48 and 137 bytes signed in each region from a
       queue that turns with the region and the message.
     - passes
   * - ``degree_9_each_opcode``, ``degree_10_each_opcode``
     - At the default build, one job of each opcode on one key of that logn,
       each posted after the one before has completed: LOAD_KEY, SIGN_DET of
       a 40 + logn byte message, SIGN, VERIFY of the SIGN_DET signature, and
       ZEROIZE of the key. Every entry and signature equals the model. Run by
       ``make coverage`` only (``make coverage-degrees``), for the
       ``cg_degree`` points at logn 9 and 10.
     - passes, 476,493 and 921,506 cycles in a coverage build

Corner tests
~~~~~~~~~~~~

The corner tests run through ``make test-top`` at the default build, except
where the table names ``make test-full``.

.. list-table::
   :header-rows: 1
   :widths: 28 60 12

   * - Test
     - Checks
     - Status
   * - ``verify_during_f_jobs``
     - DR-8. VERIFY jobs at logn 9 and 10, posted one after another from a
       second queue while a logn 10 LOAD_KEY and then a logn 10 SIGN run.
       Every VERIFY must complete within 9,000 cycles at logn 9 and 18,000 at
       logn 10, by its ``cycles`` field and by the testbench's own count at
       the ports, and each F job must hold at least one VERIFY of each
       degree from start to end.
     - passed in ``make test-full`` on the RTL before the wipe after every
       F job, not run on the current RTL
   * - ``verify_bound_between_degrees``
     - DR-1. A logn 10 key and a logn 2 key resident, and three logn 9
       VERIFY jobs posted once a logn 10 SIGN reads its message, each ending
       before the SIGN does. The model signature and one whose squared norm
       lies just under the logn 9 bound return OK, and one whose squared norm
       lies above the logn 9 bound and under the logn 10 bound returns
       VERIFY_FAIL. A logn 2 SIGN_DET behind the SIGN equals the model.
     - passed in ``make test-top-verify_bound_between_degrees`` (7 jobs,
       705,170 cycles) on the RTL before the NTT memory request registers,
       not run on the current RTL
   * - ``restart_during_verify``
     - Two SIGN_DET jobs whose messages need a norm restart and a SIGN whose
       TRNG words need one, each started while a logn 10 VERIFY from another
       queue runs and finished before it. Restart counts and signatures equal
       the model.
     - passes
   * - ``max_logn_half_one``
     - A key of logn ``MAX_LOGN`` in half 0, then SIGN, SIGN_DET, ZEROIZE and
       LOAD_KEY naming half 1 return INVALID without taking a TRNG word, the
       key still signs, and after a ZEROIZE of half 0 both halves return
       INVALID. On the ``MAX_LOGN`` 9 builds in ``make test``, on the default
       build in ``make test-full``.
     - passes
   * - ``const_table_bounds``
     - After the image is loaded, with ``CTRL.DISPATCH`` clear, no job
       running and ``CONST_PAGE`` 0, window words of page 0 past the rows and
       the NTT tables of the build are read, written with 0x00005A5A and read
       again, and must read zero both times with ``OKAY`` responses. The words
       are the first and last word of every gap, six random words in each
       gap, and 1024, 1100, 1535, 2048, 2300, 2559 and 2560 where they lie in
       a gap. Every NTT twiddle and the first FFT twiddle word must then read
       as the image wrote them, ``CONST_VALID`` must be clear, and a VERIFY at
       logn ``MAX_LOGN`` returns OK with the model signature and VERIFY_FAIL
       with its last byte changed. On the ``MAX_LOGN`` 9 builds in ``make
       test-slow`` as well.
     - passes at the default build (``make
       test-top-const_table_bounds``, 2 jobs, 103,591 cycles) and on 1, 1,
       1, 9 (``make test-top-one-1-1-1-9 TEST=const_table_bounds``, 70,503
       cycles), not run on 4, 1, 4, 9
   * - ``leaf_out_of_range``
     - LOAD_KEY at logn 2 and 3 of a key scaled by 2 (every leaf above its
       range) and of f = 1, g = 0, F = 0, G = q (leaves on both sides). Both
       pass the inverse and NTRU checks in the model, return INVALID, and
       leave the region empty. A good key then loads and signs.
     - passes
   * - ``fetch_and_completion_errors``
     - ``SLVERR`` and ``DECERR`` on descriptor fetches complete
       ``DMA_ERROR`` with a zero tag and no buffer access, and the next job of
       each queue completes normally. ``SLVERR`` on a completion write sets
       ``STATUS.CPL_ERROR`` and ``IRQ_STATUS.CPL_ERROR``, leaves ``CPL_TAIL``
       and the queue's ``HEAD`` in place and holds back a later completion
       until reset. Descriptor fetches hung on AR and on R raise the bus fault
       within the timeout window, with queue, index and the ring entry
       address. Completion-write timeouts are run by ``bus_timeout``.
     - passes
   * - ``lite_read_write_together``
     - A write and a read presented in the same cycle on the AXI4-Lite port
       while a LOAD_KEY, a SIGN_DET and a ZEROIZE run, in four rounds that
       start 0 to 3,000 cycles into the LOAD_KEY: different registers,
       unmapped offsets (both ``SLVERR``), the constant window with dispatch
       on (both ``SLVERR``), and one register written and read at once. The
       read must return the old value when its AR handshake is no later than
       the later of the write's AW and W handshakes and the new value
       otherwise, and ``s_axil_bvalid`` must rise two cycles after that
       later handshake. No access may clear ``CONST_VALID`` or
       ``WIPE_DONE``, and every job must complete as the model says.
     - passes
   * - ``load_key_queued_sign``
     - Four rounds of a SIGN or SIGN_DET and a LOAD_KEY of the same region
       posted in two queues and released together, in both queue orders. The
       signing job must match the model with the old key or with the new
       key, or return INVALID, and the LOAD_KEY must complete OK.
     - passes
   * - ``weighted_dispatch``
     - Twenty VERIFY jobs in each queue, held back until every queue has a
       head, then released with weights 4, 3, 2 and 1. While every queue
       waits, the queue holding the turn must take exactly its weight in
       consecutive dispatches.
     - passes
   * - ``strict_dispatch``
     - Ten VERIFY jobs in each queue, released together under strict
       priority, must complete queue by queue from queue 0.
     - passes
   * - ``reset_first_cycle``
     - Three resets with SIGN, VERIFY and LOAD_KEY in flight. A write in the
       first cycle after the first, a write and a read together after the
       second, and a TRNG word offered from the first cycle after the third,
       which must not be taken before a SIGN asks for it. The next SIGN then
       takes that word first and signs as the model does.
     - passes
   * - ``message_shapes``
     - SIGN_DET and VERIFY of messages at every offset 0 to 15 within a
       16-byte block, with lengths of 0, 1, 15, 16, 17 and 300 bytes, so each
       length is met at least twice by each context. Every entry and
       signature equals the model.
     - passes
   * - ``sign_limit``
     - A SIGN whose TRNG words need one norm restart, at ``RESTART_LIMIT`` 1
       and 0 (both ``LIMIT`` with one restart and no buffer write), then at
       0xFFFF (OK). Every SIGN takes its 13 words.
     - passes
   * - ``zeroize_every_degree``
     - LOAD_KEY of a key of each logn from 2 to 8, each followed by a ZEROIZE
       of its region.
     - passes
   * - ``read_slave_errors``
     - ``SLVERR`` on the key read of a LOAD_KEY and on the message read of a
       SIGN, ``DECERR`` on the message read of a SIGN_DET, and a slave error
       on the message, public key and signature reads of a VERIFY. Each job
       completes ``DMA_ERROR`` and is followed by a clean job of its kind,
       and both SIGN jobs take their 13 TRNG words.
     - passes

Random traffic
~~~~~~~~~~~~~~

``random_s<seed>`` posts LOAD_KEY, SIGN, SIGN_DET, VERIFY, ZEROIZE and invalid
descriptors at random over the four queues, with random gaps, groups, aborts,
bus back-pressure, queue weights and modes, TRNG stalls, paused queues,
held dispatch and dropped aborts (``dv/top/cases_random.py`` and
``dv/top/random_tests.svh``). Keys of logn 2 and 3 sit in four regions, each
region with two versions. The generator gives the model's outcome of every
version a region may hold, and for a SIGN of every rotation of the repeated
13-word TRNG block. The testbench follows which version each region holds and
hands out TRNG words in completion order, 13 to every SIGN that was not
stopped and to a stopped one the words taken before t0 + 1. A SIGN takes its
words before any other step, so one with a burst took the last 13 words
before its first burst, which gives its place in the stream. It then
requires the one outcome the rules give:

* A SIGN at its rotation of the stream, with the 13 words before its first
  burst next in the stream and taken before its entry. After the traffic
  every word taken is accounted for. Each stopped SIGN without a burst whose
  words the ports do not show may add up to 13 words, until the next SIGN
  with a burst fixes the place again.
* ``ABORTED`` for an abort that reached the job after a later response, and
  the normal outcome for one that reached it after the entry was written.
* For a ZEROIZE of the region of an F job, ``INVALID`` for a SIGN or SIGN_DET
  and a hold for a LOAD_KEY when the ZEROIZE was dispatched first, which also
  puts the ZEROIZE's entry first, and ``ABORTED`` when it cut off a job that
  was still receiving responses.
* For a descriptor aborted before it arrived, or while the job ahead in its
  queue was still in flight, the waiting cycles of its ``cycles`` field and
  the start of its entry write, both from ta. The entry of the job ahead
  enters the completion FIFO no earlier than its last response, and no
  earlier than 4 cycles before the rise of ``m_axi_awvalid`` for it less the
  write times of the entries written ahead of it. A queue whose job ahead
  cannot have entered its entry by t0 - 1 still had a job in flight then.
* No burst of a job until after the last response of the job ahead of it in
  its queue, whose entry cannot enter the completion FIFO earlier, entries of
  one queue written in descriptor order, and at most the stated completion
  bound after an abort, grown by the entries written ahead of it.

An aborted job must present its last burst address by t0 + 2 of the abort,
later only by the address cycles the slave refused on that channel from
t0 + 1 on. A ZEROIZE posted with its queue and context Z free and no other
ZEROIZE waiting is taken as dispatched by t0 + 6 of the last R beat of its
fetch (Interface, section Stopping a job). The testbench also reads the
dispatch of each
ZEROIZE at ``rf_seq``, and fails when one that it judges against an F job of
its region and takes as dispatched at once came later.

The drain after the last post detects a hang. Its limit is the sum of the
bounds of the jobs still without a completion when the drain starts, each
taken from this table, and every run prints it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Job
     - Bound in cycles, at logn L
   * - LOAD_KEY
     - 600,000 x 2^(L-10) + 4,288
   * - SIGN, SIGN_DET
     - 320,000 x 2^(L-10) x (1 + r) + 4,288, with L the logn of the key and
       r the norm restarts of the model's outcome, the largest over the
       outcomes the job may have
   * - VERIFY
     - 18,000 x 2^(L-10) + 4,288
   * - ZEROIZE, or a logn outside 2 to ``MAX_LOGN``
     - 4,288

600,000, 320,000 and 18,000 cycles are the targets of a LOAD_KEY, a SIGN and a
VERIFY at logn 10 in Architecture, section Cycle budgets. Halving them per
step of logn never
falls below a cost that grows as n log n, and a SIGN repeats ffSampling and
the steps after it for every norm restart. 4,288 cycles, at the default build
of the random test, is the completion bound of a stopped LOAD_KEY
(2^(MAX_LOGN+2) + 192 in Interface, section Stopping a job), which covers
the fetch, the wipe
of context F after a job, the region wipe of a rejected key and the entry.

The watchdog of the test is derived from the case in the same way, before the
first post, and every run prints it. It is the sum of the bounds of every job
the seed posts, as if each ran alone, plus the waits that the case schedules
(the gaps before posts, the TRNG stops of 1,500 cycles, the held dispatch and
the paused queues) and the 20,000 cycles that the final wait for ``IDLE`` may
take. The register accesses of the testbench are not counted apart, because
they overlap the jobs and every job bound carries 4,288 cycles beyond its
target. At the default build the watchdog is 1,810,497 cycles for seed 1,
1,660,201 for seed 2, 1,631,966 for seed 3 and 4,833,790 for seed 21.

Cases the ports cannot decide are listed in Known issues. Each run
prints how many were decided and how many were left open. Seeds 2 and the even
seeds from 4 run with the memory model holding ``m_axi_awready`` until
``m_axi_wvalid`` of the burst (``+axi_write_order=w_first`` in
``dv/top/test_args.txt``), and the run fails unless write data came ahead of
its address at least once.

``make test`` runs seeds 1 to 3 (200 jobs each, one key of logn 4 in seeds 1
and 2). ``make test-full`` adds seeds 4 to 23 (``make test-top-random-full``,
120 jobs each). In these one key takes a logn from 4 to 9 by seed, and about a
third of the VERIFY jobs use a public key of a logn drawn from 2 to 10, so
every logn from 2 to 10 is in the mix. A key of logn 10 takes both regions of
its slot, which the region bookkeeping of the test does not follow, so
logn 10 appears in VERIFY jobs only.

Seeds 4 to 23 were run on the default build one at a time, each with ``make
test-top-random_s<seed>``, on the RTL before the NTT memory request registers.
The larger key is version 2 of slot 1 half 0. The logn columns list the
LOAD_KEY and VERIFY descriptors of each seed that name a logn from 2 to 10.
Wall time is that of the run, on a machine shared with other simulations and
builds. Seed 21 drained 2,151,200 cycles after its last post, within its drain
limit of 4,396,165 cycles.

.. list-table::
   :header-rows: 1
   :widths: 7 9 12 22 12 20 10 8

   * - Seed
     - Larger key
     - LOAD_KEY logn
     - VERIFY logn
     - Cycles
     - Original testbench
     - Fixed testbench
     - Wall time (s)
   * - 4
     - 4
     - 2, 3, 4
     - 2, 3, 4, 5, 6, 7, 9, 10
     - 405,433
     - pass
     - pass
     - 122
   * - 5
     - 5
     - 2, 3, 5
     - 2, 3, 4, 5, 6, 7
     - 310,572
     - pass
     - pass
     - 41
   * - 6
     - 6
     - 2, 3
     - 2, 3, 4, 6, 8, 10
     - 353,030
     - pass
     - pass
     - 100
   * - 7
     - 7
     - 2, 3, 7
     - 2, 3, 4, 5, 6, 7, 10
     - 384,081
     - pass
     - pass
     - 48
   * - 8
     - 8
     - 2, 3, 8
     - 2, 3, 6, 8, 9, 10
     - 1,207,965
     - pass
     - pass
     - 280
   * - 9
     - 9
     - 2, 3, 9
     - 2, 3, 4, 5, 7, 9, 10
     - 1,265,265
     - fails on the TRNG count and on the completion bound of job 27
     - pass
     - 284
   * - 10
     - 4
     - 2, 3, 4
     - 2, 3, 4, 5, 6, 7, 8, 9, 10
     - 315,300
     - pass
     - pass
     - 61
   * - 11
     - 5
     - 2, 5
     - 2, 4, 5, 7, 8, 9, 10
     - 327,950
     - pass
     - pass
     - 42
   * - 12
     - 6
     - 2, 3, 6
     - 2, 3, 4, 5, 6, 7, 9, 10
     - 346,380
     - pass
     - pass
     - 48
   * - 13
     - 7
     - 2, 3, 7
     - 2, 3, 4, 5, 6, 7, 8, 9, 10
     - 378,312
     - pass
     - pass
     - 86
   * - 14
     - 8
     - 2, 3, 8
     - 2, 3, 5, 6, 7, 8, 9, 10
     - 660,495
     - fails on the TRNG count
     - pass
     - 138
   * - 15
     - 9
     - 2, 3, 9
     - 2, 3, 4, 5, 8, 9, 10
     - 1,034,414
     - fails on the TRNG count
     - pass
     - 274
   * - 16
     - 4
     - 2, 3, 4
     - 2, 3, 4, 7, 10
     - 400,422
     - pass
     - pass
     - 90
   * - 17
     - 5
     - 2, 3, 5
     - 2, 3, 5, 6, 7, 9, 10
     - 319,265
     - pass
     - pass
     - 79
   * - 18
     - 6
     - 2, 3, 6
     - 2, 3, 4, 6, 7, 9
     - 529,736
     - pass
     - pass
     - 115
   * - 19
     - 7
     - 2, 3, 7
     - 2, 3, 4, 5, 6, 7, 10
     - 405,752
     - pass
     - pass
     - 74
   * - 20
     - 8
     - 2, 3, 8
     - 2, 3, 4, 5, 6, 7, 8, 9
     - 424,100
     - pass
     - pass
     - 120
   * - 21
     - 9
     - 2, 3, 9
     - 2, 3, 8, 9
     - 2,312,137
     - stops at the drain limit with 53 jobs not completed
     - passes with the derived drain limit
     - 162
   * - 22
     - 4
     - 2, 3, 4
     - 2, 3, 4, 6, 7, 9
     - 214,793
     - pass
     - pass
     - 66
   * - 23
     - 5
     - 2, 3, 5
     - 2, 3, 5, 6, 8
     - 354,114
     - pass
     - pass
     - 51



A failing seed is listed in ``dv/top/known_failures.txt``, which lists none
now.

Aborts
~~~~~~

``abort_latency``, ``abort_signature_write``, ``abort_mid_sampling`` and
``zeroize_mid_sampling`` (``dv/top/abort_tests.svh``) stop one job at a time
with an abort or a ZEROIZE of its region, at points spread over the job or
while one beat of its signature write is held. t0 is the first cycle of the
write response to ``ABORT``, or for a ZEROIZE the last R beat of its fetch.
A stopped job must meet each of these:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Check
     - After an abort
     - After a ZEROIZE
   * - Bursts presented later, at most 2 per direction
     - after t0 + 4
     - after t0 + 12
   * - Last burst address presented, later only by the address cycles
       the slave refused on its channel from t0 + 1 (t0 + 8) on
     - by t0 + 2
     - by t0 + 9
   * - Write beats first presented carry zero data
     - from t0 + 2
     - from t0 + 9
   * - No TRNG word taken by a stopped SIGN
     - from t0 + 1
     - from t0 + 8

The entry must be written within the completion bound of Interface, section
Stopping a job,
grown by the entries written ahead of it, and the wipe probe must show the
context's stores zero when it is written.

In ``make test-top-abort_latency``, ``abort_signature_write``,
``abort_mid_sampling``, ``zeroize_mid_sampling`` and
``zeroize_during_load_key`` no stopped job presented a burst address after
its t0, so the last-address check passed without being approached.

``abort_latency`` places its aborts at 200, 500 and 800 per mille of a
reference job of the same kind. For a LOAD_KEY, SIGN or SIGN_DET both
intervals start when context F takes the job, which the testbench reads at
the F context's job handshake, because a job posted as the entry before it is
written waits in its head buffer for the wipe after that job. For a VERIFY
they start at the last R beat of the descriptor fetch.

``abort_unknown_opcode`` posts one descriptor with an unknown opcode in each
queue (0x00, 0x06, 0x80 and 0xFF) while ``CTRL.DISPATCH`` is clear, and
aborts each one 40 cycles after the last R beat of its fetch. Dispatch stays
off until all four have completed. Each must complete ``ABORTED`` with its
own tag and make no access beyond its fetch and its entry. Its ``cycles``
field must leave out the cycles it waited until ta, and its entry write
must start 4 to 7 cycles after ta, as in ``abort_cases``. Four more
descriptors with the same opcodes, posted with dispatch on, then complete
INVALID, and a LOAD_KEY and a SIGN_DET in every queue complete with the
model's status and signature.

Gate-level simulation
---------------------

The whole-engine netlist that ``make synth`` writes (``1_2_yosys.v``, top
``rf_falcon_build``) is simulated by two targets outside ``make ci``. Both
take the netlist of the build named by ``SYNTH_BUILD`` (the default build
unless set), or the file named by ``GLS_TOP_NETLIST``, whose build must then be
given in ``SYNTH_BUILD``. The macros are simulated with the models of
``dv/unit/ram/models``. Each target fails on a missing netlist, a netlist
without ``rf_falcon_build``, a failed build and a log without a
``TEST PASSED`` line.

Top-level test on the netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator cannot read the platform's UDP cell models, so ``make gls-cells``
builds a Verilog model of every cell of the RVT Liberty files with Yosys
(``read_liberty``, which builds each cell from its ``function`` and ``ff`` or
``latch`` groups) into ``build/gls-cells``. The integrated clock gates have no
function in the Liberty files and get no model, so a netlist that uses one
does not build. Before the models are used, they are compared with the UDP
models in Icarus. Each combinational cell is driven through every input
combination, and each sequential cell through 3,000 steps, each a random
change of its other inputs followed by a change of ``CLK``, with set and reset
held inactive nine times in ten. Wherever the UDP model gives 0 or 1 the
generated model must give the same value. The first eight steps of a sequential cell are not compared,
because its generated model starts at X in Icarus and follows an
asynchronous pin only on its edge. Every cell must give a known output at
least once. The models are generated at build time and never committed.

The netlist is rewritten before the build (``dv/gls/gls_cells.py``). Every
combinational cell becomes one assign line per output, with the expression
of its model, and the sequential cells stay instances of their models.
Verilator needs less memory for the rewritten netlist than for the cell
instances.

The flow keeps every module whose estimated size is over the platform's
``SYNTH_MINIMUM_KEEP_SIZE`` (1,000 gates), and ``make synth`` also keeps the
boundary of the large units that the engine instantiates more than once, by
definition name (``SYNTH_KEEP_UNITS`` in ``syn/config.mk``, applied by
``syn/keep_units.tcl``). Slang names the module of each instance after its
path (as in ``rf_fp_add$rf_falcon_build.u_falcon.u_fctx.u_fpu...``), so the
netlist holds one module per instance. The rewrite then merges the copies.
Two modules of the same definition are merged when their texts are the same
once the modules inside them are named after their merged copies. The
comparison is repeated until nothing more merges, because a pipe can match
its twin only after its adders and multipliers have been merged. Each
instance then refers to the first copy and the others are dropped, so
Verilator builds each merged unit once instead of once per instance. Yosys
does not always write the same netlist for two copies with the same RTL, and
such a copy stays a module of its own. The rewrite prints, for each
definition, how many modules it merged into how many.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Unit kept
     - Instances at 1-1-1-9
     - Instances at 2-2-2-10
   * - rf_fp_add
     - 11
     - 22
   * - rf_fp_mul
     - 5
     - 10
   * - rf_fpu_pipe
     - 1
     - 2
   * - rf_sampz_lane
     - 1
     - 2
   * - rf_keccak_sponge
     - 3
     - 3
   * - rf_keccak_reduce
     - 3
     - 3

``make gls-top`` then builds the top-level testbench with
``RF_GATE_LEVEL`` defined, which instantiates ``rf_falcon_build`` from the
netlist in place of ``rf_falcon``, and runs ``degree_2`` (LOAD_KEY, SIGN_DET,
SIGN and VERIFY at logn 2) with cases from the model for the netlist's build,
from random initial state (``+verilator+rand+reset+2``). The boot compares
the ``BUILD`` register with the build of the cases. The gate-level build
leaves out everything that reads inside the engine:

* The proof properties bound into the units and the wipe probe.
* The two hierarchical checks of the top-level testbench (wipe state at the
  rise of ``rst_n`` and the sponge 2 flag of ``rf_sign_front``).
* The random, abort, wipe, wipe-rule, degree-rule, zeroize and fault test
  groups and ``abort_cases``.
* The F-context busy flag. The testbench uses it to decide whether an F job
  found the context free when its descriptor was fetched. At gate level
  every F job (LOAD_KEY, SIGN, SIGN_DET) is judged as one that may have
  waited, so its ``cycles`` field must lie within the interval at the ports
  instead of equal it. VERIFY keeps the exact check.

The netlist is built without ``--assert``, so the port assertions of the
testbench (address, data and response held while stalled) do not run
either. Every other check of ``degree_2`` runs as on the RTL, including the
entries, the signature bytes and the bus monitor.

Reset from X
~~~~~~~~~~~~

``make gls-top-reset`` simulates the same netlist in Icarus with the
platform's UDP cell models, in which every flop and every macro word is X at
time zero. ``dv/gls/tb_rf_gls_reset.sv`` holds ``rst_n`` low from time zero
for 8 cycles with every input known (no request on the AXI4-Lite slave, every
ready of the AXI4 master high, no response, no TRNG word), releases it and
samples the outputs below once per cycle, half a period after the rising
edge, for ``GLS_RESET_CYCLES`` cycles (200). Every sampled bit must be 0 or 1.

The combinational cells of the platform's models are built of gate
primitives, and the target writes each such cell of the netlist as assign
lines of the same gates, whose X behaviour is the same. The flops keep their
UDP tables, in copies without the timing sections, which Icarus ignores
anyway.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Interface
     - Outputs checked
   * - AXI4-Lite slave
     - ``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``,
       ``s_axil_bresp[1:0]``, ``s_axil_arready``, ``s_axil_rvalid``,
       ``s_axil_rresp[1:0]``
   * - AXI4 master
     - ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``,
       ``m_axi_arvalid``, ``m_axi_rready``
   * - TRNG
     - ``trng_ready``
   * - Interrupt
     - ``irq``

Address, data, ID, length and burst outputs are not checked, because they
are defined only while their valid is high.

Coverage
--------

``make coverage`` runs ``make test`` and ``make test-slow`` again with every
testbench built for Verilator line, branch and user coverage
(``--coverage-line`` and ``--coverage-user``) in ``build/coverage``, then
``degree_9_each_opcode`` and ``degree_10_each_opcode`` on the default build
(``make coverage-degrees``). Each of these two runs one job of each opcode
at its degree, because no test of ``make test`` or ``make test-slow`` starts
jobs at logn 9 or 10 on the default build. Neither is part of ``make test`` or
``make ci``. Toggle coverage is not collected.
Each simulation writes its own coverage file and names it in a run list before
it starts. ``scripts/coverage_report.py`` then merges every file with
``verilator_coverage`` into ``build/coverage/report/merged.dat``, writes the
annotated sources into ``build/coverage/report/annotated``, the uncovered
points into ``uncovered.txt`` and the summary into ``summary.txt``. The
summary gives each unit and each file in it. A unit is one folder of
``rtl/``, and the script holds the list of units (``UNITS``). The target
fails in each of these cases:

* a test fails, or a coverage file of the run list is missing or cannot be
  read;
* a folder of ``rtl/`` is not in the unit list, or a listed unit has no
  folder;
* a unit has no line point or no branch point;
* a file of a unit contains an ``always`` block but has no point in any run,
  because no instrumented build compiled it;
* a unit is below the target in lines or in branches;
* no functional point is found.

The summary ends with one ``FAIL`` line per failure, or with a ``PASS`` line.
It is written in full in every case. When coverage files are missing, it is
made from those present and its figures are partial. Like ``make test``, the
target needs the Python packages of ``dv/requirements.txt`` (the environment
that ``.ci/run`` sets up).
Under an outer ``make -j`` each Verilator build takes its compile jobs from
the outer job slots.

Verilator block points are counted as lines, and its ``if``/``else`` and
``?:`` points as branches. A point counts as hit when any instance hit it in
any run. Line and branch coverage must each reach 90 % in every unit. No
point is excluded by hand, and two kinds of point are left out of the figures
and counted in columns of their own:

* points inside an `` `ifndef SYNTHESIS`` block, which holds the assertions
  and the other simulation-only checks of a module;
* points inside a function body. Verilator 5.052 never counts them: a
  three-arm function called on every clock edge reads zero on every arm. The
  logic that uses a function's result is counted.

The figures below come from one run of ``make coverage`` on the RTL before
``rtl/ntru`` and ``rtl/kgen`` were added, so these two folders have no row.
No complete run of ``make coverage`` has been made on the current tree. The
run merges 102 coverage files: the 59 top-level tests of ``make test-top`` at the
default build, ``degree_9_each_opcode`` and ``degree_10_each_opcode`` of
``make coverage-degrees``, the 14 tests of the three corner builds of
``make test-top-builds`` (``build_sign_det``, ``degree_2``, ``degree_3`` and
``tape_flush_between_jobs`` on each, and ``max_logn_half_one`` on the two
``MAX_LOGN`` 9 builds) and 27 unit runs. The unit runs are ``test-centers``
at its six lane and pipe counts, ``test-const``, ``test-dma`` and ``test-hostq`` with both
slaves, ``test-fctx``, ``test-fft`` at one and two pipes, ``fpu_p1``,
``fpu_p2``, ``test-keccak``, ``test-ntt``, ``test-ram`` on the macro models
and on the flops, ``test-sampz-fp``, ``test-sampz``, ``seq_unit``,
``top_smoke``, ``test-tree``, ``test-tree-sys-p1`` and ``test-tree-sys-p2``.
Every test of the run passed, and the signatures of the four builds matched.

.. list-table::
   :header-rows: 1
   :widths: 16 24 20 20 10 10

   * - Folder
     - Units
     - Lines
     - Branches
     - Simulation-only
     - In functions
   * - ``rtl/hostq``
     - rf_hostq
     - 98.6 % (72 of 73)
     - 98.0 % (145 of 148)
     - 5
     - 6
   * - ``rtl/dma``
     - rf_dma
     - 100.0 % (61 of 61)
     - 99.0 % (99 of 100)
     - 0
     - 0
   * - ``rtl/keccak``
     - rf_keccak
     - 96.9 % (62 of 64)
     - 95.5 % (63 of 66)
     - 0
     - 11
   * - ``rtl/fpu``
     - rf_fpu
     - 98.9 % (93 of 94)
     - 100.0 % (124 of 124)
     - 25
     - 9
   * - ``rtl/fft``
     - rf_fft
     - 100.0 % (134 of 134)
     - 99.4 % (179 of 180)
     - 17
     - 17
   * - ``rtl/keyx``
     - rf_keyx, rf_key_regions
     - 100.0 % (88 of 88)
     - 98.9 % (174 of 176)
     - 5
     - 0
   * - ``rtl/tree``
     - rf_tree
     - 96.6 % (86 of 89)
     - 97.8 % (88 of 90)
     - 0
     - 21
   * - ``rtl/sampz``
     - rf_sampz
     - 100.0 % (82 of 82)
     - 100.0 % (96 of 96)
     - 0
     - 9
   * - ``rtl/sign``
     - rf_sign
     - 100.0 % (112 of 112)
     - 99.1 % (226 of 228)
     - 5
     - 0
   * - ``rtl/ntt``
     - rf_ntt
     - 97.3 % (110 of 113)
     - 100.0 % (142 of 142)
     - 5
     - 32
   * - ``rtl/seq``
     - rf_seq
     - 95.5 % (106 of 111)
     - 97.8 % (219 of 224)
     - 0
     - 17
   * - ``rtl/const``
     - rf_const
     - 97.4 % (38 of 39)
     - 97.7 % (84 of 86)
     - 0
     - 29
   * - ``rtl/common``
     - shared pieces
     - 100.0 % (26 of 26)
     - 100.0 % (40 of 40)
     - 0
     - 3
   * - ``rtl/top``
     - rf_falcon, rf_fctx
     - 100.0 % (18 of 18)
     - 98.6 % (71 of 72)
     - 9
     - 0

Unreachable points
~~~~~~~~~~~~~~~~~~

The points below were not hit in the run above, and no directed case can
reach them, for the reason given. They are named by their lines in the
current sources. ``build/coverage/report/uncovered.txt`` lists every point
that was not hit.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Points
     - Reason
   * - ``default`` arms: ``rf_const.sv`` 327, ``rf_fpu_divsqrt.sv`` 195,
       ``rf_hostq.sv`` 344, ``rf_keccak_sponge.sv`` 384, ``rf_ntt_core.sv``
       293, 429 and 531, ``rf_seq.sv`` 510 and 622, ``rf_seq_vctx.sv`` 170,
       ``rf_seq_verify.sv`` 286, ``rf_tree.sv`` 364, ``rf_tree_leaf.sv`` 365
       and 407
     - Each ``case`` names every value its state or step register can take
       after reset, so the ``default`` arm never runs.
   * - ``rf_dma_timer.sv`` 14 (the held value of the saturating count)
     - The stall counter saturates only after 2^32 - 1 stalled cycles.
   * - ``rf_hostq_cpl.sv`` 141 (``then`` arm of the cycle saturation)
     - The cycle count saturates only for a job of 2^32 or more cycles.
   * - ``rf_seq_vctx.sv`` 140 (``aborted`` check of a VERIFY)
     - Unreachable in the engine, because ``rf_hostq`` completes an aborted
       descriptor before dispatch itself and always hands jobs over with
       ``aborted`` low. ``seq_unit`` does not send an aborted VERIFY.
   * - ``rf_const.sv`` 324 (``else``, a window write waiting for the table
       port)
     - The port is busy only during a twiddle lookup, which rf_fft makes
       for the FFT, split, merge and constant-operand passes and rf_ntt for
       its transforms. Those run only within a job, while rf_hostq holds the
       window locked, and the wipe after an F job issues clear passes only.
       ``test-const`` makes its lookups with the lock held.
   * - ``rf_const.sv`` 326 (``else``, a window read withdrawn before its
       reply)
     - rf_hostq holds a window read until it is taken (assertion
       ``a_const_rd_hold`` of ``rf_hostq_lite``, also proved by
       ``formal-lite``).
   * - ``rf_hostq.sv`` 331 and ``rf_hostq_cpl.sv`` 136 (``else`` of the
       command handshake of a descriptor fetch and of a completion write)
     - The host client of rf_dma has one read and one write at a time. The
       next command comes only after the burst of the previous one has left
       the command splitter of rf_dma and its read buffer has taken the
       command, so the ready is low only in the first cycle after reset,
       when neither the fetch nor the completion writer is in its command
       state.
   * - ``rf_fctx.sv`` 298 (full pass owner FIFO)
     - The FIFO holds one entry per pass open in rf_fft and is flushed with
       it. rf_fft keeps at most 7 passes open (assertion ``a_open_bound``),
       so the FIFO of depth 8 always has room.
   * - ``rf_fft_ports.sv`` 221 (``else`` of the leaf wait count at 15)
     - After two refused cycles the leaf is urgent and loses only to the write
       ports on its bank, and the requesters hold the row while it waits
       (assertion ``a_leaf_row_held``). Writes land a fixed 18 or 19 cycles
       after issue at one and two pipes, and a chained phase issues its first
       item at least five cycles after the last item of the phase before, so a
       run of writes to one bank lies within one phase. The rows of a phase
       keep that run to five cycles at any base, because no three rows r, r + 2
       and r + 4 have the same bit parity and butterflies with k = 0 issue by
       cycle parity. The count therefore stops at 7 (assertion
       ``a_leaf_wait_bound``).
   * - ``rf_sign.sv`` 648 (``then`` arm of a walk that ends at the round
       limit)
     - A walk ends at the limit only when one sampler pair rejects for 64
       rounds. The tape is SHAKE256 output of a seed hashed from the TRNG
       words or the key and message, so no input can be chosen to make it
       happen. ``test-tree`` reaches the limit in rf_tree with a crafted
       tape.
   * - ``rf_sign.sv`` 690 (``else`` of the wait for the norm pipeline)
     - Every s2 coefficient that enters the two-stage norm pipeline is also
       loaded into rf_ntt, and the check starts only after the registered
       done of that load has been seen, at least three cycles after the last
       coefficient, when the pipeline is empty.
   * - ``rf_sign_pack.sv`` 65 (``then`` arm of the byte count after a beat)
     - Bytes are added only while fewer than 16 are held, 8 for a salt word
       and 2 for a coefficient, starting from zero, so the count reaches
       exactly 16 and a beat never leaves more behind.
   * - ``rf_seq.sv`` 711 (``then`` arm, region pending at the release of an
       F job) and 749 (``else`` arm, ZEROIZE claim during a constant write)
     - ``wipe_regions`` comes from a constant-window write, which rf_hostq
       refuses while ``CTRL.DISPATCH`` is set or any context is busy
       (``const_lock``), and rf_seq takes no job until every pending wipe
       has started. No region is therefore pending while context F holds it,
       and no ZEROIZE claims a region in the cycle of such a write.
       ``seq_unit`` drives ``wipe_regions`` itself and does not do either.
   * - ``rf_seq.sv`` 730 and both arms of 732 (a region returned by an F job
       cut before its start)
     - When a job is cut before its start, it holds only the regions of its
       own key, because the end of the first wipe of a LOAD_KEY has already
       returned the partner region of an earlier ``MAX_LOGN`` key. The
       ZEROIZE that cuts the job takes every region of that key, so no region
       is left to return. ``seq_unit`` cuts LOAD_KEY jobs at this point.
   * - ``rf_keyx_tree.sv`` 315, 319 and 326 (``else`` of the leaf write,
       the normalization pass and the scaling passes of a leaf)
     - The leaf write is offered only when every pass of rf_keyx has
       written back, and during a LOAD_KEY no other flow issues passes, so
       the work memory has no other access to grant first. The three passes
       that follow are single-phase, and rf_fft has no pass open before the
       first, so its two-entry command queue holds at most one of them when
       the next is offered, and each is taken in the cycle it is offered.
   * - ``rf_keccak_sponge.sv`` 190 (``then`` arm of the absorb byte clamp)
     - Every caller absorbs an rf_dma beat or a word of at most 16 bytes.
   * - ``rf_keccak_sponge.sv`` 295 and 330 (``FINAL`` to a sponge that
       squeezes, ``SAVE`` of a sponge that squeezes)
     - rf_sign_front and rf_seq_verify send one ``FINAL`` per hash, after an
       ``INIT`` or a ``RESTORE`` and the absorbs. The only ``SAVE``, in
       rf_keyx_load, follows the absorb of the key image.
   * - ``rf_keccak_sponge.sv`` 371 (``else`` of ``HAS_TAPE``)
     - Only rf_sign_front sends ``SQUEEZE_TAPE``, and only to sponge 0, the
       one built with the tape.
   * - ``rf_tree.sv`` 345 (``else`` of the leaf job handshake)
     - The leaf engine returns to idle in the cycle it reports done, and the
       walker offers its next leaf only after that report, so the leaf engine
       is always ready.
   * - ``rf_tree_leaf.sv`` 339 (``else`` of the first tb0 issue)
     - The operands of the step are the l10 reads, issued as the leaf starts.
       They have returned long before the first merge ends, after a sampler
       pair of at least 78 cycles, and the merge result clears the wait, so
       the step issues in its first cycle.

The ``else`` arm of the round number test of ``rf_keccak_round.sv`` (line
80) was counted once in ``random_s2`` and once in ``random_s3``. A sponge
requests the round only while it permutes, with its round counter at 0 to
23, and the counter reads 24 only after the last round, when the request has
dropped. Both tests start from random register values
(``+verilator+rand+reset+2``), so the count most likely comes from the
counter's value before reset. The cycle of the count has not been found.


Functional cover points
~~~~~~~~~~~~~~~~~~~~~~~

The functional points are covergroups in ``dv/top/rf_cover_points.sv``, which
is bound into ``rf_falcon`` in the coverage builds of the top-level testbench
only. Verilator returns 0 from ``get_coverage()``, so the hit counts are read
from the covergroup bins of the merged coverage data, which
``summary.txt`` lists one per line. A completion takes its opcode from the
dispatch of its job, or from the head buffer for an entry that hostq writes
itself. An abort is placed in the step that the job is in when the abort
reaches it. The logn of a ``ZEROIZE`` is that of the key it wipes. The counts
below are from the run above. The crosses are shown, and the single
coverpoints they are made of (opcode, logn, offset, length, queue and mode)
were hit wherever a cross bin was.

Completions by opcode and status (``cg_completion``), with an unknown opcode
and a failed descriptor fetch as opcodes of their own, and the SIGN and
SIGN_DET jobs that completed after one or more norm restarts:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Bin
     - Hits
   * - ``load_key_ok``
     - 288
   * - ``load_key_dma_error``
     - 1
   * - ``load_key_aborted``
     - 37
   * - ``load_key_invalid``
     - 37
   * - ``sign_ok``
     - 107
   * - ``sign_verify_fail``
     - 2
   * - ``sign_dma_error``
     - 1
   * - ``sign_aborted``
     - 29
   * - ``sign_invalid``
     - 51
   * - ``sign_limit``
     - 4
   * - ``sign_det_ok``
     - 502
   * - ``sign_det_verify_fail``
     - 3
   * - ``sign_det_dma_error``
     - 3
   * - ``sign_det_aborted``
     - 49
   * - ``sign_det_invalid``
     - 148
   * - ``sign_det_limit``
     - 6
   * - ``verify_ok``
     - 205
   * - ``verify_verify_fail``
     - 161
   * - ``verify_dma_error``
     - 3
   * - ``verify_aborted``
     - 25
   * - ``verify_invalid``
     - 10
   * - ``zeroize_ok``
     - 106
   * - ``zeroize_invalid``
     - 11
   * - ``unknown_aborted``
     - 4
   * - ``unknown_invalid``
     - 269
   * - ``failed_fetch_dma_error``
     - 2
   * - ``restarts.sign``
     - 37
   * - ``restarts.sign_det``
     - 131


Jobs started by opcode and logn (``cg_degree``):

.. list-table::
   :header-rows: 1
   :widths: 16 9 9 9 9 9 9 9 9 9

   * - Opcode
     - logn 2
     - logn 3
     - logn 4
     - logn 5
     - logn 6
     - logn 7
     - logn 8
     - logn 9
     - logn 10
   * - ``load_key``
     - 164
     - 149
     - 7
     - 2
     - 2
     - 2
     - 2
     - 3
     - 1
   * - ``sign``
     - 67
     - 63
     - 5
     - 1
     - 1
     - 1
     - 1
     - 1
     - 1
   * - ``sign_det``
     - 283
     - 258
     - 6
     - 2
     - 2
     - 2
     - 2
     - 3
     - 1
   * - ``verify``
     - 252
     - 107
     - 15
     - 2
     - 2
     - 2
     - 2
     - 1
     - 4
   * - ``zeroize``
     - 25
     - 26
     - 3
     - 1
     - 1
     - 1
     - 1
     - 3
     - 2


Messages at dispatch by offset within a 16-byte block and by length
(``cg_message``), for the signing jobs and for VERIFY:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Offset
     - SIGN, SIGN_DET
     - VERIFY
   * - 0
     - 43
     - 10
   * - 1
     - 62
     - 22
   * - 2
     - 71
     - 19
   * - 3
     - 67
     - 139
   * - 4
     - 45
     - 15
   * - 5
     - 73
     - 14
   * - 6
     - 45
     - 20
   * - 7
     - 73
     - 10
   * - 8
     - 41
     - 18
   * - 9
     - 43
     - 22
   * - 10
     - 57
     - 24
   * - 11
     - 45
     - 15
   * - 12
     - 49
     - 19
   * - 13
     - 56
     - 14
   * - 14
     - 69
     - 19
   * - 15
     - 60
     - 17

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Length
     - SIGN, SIGN_DET
     - VERIFY
   * - ``zero``
     - 58
     - 8
   * - ``one``
     - 15
     - 7
   * - ``fifteen``
     - 7
     - 3
   * - ``sixteen``
     - 7
     - 3
   * - ``seventeen``
     - 3
     - 3
   * - ``over_one_burst``
     - 26
     - 33


Sampler pairs, aborts by step, slave errors by DMA client, bus timeouts by
channel, ring wraps and the full completion ring, and dispatches by queue and
priority mode:

.. list-table::
   :header-rows: 1
   :widths: 24 50 26

   * - Covergroup
     - Bin
     - Hits
   * - ``cg_sampler``
     - ``cp_rounds.one``
     - 3,338
   * - ``cg_sampler``
     - ``cp_rounds.two``
     - 3,445
   * - ``cg_sampler``
     - ``cp_rounds.three_or_more``
     - 4,047
   * - ``cg_sampler``
     - ``cp_limit.limit``
     - 4
   * - ``cg_sampler``
     - ``cp_discard.speculative_trial_discarded``
     - 10,830
   * - ``cg_abort``
     - ``cp_phase.head_buffer``
     - 8
   * - ``cg_abort``
     - ``cp_phase.descriptor_fetch``
     - 18
   * - ``cg_abort``
     - ``cp_phase.key_read``
     - 3
   * - ``cg_abort``
     - ``cp_phase.key_expansion``
     - 18
   * - ``cg_abort``
     - ``cp_phase.message_hash``
     - 5
   * - ``cg_abort``
     - ``cp_phase.ffsampling``
     - 26
   * - ``cg_abort``
     - ``cp_phase.signature_write``
     - 15
   * - ``cg_abort``
     - ``cp_phase.verify_message_read``
     - 4
   * - ``cg_slave_error``
     - ``cp_client.read_descriptor_fetch``
     - 2
   * - ``cg_slave_error``
     - ``cp_client.read_f_context``
     - 3
   * - ``cg_slave_error``
     - ``cp_client.read_v_context``
     - 3
   * - ``cg_slave_error``
     - ``cp_client.write_completion``
     - 1
   * - ``cg_slave_error``
     - ``cp_client.write_signature``
     - 3
   * - ``cg_timeout``
     - ``cp_channel.ar``
     - 4
   * - ``cg_timeout``
     - ``cp_channel.r``
     - 4
   * - ``cg_timeout``
     - ``cp_channel.aw``
     - 5
   * - ``cg_timeout``
     - ``cp_channel.w``
     - 4
   * - ``cg_timeout``
     - ``cp_channel.b``
     - 4
   * - ``cg_ring``
     - ``cp_descriptor_wrap.queue[0]``
     - 3
   * - ``cg_ring``
     - ``cp_descriptor_wrap.queue[1]``
     - 4
   * - ``cg_ring``
     - ``cp_descriptor_wrap.queue[2]``
     - 1
   * - ``cg_ring``
     - ``cp_descriptor_wrap.queue[3]``
     - 1
   * - ``cg_completion_ring``
     - ``cp_event.wrap``
     - 1
   * - ``cg_completion_ring``
     - ``cp_event.full``
     - 39,597
   * - ``cg_dispatch``
     - queue 0 strict, weighted
     - 868, 130
   * - ``cg_dispatch``
     - queue 1 strict, weighted
     - 333, 142
   * - ``cg_dispatch``
     - queue 2 strict, weighted
     - 224, 95
   * - ``cg_dispatch``
     - queue 3 strict, weighted
     - 152, 92


Every one of the 198 bins was hit.

The ``KEYGEN`` points came later and are not among those 198 bins. A
``KEYGEN`` completion is counted in ``cg_keygen_completion`` only, and an
abort that reaches a running ``KEYGEN`` in ``cg_keygen_abort`` only. An
``INVALID`` completion of a ``KEYGEN`` that context F started comes from the
expansion checks, and one that never started from the descriptor. A rejection
is counted when ``rf_kgen_sample``, ``rf_kgen_check`` or ``rf_ntru`` reports
it to ``rf_kgen``, and the flags when ``rf_kgen`` starts.

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - Covergroup
     - Bins
     - Counts
   * - ``cg_keygen_reject``
     - ``range``, ``parity``, ``norm``, ``gram_schmidt``, ``invertible``,
       ``solve_gcd``, ``solve_size``, ``solve_fg_range``,
       ``solve_reduction``
     - Each rejection reason of Arithmetic and operation order, section Key
       generation failures, the three ``size`` conditions of the solve as
       one bin.
   * - ``cg_keygen_completion``
     - ``ok``, ``dma_error``, ``aborted``, ``limit``,
       ``invalid_descriptor``, ``invalid_expansion``, and
       ``cp_ok_after_rejects.rejected``
     - Each status of Interface, section Key generation, and an ``OK``
       after one rejected candidate or more.
   * - ``cg_keygen_flags``
     - ``trng_seed``, ``memory_seed``, ``trng_seed_export``,
       ``memory_seed_export``
     - Each combination of ``flags`` bits 0 and 1.
   * - ``cg_keygen_abort``
     - ``seed``, ``candidate``, ``ntru_solve``, ``expansion``,
       ``output_write``
     - The phase of ``rf_kgen`` that an abort or a cutting ``ZEROIZE``
       reaches.

These points were read from one coverage build of the top-level testbench
(``make BUILD=build/coverage COVERAGE=1 test-top-cases test-top-build``) and
``dv/top/run_tests.py`` with the arguments of ``make test-top``, run on the
``KEYGEN`` tests only, and merged by ``scripts/coverage_report.py``. Only
``keygen_invalid_descriptors`` finished and passed. It hit
``invalid_descriptor`` 14 times and none of the other 24 ``KEYGEN`` bins.
The other ``KEYGEN`` tests did not finish within the time of the run, and
``make coverage`` has not been run with these points.

Scenarios
~~~~~~~~~

These scenarios were planned before the functional points and are reached by
construction in the tests named. Those that the functional points also count
are named above.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Point
     - Reached by
   * - Every status code for every opcode that can return it
     - In part, as ``cg_completion`` counts. ``sign_limit`` reaches LIMIT of
       a SIGN with TRNG input. ``fault_verify_fail`` reaches VERIFY_FAIL of a
       SIGN and a SIGN_DET, and ``fault_sampler_limit`` LIMIT of both at the
       64-round limit, by fault injection.
   * - Every row of the abort table in Interface, section Abort, and a
       dropped abort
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
     - ``test-sampz`` reaches the limit, and ``fault_sampler_limit`` at the
       top level by fault injection. At the top level ``cg_sampler`` counts
       the pairs by rounds, and read-ahead records are not counted.
   * - A SIGN with one restart or more
     - ``restart_limit_one`` and ``sign_trng``.
   * - A ZEROIZE that cuts the F job during expansion, during sampling and
       during the signature write
     - ``seq_unit`` with a stand-in F flow. At the top level
       ``zeroize_mid_sampling`` cuts a job during expansion and during
       sampling, and no test during the signature write.
   * - A VERIFY that waits for the F job on ``rf_ntt``
     - ``test-ntt``. Not reached at the top level.
   * - A DMA burst split at a 4 KB boundary, and every message offset 0 to 15
     - ``test-dma`` and ``sign_det_messages`` split bursts.
       ``message_shapes`` places messages at every offset in both contexts.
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
Where a proof needs an invariant to close, the invariant is an assertion of the
harness, so the bounded tasks check it too. Every property has cover statements
that show it is not vacuous, and a cover task fails on any cover it does not
reach. The header of each ``.sby`` file names the engine and depth of every
task.

A proof is unbounded where abc pdr or k-induction closes it. Otherwise it is a
bounded model check from reset, and its depth is compared with the states the
property talks about. A depth that is not shown to reach all of them is listed
in Known issues.

.. list-table::
   :header-rows: 1
   :widths: 6 14 40 26 14

   * - ID
     - Block
     - Property
     - Target, method and depth
     - Status
   * - F1
     - ``rf_hostq``
     - Completion entries leave in descriptor order per queue, no job or
       completion names an index that has already been written, and a queue
       has at most one job in flight. The proof limits host writes to ``CTRL``,
       ``ABORT`` and queues 0 and 1, and its covers open all four queues.
       The opcode is free, so ``KEYGEN`` descriptors take part, also while a
       ``ZEROIZE`` hold keeps one in its head buffer.
     - ``formal-hostq``, bounded, 28 cycles
     - passes
   * - F2
     - ``rf_seq``, ``rf_key_regions``
     - Only the F job that owns a region reaches its port, never while the
       region is wiped. A ZEROIZE never shares a region with the F job, and a
       ZEROIZE of an F region takes it over in the next cycle. The region
       wipe of a constant-window write comes only while no context holds a
       job, because the window accepts writes only then. A region being
       expanded is reached only by the ``LOAD_KEY`` or ``KEYGEN`` that expands
       it, and a ``SIGN`` holds only a region in use. A region becomes
       ``VALID`` only when a ``SIGN`` releases it or when the expanding job
       hands over an ``OK`` result that no ``ZEROIZE`` cut off, and it is then
       ``VALID`` unless a constant-window write has marked it for wiping. An
       expanding job that completes with any other status leaves every region
       it claimed ``EMPTY`` or to a ``ZEROIZE``. An F job that a ``ZEROIZE``
       cuts off before its hand-over completes ``ABORTED``, and its entry
       leaves the sequencer before the entry of that ``ZEROIZE``. The opcode
       and the F results are free, so every property covers ``KEYGEN``.
     - ``formal-seq``, bounded, 32 cycles at logn 2 and 3
     - passes
   * - F3
     - ``rf_tree``
     - The stack stays within logn + 1 frames (and within logn - 2, since
       leaves sit at logn 2), and a walk completes within its bound when the
       passes and the leaf engine answer in time. The harness holds a pass
       back while seven are open, the most rf_fft holds, and an answer always
       frees a place before that pass has waited 4 cycles, so the limit never
       meets the rule that takes a pass within 4 cycles.
     - ``formal-tree``, unbounded at logn 2 (abc pdr, bound 24) and logn 3
       (k-induction at 72, bound 80), the stack alone at logn 4 bounded to 40
       cycles, logn 5 bounded to 64 cycles
     - passes
   * - F4
     - ``rf_dma``, ``rf_hostq_lite``
     - AXI4 master rules: address and data held stable until ready, bursts of
       16-byte INCR beats, at most 16 beats, no 4 KB crossing, at most 8
       bursts outstanding, ``m_axi_rready`` and ``m_axi_bready`` high.
       AXI4-Lite slave rules: responses held stable until taken, a response
       only for an accepted request, at most one request owed per channel,
       ``OKAY`` or ``SLVERR`` only, no ready or valid in reset.
     - ``formal-dma``, bounded, 24 cycles (cancel rules 13).
       ``formal-lite``, unbounded (abc pdr)
     - passes
   * - F5
     - ``rf_sampz``
     - Each trial returns its result exactly the fixed latency after its
       start, with its own call. The lane datapath is cut.
     - ``formal-sampz``, unbounded (k-induction at 4)
     - passes
   * - F6
     - ``rf_fifo``, ``rf_skid``
     - Count, ready and valid match the entries held, and entries leave in
       order with their data. The FIFO at depths 3 and 4.
     - ``formal-fifo``, unbounded (abc pdr)
     - passes
   * - F7
     - ``rf_ntru_ntt``, ``rf_ntru_mont``, ``rf_ntru_conv``,
       ``rf_ntru_approx``
     - Two copies of a sequencer that share only the kind, logn 2 and timing
       of their commands, with free operands, addresses, primes, memory data
       and (for ``rf_ntru_conv``) lane results and bounds, keep ``done``,
       ready and busy equal, and ``done`` comes exactly ``op_cycles`` after
       the command. The NTT operations include the pairings. The copies of
       ``rf_ntru_conv`` also share the word count (1 to 3, or 0 to 3 for the
       twiddle build and a CRT step), and a second harness runs them at logn
       0 with 1 to 12 words (0 to 12 for a CRT step), without the twiddle
       build. The copies of ``rf_ntru_approx`` share
       any word count of at least 1 and a free stream ready, keep their
       stream valid and ``last`` equal, give n beats with ``last`` on the
       n-th, and take ``op_cycles`` when ready stayed high. The NTT and
       approximation checks are repeated at logn 1. Two multipliers give
       their result exactly ``MONT_LATENCY`` cycles after issue.
     - ``formal-ntru``. ``rf_ntru_ntt`` and ``rf_ntru_mont`` unbounded
       (``prove``, ``prove1``, abc pdr) and bounded to 80 cycles (``bmc``).
       ``rf_ntru_approx`` unbounded (``prove_approx``, ``prove_approx1``).
       ``rf_ntru_conv`` bounded to 130 cycles (``bmc_conv``, ``bmc_small``)
     - passes
   * - F8
     - ``rf_ntru_gcd``
     - Two copies with the same ``start``, ``logn``, ``wipe`` and ``kill`` and
       free operands keep equal control state, so they request, finish and
       stop for a kill together, and a kill leaves the unit idle with no
       request and no ``done`` in the next cycle, at any logn of the build.
       The datapath (RAM reads, lane words and carries, matrix registers) is
       cut to free values. One job from reset with free operands pulses
       ``done`` exactly at cycle 523 at logn 2 and 701 at logn 3, and at no
       other cycle.
     - ``formal-ntru-gcd``. ``prove2`` and ``prove10`` (builds of
       ``MAX_LOGN`` 2 and 10) unbounded (k-induction at 3). ``latency2`` and
       ``latency3`` bounded (abc bmc3, 560 and 740 cycles)
     - passes
   * - F9
     - ``rf_kgen_sample``
     - Two copies that share the timing of every handshake, flush and wipe
       and the logn of every candidate, with free stream words, base key
       table, scalars and read addresses, keep ready, ``done_valid``, read
       responses, ``busy`` and ``wipe_done`` equal, so the timing of a
       candidate does not depend on its words. ``wipe_done`` comes exactly
       ``kgen_wipe_latency`` after a wipe, and a flush leaves the unit idle
       with no ``done_valid`` and no read response in the next cycle. The
       unit is not in the engine, so these properties are not bound into the
       top-level testbench.
     - ``formal-kgen``, build of ``MAX_LOGN`` 2, unbounded (``prove``, abc
       pdr)
     - passes
   * - F10
     - ``rf_kgen_check``
     - Two copies that share the timing of every handshake, flush and wipe,
       the logn of every check, the scalars and the completions of ``rf_fft``
       with the flag of the comparison, with free coefficients from the
       store and from ``rf_ntt``, keep every request valid and its fields
       other than the coefficient values, ``busy``, ``wipe_done`` and
       ``done_valid`` equal, and their results differ at most between a pass
       and an invertibility failure. The timing of the checks therefore does
       not depend on f, g or NTT(f). A flush leaves the unit idle with no
       request and no ``done_valid`` in the next cycle. The completions are
       not tied to the commands, so the proof holds for any behaviour of
       ``rf_fft`` and ``rf_ntt`` that both copies see. Applied to a copy of
       the tree, a store that ends on the first zero and a coefficient stream
       that waits on one coefficient value each made the proof fail.
     - ``formal-kgen-check``, build of ``MAX_LOGN`` 2, unbounded (``prove``,
       abc pdr)
     - passes
   * - F11
     - ``rf_kgen_image``
     - Two copies that share the timing of every handshake, flush and wipe,
       the logn of every image and the ``last`` flag of the solver stream,
       with free coefficients from the store and from the solver, keep every
       request valid, ``read_req``, ``small_out_ready``, ``image_valid``,
       the ``bytes``, ``last`` and ``err`` of every beat, ``busy`` and
       ``wipe_done`` equal, so the timing of an image does not depend on the
       key. A flush leaves the unit idle with no request and no beat in the
       next cycle. Applied to a copy of the tree, a FIFO that holds one
       coefficient value for a cycle made the proof fail.
     - ``formal-kgen-image``, build of ``MAX_LOGN`` 2, unbounded (``prove``,
       abc pdr)
     - passes
   * - F12
     - ``rf_ntru_msub``
     - Two copies that share the kind, logn, both word counts (1 to 511 at
       logn 2, 1 to 4 at logn 0, 1 and 3 to 10), the shift and the timing of
       their commands, with free addresses,
       bounds and memory data, keep ``done``, ready, busy and their read and
       write requests equal, issue at most one memory request a cycle, and
       ``done`` comes exactly ``op_cycles`` after the command. The harness
       states the counters, the slot events and the result stage of each
       copy as functions of the cycles since the command, and proves them
       too.
     - ``formal-ntru-msub``, unbounded (k-induction at 3), ``prove`` at
       logn 2 and ``prove0`` to ``prove10`` at the other logn
     - passes
   * - F13
     - ``rf_kgen``
     - The controller with its seed, feed and h units runs jobs of logn 2 in
       a build of ``MAX_LOGN`` 3 with ``KEYGEN_LIMIT`` 1 or 2. The sampler,
       the checks, the solver and the image unit are cut, and each answers
       within an assumed bound from its start (sampler 2,119 cycles, checks
       317, solver 4,096, ``rf_keyx`` 512 and 16 after an abort). The DMA,
       the TRNG, sponge 0, ``rf_ntt`` and the key region answer every
       handshake within 2 waiting cycles. An abort ends the job ``ABORTED``
       within 32 cycles, and no DMA command is offered from the abort until
       the end of the job. ``rf_fctx_job`` holds the abort until then, as the
       harness assumes. The bound from abort to completion entry is 256
       cycles at ``MAX_LOGN`` 3 (doc/interface.rst, Key generation, Abort and
       zeroize), and the 32 cycles and the F wipe of 26 cycles lie inside
       it. The abort rules are bound into the top-level testbench without
       the time bound, because the neighbours there are not bounded.
     - ``formal-kgen-flow``, bounded, 48 cycles. ``formal-kgen-flow-prove``
       (k-induction at 28) is undecided
     - bounded check passes, unbounded proof undecided (Known issues)

The covers of each target are listed below with the cycle in which the cover
task reached them.

.. list-table::
   :header-rows: 1
   :widths: 10 60 30

   * - ID
     - Cover
     - Task and cycle
   * - F1
     - A completion written on each of queues 0 to 3
     - ``queues``, cycle 19
   * - F1
     - A second completion of one queue, and one of queue 1 after one of
       queue 0
     - ``queues``, cycles 26 and 27
   * - F1
     - An abort that names the job held by each of the three contexts
     - ``queues``, cycle 15
   * - F1
     - A ``KEYGEN`` dispatched to context F after it waited behind a
       ``ZEROIZE`` of its regions, and the completion entry of a ``KEYGEN``
       written
     - ``queues``, cycles 15 and 23
   * - F1
     - The completion FIFO pointer wraps while the ring refuses every write
     - ``wrap``, cycle 35
   * - F2
     - A region of each half expanded by a LOAD_KEY under F ownership
     - ``cover``, cycle 12
   * - F2
     - A region of each half read by a SIGN while in use
     - ``cover``, cycle 20
   * - F2
     - A region of each half zeroized by a ZEROIZE
     - ``cover``, cycle 9
   * - F2
     - A ZEROIZE takes a region from the F job, also while the job is stopped
     - ``cover``, cycles 10 and 15
   * - F2
     - A host abort stops a running F job
     - ``cover``, cycle 15
   * - F2
     - A ``KEYGEN`` started in context F, one that completes ``OK`` with its
       regions ``VALID``, and one that completes with another status with its
       regions ``EMPTY``
     - ``cover``, cycles 14, 16 and 13
   * - F2
     - A ``ZEROIZE`` cuts off a running ``KEYGEN``, and completes after the
       ``KEYGEN`` it cut off
     - ``cover``, cycles 15 and 14
   * - F3
     - A whole walk at logn 2 and at logn 3
     - ``cover2``, cycle 7, ``cover3``, cycle 21
   * - F3
     - A leaf under the deepest stack of logn 4 (one saved frame), and two
       passes open
     - ``cover4``, cycles 9 and 8
   * - F3
     - A leaf under the deepest stack of logn 5 (two saved frames), two
       passes open, and a pass waiting while seven are open
     - ``cover5``, cycles 12, 8 and 59
   * - F4
     - A 16-beat read ending at a page boundary, a one-beat write in the last
       block of a page, 8 reads outstanding, a write response
     - ``dma`` ``cover``, cycles 5, 5, 13 and 9
   * - F4
     - A write command split into a ninth burst, a write burst waiting with
       8 writes outstanding, and a timeout fault, also on R and on B
     - ``dma`` ``cover`` and ``bus``, cycles 12, 13, 7, 8 and 9
   * - F4
     - A cancelled read and write still completing on the bus, and a new
       read after a cancel has drained
     - ``dma`` ``cover``, cycles 6, 6 and 5
   * - F4
     - AXI4-Lite responses held under back-pressure, window reads and writes
       held until taken, a write and a read response together, and a write
       and a read taken in the cycle after the previous response
     - ``lite`` ``cover``, cycles 5 and 6
   * - F5
     - A trial accepted, a trial rejected, and a result with five trials in
       flight
     - ``sampz`` ``cover``, cycle 80
   * - F5
     - The sixth trial of a full lane returns, started while five trials
       were in flight
     - ``sampz`` ``full``, cycle 145
   * - F6
     - A full FIFO popped after a wrap, a full skid buffer popped
     - ``fifo`` and ``skid`` ``cover``, cycles 7 and 4
   * - F7
     - Each of the four NTT operations completes at logn 2
     - ``ntru`` ``cover``, cycles 41 (forward), 62 (inverse), 24 (product)
       and 24 (scale)
   * - F7
     - Each of the four conversions completes at logn 2
     - ``ntru`` ``cover_conv``, cycles 28 (residues), 37 (a CRT step and
       the centering) and 124 (twiddle build)
   * - F9
     - A wipe finished, a read answered, a beat of two words and one of one
       word taken, and a flush during a candidate
     - ``kgen`` ``cover``, cycles 9, 5, 3, 3 and 3
   * - F10
     - A pass in one copy beside an invertibility failure in the other, a
       Gram-Schmidt failure, a wipe finished, and a flush while an NTT
       command is offered
     - ``kgen_check`` ``cover``, cycles 16, 10, 3 and 10
   * - F11
     - The last beat of an image whose data differ between the copies, a
       wipe finished, and a flush while the solver stream is taken
     - ``kgen_image`` ``cover``, cycles 24, 3 and 14
   * - F7
     - The residues, a CRT step and the centering complete at logn 0
     - ``ntru`` ``cover_small``, cycles 28 (residues) and 37 (a CRT step and
       the centering)
   * - F12
     - ``NTRU_MSUB`` and ``NTRU_SUBSH`` complete at logn 2
     - ``ntru_msub`` ``cover``, cycles 43 (``NTRU_MSUB``) and 31
       (``NTRU_SUBSH``)
   * - F13
     - An abort during the seed read and in a SAMPLE phase, and a job ended
       ``ABORTED`` by an abort
     - ``kgen_flow`` ``cover``, cycles 4, 15 and 6

No cover of F9 reaches ``done_valid``, which first rises 2,056 cycles after
reset. A bounded run to that depth (abc bmc3) reached 300 cycles in about 5
minutes and was stopped. The equality of ``done_valid`` is therefore proved
without a cover that shows a candidate ending. ``test-kgen-sample`` ends 210
candidates.

Induction was tried on every property at logn 2 and 3. These did not close:

* F1. k-induction without invariants fails at depth 6 on the completion
  order. The invariants it needs span the head buffers, the three contexts,
  the completion FIFO and the writer, and they have not been written.
* F2. k-induction at depth 8 failed four times, first without invariants.
  Each failure showed a missing relation between the region table, the F and
  ZEROIZE masks and the F state, and each relation found was added as an
  assertion. The last counterexample pairs an F state with masks it never
  holds.
* F4. abc pdr proved 12 of the 15 assertions of the master task within four
  minutes and was stopped undecided on the rest. Induction was not tried.

F5 closes by k-induction at depth 4. Without invariants, operations of trials
that never started sat in the adder and multiplier pipelines of the induction
state and collided with a real trial. The harness now ties every stage to the
start history, with the offsets below from the start of a trial. A trial
started k + 1 cycles ago is bit k of the history, so an operation issued o
cycles after the start sits in stage s when bit s + o is set.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Stage
     - Issue offsets in cycles
   * - Adder
     - 0, 4, 18 and 33
   * - Multiplier
     - 1, 3, 4, 8, 13, 22 and 28
   * - Horner loop entry
     - 38, then one pass every 3 cycles up to pass 13 at 74

The same invariants fix the slot of each trial, the call held for it until
the Horner loop takes it, the trial count, the phase and the 13-cycle spacing
of the trials in flight.

Depths of the bounded proofs:

* F1 at 28 cycles. The first completion of a queue is written at cycle 19
  and a second one of the same queue at cycle 26, so the depth holds two jobs
  of a queue and their completion writes. It does not reach a ring index past
  63 or a full completion FIFO with ring writes, so it is not enough.
* F2 at 32 cycles. Every claim cover is reached by cycle 20, so the depth
  holds a LOAD_KEY or a KEYGEN from dispatch to completion and a ZEROIZE that
  takes its region, but not every order of several jobs per context, so it is
  not shown to be enough.
* F4 at 24 cycles, the cancel rules at 13. Eight reads are outstanding at
  cycle 13, a write command is split into a ninth burst at cycle 12 and a
  timeout fault is recorded at cycle 7, also without cancel (``bus``). The
  harness keeps the timeout below 64 cycles. The timers count at most one a
  cycle, so in a shorter run a larger limit never expires, as with 0, and
  nothing is lost. A read command of more than 8 bursts needs about 100 beats
  through the 32-beat read buffer and is not reached, so the depth is not
  enough.
* F3 at logn 4, the stack alone, at 40 cycles. The deepest stack is reached
  at cycle 9, but the depth is not shown to reach every stack state.
* F7 for ``rf_ntru_ntt`` at 80 cycles, beyond the longest operation at logn 2
  (the inverse NTT, 60 cycles). The prove task covers it without a bound.
* F7 for ``rf_ntru_conv`` at 130 cycles, beyond the longest conversion at
  logn 2 (the twiddle build, 122 cycles) and at logn 0 with up to 12 words (a
  CRT step of 12 words, 123 cycles), so every conversion started from reset
  ends inside the bound. abc pdr did not decide the two-copy harness
  of ``rf_ntru_conv`` reliably within the 900 s limit (doc/known_issues.rst),
  so it has no prove task. Every control register of ``rf_ntru_conv`` is set
  again when a command is accepted, so each command starts from the state
  that follows reset. That argument is not machine-checked.
* F8 latency at 560 and 740 cycles, beyond the done pulse of the one job at
  523 and 701 cycles. Lockstep and the kill are unbounded.
* F13 at 48 cycles. The seed intake ends and the first SAMPLE phase starts
  within the depth, but a SAMPLE phase lasts 3,600 cycles, so no later phase
  and no abort during the checks, the solve, the expansion or the output
  writes is reached. The depth is not enough, and the completion of a whole
  job within a stated number of cycles is not checked.
* F3 at logn 5 at 64 cycles. A pass first waits with seven passes open at
  cycle 59, so the depth holds the open limit of rf_fft against the take and
  answer rules of the harness. A whole walk is longer, so the walk bound is
  not checked at logn 5.

Wall time of each target on the eight-core machine shared with other runs.
The first three rows were timed with ``sby -j 2``. ``formal-tree``,
``formal-dma`` and ``formal-sampz`` were timed with ``sby -j 1`` at a load
average near 30, and ``formal-ntru``, ``formal-ntru-gcd``, ``formal-kgen``,
``formal-kgen-check`` and ``formal-kgen-image`` through their make targets,
which also call ``sby -j 1``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Wall time
   * - ``formal-fifo`` and ``formal-lite``
     - 2 min 6 s together
   * - ``formal-hostq``
     - 3 min 33 s through its make target with the ``KEYGEN`` covers
       (``prove`` 73 s, ``queues`` 70 s, ``wrap`` 68 s)
   * - ``formal-seq``
     - 4 min 5 s through its make target with the ``KEYGEN`` properties and
       covers (``logn2`` done after 36 s, ``logn3`` after 72 s)
   * - ``formal-tree``
     - about 11 min (``logn2`` 15 s, ``logn3`` 185 s, ``stack4`` and
       ``cover2`` to ``cover4`` 75 s together, ``open5`` 111 s, ``cover5``
       271 s)
   * - ``formal-dma``
     - 6 min 50 s for the four tasks in one call (``prove`` done after 253 s)
   * - ``formal-sampz``
     - about 5 min (``prove`` 23 s, ``cover`` 59 s, ``full`` 243 s)
   * - ``formal-ntru``
     - 22 min 41 s with ``make -j4 formal-ntru``, which runs its eight
       calls side by side, at a load near 8, with every task passing
       (``bmc_small`` the last to finish)
   * - ``formal-ntru-gcd``
     - 2 min 55 s at a load near 20 (``prove2`` 15 s, ``prove10`` 20 s,
       ``latency2`` 78 s, ``latency3`` 152 s)
   * - ``formal-kgen``
     - 4 min 39 s at a load near 13 (``prove`` 277 s, ``cover`` 2 s)
   * - ``formal-kgen-check``
     - 11 s for both tasks (``prove`` 6 s, ``cover`` 10 s)
   * - ``formal-kgen-image``
     - 24 s for both tasks at a load near 5 (``prove`` 8 s, ``cover`` 15 s)
   * - ``formal-kgen-flow``
     - 2 min 58 s with ``formal-kgen-flow-prove`` running beside it
       (``bmc`` 149 s, ``cover`` done after 176 s).
       ``formal-kgen-flow-prove`` ends undecided after 5 min 27 s
   * - ``formal-ntru-msub``
     - 9 min 19 s (``prove`` 209 s, ``cover`` 37 s, ``prove0`` to
       ``prove8`` 9 to 37 s each, ``prove9`` 60 s, ``prove10`` 104 s)

Mutants
-------

A mutant is a one-line fault applied to a copy of the tree, never to the tree
itself, so the rows of ``dv/mutants/mutants.tsv`` are deliberate test bugs.
``scripts/mutants.py draw`` picks lines with ``shuf`` from a seeded stream and
picks each fault from a fixed list of operators. A unit draw takes lines of one
unit, split between control logic and datapath. A region draw takes lines of
one path between units, given by file and line range in the script. The table
holds the old text, the new text and the catching test of every row, and its
``scope`` column says which target runs the row. A row leaves the table only if
the mutant does not build or its line is gone, and later draws only add rows.
When the tree changes, ``scripts/mutants.py relocate`` moves each row to its
line's new place.

A row is killed when a check of a simulation that ran fails, which includes an
assertion and the testbench's cycle watchdog. A build error, a generator error,
a crash before the simulation or a wall-clock time-out is no kill and fails
the run. A surviving mutant gets a new or a stronger test, or is shown
equivalent and waived with its argument in its row. At most two rows may be
waived.

``make mutants`` runs the rows of scope ``unit`` against unit tests, as part of
``make ci``. ``make mutants-full`` runs the rows of scope ``top`` outside CI,
each on its own top-level build compiled at ``-O1``. These rows sit on paths
that only the top-level testbench reaches. A new top row runs
``test-top-mutant``, which runs top-level tests in a fixed order, cheapest
first, and stops at the first failure. Once the row is killed, its test is the
top-level test that failed.

The table holds 80 rows. The 68 unit rows are five per unit, except rf_keyx,
which has four since M28 left the table when the registered tree-stack push of
rf_keyx rewrote its line, rf_dma, which has four since M59 left it (below),
and rf_ntru, which has ten since M82 and M84 left it when the row reads and
writes of ``rf_ntru_conv`` were rewritten for the conversions below 16
coefficients. The 12 top rows are on the paths below. M10 and
M20 left the table before this layout,
M10 when the per-pipe twiddle copies it mutated were replaced by one shared
table, and M32 was drawn in its place. Rows whose lines moved into new files
when units were split follow them. Where a line now occurs more than once in
its file, ``relocate`` takes the copy nearest the old place, as for M30 and
M68 after the wipe of the F context was added. M19 first mutated the clear of
``hold_valid`` at a command start in ``rf_dma_rd_buffer``. Since the flush
branch was added there, the copy of that line nearest its old place is the
reset value, and the row now mutates that.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Region
     - Rows
     - Lines
   * - ``seq_share``
     - M63, M64
     - unit sharing and region ownership in ``rf_seq``
   * - ``fctx_arb``
     - M65
     - pass and port arbitration in ``rf_fctx``
   * - ``abort_wipe``
     - M67, M68
     - the abort and wipe path in ``rf_fctx_job`` and the wipe sequencers of
       ``rf_key_regions``
   * - ``dma_mux``
     - M69, M70
     - the client multiplexers of ``rf_dma_rd`` and ``rf_dma_wr``
   * - ``det_seed``
     - M71, M72
     - the seed derivation of SIGN_DET in ``rf_sign_front``
   * - ``cycle_count``
     - M73
     - the cycle counter of ``rf_hostq``
   * - ``cpl_writer``
     - M74
     - the completion writer ``rf_hostq_cpl``

Results
~~~~~~~

The unit counts below come from the ``make mutants`` step of ``make ci`` on
the current tree, which fails on any row that is not killed and not waived.
Every unit row was killed except M31 and M32, which are waived as
equivalent. The top counts come from the ``make mutants-full`` runs described
after the table.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 28

   * - Unit
     - ``make mutants`` rows
     - killed
     - ``make mutants-full`` rows
     - killed
     - Not killed
   * - ``rf_fpu``
     - 5
     - 5
     - 0
     - 0
     -
   * - ``rf_keccak``
     - 5
     - 5
     - 0
     - 0
     -
   * - ``rf_ntt``
     - 5
     - 5
     - 0
     - 0
     -
   * - ``rf_const``
     - 5
     - 4
     - 0
     - 0
     - M32, waived
   * - ``rf_fft``
     - 5
     - 5
     - 0
     - 0
     -
   * - ``rf_hostq``
     - 5
     - 5
     - 2
     - 2
     -
   * - ``rf_dma``
     - 4
     - 4
     - 2
     - 2
     -
   * - ``rf_sampz``
     - 5
     - 4
     - 0
     - 0
     - M31, waived
   * - ``rf_tree``
     - 5
     - 5
     - 0
     - 0
     -
   * - ``rf_seq``
     - 5
     - 5
     - 2
     - 2
     -
   * - ``rf_keyx``
     - 4
     - 4
     - 1
     - 1
     -
   * - ``rf_sign``
     - 5
     - 5
     - 2
     - 2
     -
   * - ``rf_fctx``, ``rf_fctx_job``
     - 0
     - 0
     - 3
     - 3
     -
   * - ``rf_ntru``
     - 12
     - 12, in earlier runs
     - 0
     - 0
     -



The top rows were run with ``scripts/mutants.py run`` and the arguments of
``make mutants-full``, two rows at a time and the rows named in a chosen order,
while the machine ran at a load of 13 to 27. A row took 11 to 16 minutes,
almost all of it the top-level build. M65 and M70 ran on the design after
the F datapath was held at zero during every wipe, and the other rows on the
design before it. No row has run on the design since the F read buffer of
``rf_dma`` is cleared while context F has no flow. These changes do not touch
the mutated lines. All 12 rows were killed, and the test of each is now the
top-level test that failed.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Row
     - Result
     - Failing test and check
   * - M63
     - killed
     - ``degree_2``. No region is ever free, so the wipe polls after reset
       time out and the LOAD_KEY hang ends on the testbench's job watchdog.
   * - M64
     - killed
     - ``load_key_regions``, after ``degree_2``, ``invalid_descriptors`` and
       ``abort_cases`` passed. Two SIGN_DET jobs end VERIFY_FAIL instead of
       OK.
   * - M65
     - killed
     - ``strict_dispatch``, after the nine tests before it in
       ``test-top-mutant`` passed. The dispatch order under strict priority
       differs from the expected one.
   * - M66
     - killed
     - ``degree_2``. The bus monitor sees writes outside every output buffer
       during the first LOAD_KEY.
   * - M67
     - killed
     - ``degree_2``. The key-region wipe never starts, so the wipe polls time
       out and the LOAD_KEY hang ends on the job watchdog.
   * - M68
     - killed
     - ``degree_2``. The reset check of the F-context wipe state.
   * - M69
     - killed
     - ``degree_2``. The assertion ``a_cancel_held`` of ``rf_dma_wr``.
   * - M70
     - killed
     - ``degree_2``. The assertion ``a_ar_issued_new`` of ``rf_dma_rd``, as
       in the earlier run.
   * - M71
     - killed
     - ``degree_2``. SIGN_DET signatures differ from the model.
   * - M72
     - killed
     - ``degree_2``. The check of the sponge 2 sent flag of
       ``rf_sign_front``.
   * - M73
     - killed
     - ``degree_2``. The ``cycles`` field of jobs that waited in the head
       buffer exceeds the interval at the ports.
   * - M74
     - killed
     - ``degree_2``. The ``cycles`` field of every completion differs from
       the interval at the ports.

M68 and M72 cannot change the ports. M68 sets ``wipe_ntt_done`` at reset, and
the flag is cleared on the only way into the wipe before it is read. M72 sets
``s_sent`` at the end of the TRNG salt of a SIGN, where the flag is never read
before the next step of the hash clears it. Two checks of internal state were
therefore added to every top-level test (Top-level testbench, above), and
these rows were run only with them in place. In each of the two runs the
other new check passed through the whole of ``degree_2``. Both checks also
passed in ``invalid_descriptors`` and ``abort_cases`` of the M64 run, which
mutates ``rf_seq`` only. The other top-level tests have not run with them.

``scripts/mutants.py`` judged M64, M66, M71, M73 and M74 not run,
although each log holds the failing checks above. ``run_tests.py`` shows only
the first four error lines of a failing test, and those held no
``TEST FAILED`` line. The script now also counts the testbench's own
``ERROR [cycle]`` lines, and judges the saved logs of these rows killed.

The rows of ``rf_ntru`` were drawn in two unit draws of six rows each, three
in control logic and three in the datapath. M75 to M80 lie in
``rf_ntru_ntt``, ``rf_ntru_mont`` and ``rf_ntru_lane``, and M81 to M86 (seed
2) in ``rf_ntru_word``, ``rf_ntru_conv`` and ``rf_ntru_ntt``, of which M82
and M84 have left the table. Each row is caught by ``test-ntru``. They were
run against ``test-ntru`` on the trees on which the unit was built, first M75
to M80, then all twelve after the conversions were added, and the ten that
remain after the conversions below 16 coefficients were reworked, and every
row was killed each time. They are not part of the
``.ci/run`` whose counts the table gives. ``make mutants`` runs them with the
other unit rows in ``make ci``.

M87 to M92 lie in ``rf_ntru_gcd`` and its matrix and multiplier files, drawn
by one unit draw limited to those files (``--files '^rf_ntru_gcd'``, seed
``gcd1``), three in control logic and three in the datapath. Each is caught
by ``test-ntru-gcd``, and all six were killed when they were first run.

M93 to M111 lie in ``rtl/kgen`` (six rows each on ``rf_kgen_sample``,
``rf_kgen_check`` and ``rf_kgen_image``, seed ``kgen1``, and M105 on
``rf_kgen_sample``, seed ``kgen2``), caught by ``test-kgen-sample``,
``test-kgen-check`` and ``test-kgen-image``. M95 was drawn on a condition of
the word buffer of ``rf_kgen_sample`` that always held, so the mutant could
not change its behaviour. The condition and the branch behind it were
removed, the row left the table with its line, and M105 was drawn in its
place. M96, M98, M102 and M109 first survived, each a reset or idle value of
a register that the next cycle overwrites. The assertions
``a_check_follows_coef``, ``a_check_stage_clear``, ``a_done_of_check`` and
``a_idle_clear`` now hold those registers at their idle values, and all four
are killed. M112 to M127 lie in the new parts of the solver: M112 to M119 in
the multiply-subtract, approximation, clear and conversion sequencers
(``test-ntru``), M120 to M123 in ``rf_ntru_babai`` and M124 to M127 in the
controller (``test-ntru-ctrl``). M120 makes the parity toggle of the
reduction stand still, which only the real ``rf_fft`` shows. It survived
``test-ntru-babai`` and ``test-ntru-babai-units`` until the second run of
each case in ``test-ntru-babai-units`` was started on the other cycle
parity, and its row now names that test. M125 and M127 first ran into the
wall-clock limit, which is no kill. ``test-ntru-ctrl`` now stops a case
that runs past twice its solve cycles plus its intake, reads and wipe, and
kills both. M66 left the table when the write command steering of
``rf_fctx`` it sat on was rewritten to serve ``rf_kgen``, and M16, M26, M42,
M63 to M65, M68 and M73 follow their lines, which moved. M82 and M84 left the
table when the conversion lines they sat on
were rewritten.

