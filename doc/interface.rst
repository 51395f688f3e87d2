Interface
=========

Richford-PQC (top module ``rf_falcon``) is a Falcon signature engine driven
through descriptor rings in system memory. Firmware writes 64-byte descriptors
into one of four rings and advances the ring's tail register. The engine
fetches each descriptor over an AXI4 master, runs the job, writes the
output buffer, and appends a 16-byte entry to a completion ring. Parameter-set
constants and twiddle tables are written by firmware into a constant store
behind the register port before any job is dispatched.

All figures in this document refer to the default build (two sampler lanes, two
FP pipes, two key slots, ``MAX_LOGN`` 10) unless a build parameter is named.

Ports
-----

All ports are synchronous to ``clk`` (333 MHz). ``rst_n`` is asserted
asynchronously and released synchronously inside the engine.

.. list-table::
   :header-rows: 1
   :widths: 26 8 10 56

   * - Signal
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock.
   * - ``rst_n``
     - in
     - 1
     - Active-low asynchronous reset.
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1
     - AXI4-Lite write address handshake.
   * - ``s_axil_awaddr``
     - in
     - 16
     - Write byte address. Bits 1:0 are ignored.
   * - ``s_axil_awprot``
     - in
     - 3
     - Ignored.
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1
     - AXI4-Lite write data handshake.
   * - ``s_axil_wdata``
     - in
     - 32
     - Write data.
   * - ``s_axil_wstrb``
     - in
     - 4
     - Ignored. A write updates the whole 32-bit register or word.
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1
     - Write response handshake.
   * - ``s_axil_bresp``
     - out
     - 2
     - ``OKAY`` (0) or ``SLVERR`` (2).
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1
     - AXI4-Lite read address handshake.
   * - ``s_axil_araddr``
     - in
     - 16
     - Read byte address. Bits 1:0 are ignored.
   * - ``s_axil_arprot``
     - in
     - 3
     - Ignored.
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1
     - Read data handshake.
   * - ``s_axil_rdata``
     - out
     - 32
     - Read data (zero with ``SLVERR``).
   * - ``s_axil_rresp``
     - out
     - 2
     - ``OKAY`` (0) or ``SLVERR`` (2).
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1
     - AXI4 read address handshake.
   * - ``m_axi_arid``
     - out
     - 4
     - Read ID.
   * - ``m_axi_araddr``
     - out
     - 64
     - Read byte address, always 16-byte aligned.
   * - ``m_axi_arlen``
     - out
     - 8
     - Beats minus one, 0 to 15.
   * - ``m_axi_arsize``
     - out
     - 3
     - Constant 4 (16 bytes).
   * - ``m_axi_arburst``
     - out
     - 2
     - Constant 1 (INCR).
   * - ``m_axi_arcache``
     - out
     - 4
     - Constant ``0011``.
   * - ``m_axi_arprot``
     - out
     - 3
     - Constant ``000``.
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1
     - Read data handshake. ``m_axi_rready`` is held high outside reset.
   * - ``m_axi_rid``
     - in
     - 4
     - Read response ID.
   * - ``m_axi_rdata``
     - in
     - 128
     - Read data.
   * - ``m_axi_rresp``
     - in
     - 2
     - Read response.
   * - ``m_axi_rlast``
     - in
     - 1
     - Last beat of a burst.
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1
     - AXI4 write address handshake.
   * - ``m_axi_awid``
     - out
     - 4
     - Write ID.
   * - ``m_axi_awaddr``
     - out
     - 64
     - Write byte address, always 16-byte aligned.
   * - ``m_axi_awlen``
     - out
     - 8
     - Beats minus one, 0 to 15.
   * - ``m_axi_awsize``
     - out
     - 3
     - Constant 4 (16 bytes).
   * - ``m_axi_awburst``
     - out
     - 2
     - Constant 1 (INCR).
   * - ``m_axi_awcache``
     - out
     - 4
     - Constant ``0011``.
   * - ``m_axi_awprot``
     - out
     - 3
     - Constant ``000``.
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1
     - Write data handshake.
   * - ``m_axi_wdata``
     - out
     - 128
     - Write data.
   * - ``m_axi_wstrb``
     - out
     - 16
     - Always all ones.
   * - ``m_axi_wlast``
     - out
     - 1
     - Last beat of a burst.
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1
     - Write response handshake.
   * - ``m_axi_bid``
     - in
     - 4
     - Write response ID.
   * - ``m_axi_bresp``
     - in
     - 2
     - Write response.
   * - ``trng_valid``, ``trng_ready``
     - in, out
     - 1
     - Random word handshake.
   * - ``trng_data``
     - in
     - 64
     - Random word, byte 0 in bits 7:0.
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled interrupt status bit is set.

AXI4 master
~~~~~~~~~~~

Bursts are INCR with 16-byte beats, at most 16 beats long, and never cross a
4 KB boundary. At most 8 read bursts and 8 write bursts are outstanding. The
engine may use any ID and relies only on the AXI ordering rules for responses
of one ID. A read burst is issued only when the requesting unit can take all
its beats, so ``m_axi_rready`` stays high outside reset. Each write beat has
all strobes set, and an output buffer is written in whole 16-byte blocks.
The write data of a burst never waits for ``m_axi_awready``, so a slave may
hold ``m_axi_awready`` low until it sees ``m_axi_wvalid``.
Reads of a buffer that does not start or end on a 16-byte boundary fetch the
whole 16-byte blocks that contain it and discard the bytes outside it.

A response of ``SLVERR`` or ``DECERR`` is a slave error. It ends the job that
owns the transfer with ``DMA_ERROR`` (see `Errors`_). A missing handshake is a
bus fault, described under `Bus timeout`_.

AXI4-Lite slave
~~~~~~~~~~~~~~~

The slave takes one read and one write at a time. Its ready signals may stay low
for several cycles, but no access is lost. Accesses below ``0x8000``
reach the register file and accesses from ``0x8000`` to ``0xFFFF`` reach the
page of the constant store that ``CONST_PAGE`` selects (see `Constant
store`_).

When the later of the AW and W handshakes of a register write is in cycle T,
the register holds the new value from cycle T + 2, and ``s_axil_bvalid`` rises
in that cycle. A read of a register returns the value the register holds in
the cycle after its AR handshake. A read that meets a write of the same
register therefore returns the old value when its AR handshake is in cycle T
or earlier, and the new value when it is in cycle T + 1 or later. These
offsets hold for the register file. A window access may take a few cycles
more, and a window read whose AR handshake follows the write response of a
window write returns the new word. To keep the register offsets fixed, the
slave takes no AW or W handshake while ``s_axil_bvalid`` is high and no AR
handshake while ``s_axil_rvalid`` is high.

Register map
------------

Offsets are byte addresses on the AXI4-Lite port. Fields not listed are
reserved. They read as zero, and writes to them are ignored. A write to a
read-only register or field completes with ``OKAY`` and changes nothing. A read
of the write-only ``ABORT`` register returns zero with ``OKAY``. A read or a
write of an offset below ``0x8000`` that is not in the map completes with
``SLVERR``, returns zero data and changes nothing.

.. list-table::
   :header-rows: 1
   :widths: 14 24 10 16 36

   * - Offset
     - Name
     - Access
     - Reset
     - Summary
   * - ``0x0000``
     - ``ID``
     - RO
     - ``0x52460101``
     - Block identifier and version.
   * - ``0x0004``
     - ``BUILD``
     - RO
     - build
     - Build parameters.
   * - ``0x0008``
     - ``CTRL``
     - RW
     - ``0x0``
     - Dispatch enable and arbitration mode.
   * - ``0x000C``
     - ``STATUS``
     - RO, W1C
     - ``0x0``
     - Engine state and sticky error flags.
   * - ``0x0010``
     - ``CONST_VALID``
     - RW1S
     - ``0x0``
     - Constant store loaded.
   * - ``0x0014``
     - ``RESTART_LIMIT``
     - RW
     - ``0xFFFF``
     - Norm restarts allowed per SIGN.
   * - ``0x0018``
     - ``DMA_TIMEOUT``
     - RW
     - ``0x00010000``
     - Bus timeout in cycles, 0 disables.
   * - ``0x001C``
     - ``ABORT``
     - WO
     - n/a
     - Abort one descriptor.
   * - ``0x0020``
     - ``IRQ_STATUS``
     - W1C
     - ``0x0``
     - Interrupt causes.
   * - ``0x0024``
     - ``IRQ_ENABLE``
     - RW
     - ``0x0``
     - Interrupt enables.
   * - ``0x0028``
     - ``WEIGHTS``
     - RW
     - ``0x01010101``
     - Queue weights for weighted dispatch.
   * - ``0x002C``
     - ``FAULT``
     - RO
     - ``0x0``
     - Bus fault record.
   * - ``0x0030``
     - ``FAULT_ADDR_LO``
     - RO
     - ``0x0``
     - Bus fault address, bits 31:0.
   * - ``0x0034``
     - ``FAULT_ADDR_HI``
     - RO
     - ``0x0``
     - Bus fault address, bits 63:32.
   * - ``0x003C``
     - ``KEYGEN_LIMIT``
     - RW
     - ``0x0400``
     - Rejected candidates allowed per ``KEYGEN``.
   * - ``0x0048``
     - ``CONST_PAGE``
     - RW
     - ``0x0``
     - Page of the constant store seen in the window.
   * - ``0x0100 + 0x20*q``
     - ``Qq_BASE_LO``
     - RW
     - ``0x0``
     - Descriptor ring base of queue q, bits 31:0.
   * - ``0x0104 + 0x20*q``
     - ``Qq_BASE_HI``
     - RW
     - ``0x0``
     - Descriptor ring base of queue q, bits 63:32.
   * - ``0x0108 + 0x20*q``
     - ``Qq_HEAD``
     - RO
     - ``0x0``
     - Oldest descriptor of queue q not yet completed.
   * - ``0x010C + 0x20*q``
     - ``Qq_TAIL``
     - RW
     - ``0x0``
     - Doorbell, next free entry of queue q.
   * - ``0x0110 + 0x20*q``
     - ``Qq_ENABLE``
     - RW
     - ``0x0``
     - Queue q fetch enable.
   * - ``0x0200``
     - ``CPL_BASE_LO``
     - RW
     - ``0x0``
     - Completion ring base, bits 31:0.
   * - ``0x0204``
     - ``CPL_BASE_HI``
     - RW
     - ``0x0``
     - Completion ring base, bits 63:32.
   * - ``0x0208``
     - ``CPL_HEAD``
     - RW
     - ``0x0``
     - Completion entries consumed by firmware.
   * - ``0x020C``
     - ``CPL_TAIL``
     - RO
     - ``0x0``
     - Next completion entry the engine writes.
   * - ``0x8000`` to ``0xFFFF``
     - constant window
     - RW
     - not reset
     - Constant store page, one 32-bit word every 4 bytes.

The queue index q runs from 0 to 3. Offsets ``0x14`` to ``0x1C`` inside each
queue block are not mapped.

Register fields
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 10 24 10 38

   * - Register
     - Bits
     - Field
     - Access
     - Description
   * - ``ID``
     - 7:0
     - ``MINOR``
     - RO
     - Minor version, 1.
   * -
     - 15:8
     - ``MAJOR``
     - RO
     - Major version, 1.
   * -
     - 31:16
     - ``NAME``
     - RO
     - ``0x5246``, ASCII ``R`` in bits 31:24 and ``F`` in bits 23:16. Version
       1.1 reads ``0x52460101``.
   * - ``BUILD``
     - 7:0
     - ``LANES``
     - RO
     - SamplerZ lanes (1, 2 or 4).
   * -
     - 15:8
     - ``PIPES``
     - RO
     - FP pipes (1 or 2).
   * -
     - 23:16
     - ``SLOTS``
     - RO
     - Key slots (1 to 4).
   * -
     - 31:24
     - ``MAX_LOGN``
     - RO
     - Largest logn (9 or 10). The default build reads ``0x0A020202``.
   * - ``CTRL``
     - 0
     - ``DISPATCH``
     - RW
     - Jobs are handed to contexts only while set.
   * -
     - 1
     - ``WEIGHTED``
     - RW
     - 0 selects strict priority, 1 weighted round robin.
   * - ``STATUS``
     - 0
     - ``IDLE``
     - RO
     - No job in any context, no key-region wipe running or pending, no
       descriptor fetch or completion write outstanding, completion FIFO
       empty. ``IDLE`` is also clear while context F wipes after a job, and
       when nothing else holds it clear it is set from the cycle after the
       context is free again (see `Wipe after a job`_). After a bus fault
       ``IDLE`` depends only on the fault wipes of contexts F and V and is
       set once both have finished, 2^MAX_LOGN + 22 cycles after the timeout
       count expires (see `Bus timeout`_).
   * -
     - 1
     - ``WIPE_DONE``
     - RO
     - Set when the wipe after reset of every key region and of contexts F
       and V has finished (see `Reset`_). Cleared by an accepted
       constant-window write and set again when the wipe of every key region
       that the write starts has finished.
   * -
     - 2
     - ``FAULT``
     - RO
     - Bus fault recorded. Sticky until reset.
   * -
     - 3
     - ``CPL_ERROR``
     - RO
     - A completion write received a slave error. Sticky until reset.
   * -
     - 4
     - ``ABORT_DROPPED``
     - W1C
     - An abort fell outside its queue's window and was dropped.
   * - ``CONST_VALID``
     - 0
     - ``VALID``
     - RW1S
     - Writing 1 sets it and writing 0 has no effect. Cleared by reset and by
       every accepted constant-window write.
   * - ``RESTART_LIMIT``
     - 15:0
     - ``LIMIT``
     - RW
     - A SIGN or SIGN_DET whose count of norm restarts reaches this value ends
       with ``LIMIT``. 0 behaves as 1.
   * - ``DMA_TIMEOUT``
     - 31:0
     - ``CYCLES``
     - RW
     - Bus timeout in cycles. 0 disables the timeout.
   * - ``KEYGEN_LIMIT``
     - 15:0
     - ``LIMIT``
     - RW
     - A ``KEYGEN`` whose count of rejected candidates reaches this value
       ends with ``LIMIT`` (see `Key generation`_). 0 behaves as 1.
   * - ``CONST_PAGE``
     - 0
     - ``PAGE``
     - RW
     - Page of the constant store that the window shows, 0 or 1.
   * - ``ABORT``
     - 5:0
     - ``INDEX``
     - WO
     - Ring index of the descriptor to abort.
   * -
     - 9:8
     - ``QUEUE``
     - WO
     - Queue of the descriptor to abort.
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - 0
     - ``CPL``
     - W1C, RW
     - A completion entry was written.
   * -
     - 1
     - ``FAULT``
     - W1C, RW
     - A bus fault was recorded.
   * -
     - 2
     - ``CPL_ERROR``
     - W1C, RW
     - A completion write failed.
   * -
     - 3
     - ``ABORT_DROPPED``
     - W1C, RW
     - An abort was dropped.
   * - ``WEIGHTS``
     - 8q+7:8q
     - ``WEIGHT_q``
     - RW
     - Weight of queue q. 0 behaves as 1.
   * - ``FAULT``
     - 0
     - ``VALID``
     - RO
     - A fault is recorded. Sticky until reset.
   * -
     - 6:4
     - ``CHANNEL``
     - RO
     - Channel that timed out: 0 AR, 1 R, 2 AW, 3 W, 4 B.
   * -
     - 9:8
     - ``QUEUE``
     - RO
     - Queue of the descriptor that owns the transfer.
   * -
     - 21:16
     - ``INDEX``
     - RO
     - Ring index of that descriptor.
   * - ``FAULT_ADDR_LO``, ``FAULT_ADDR_HI``
     - 31:0
     - ``ADDR``
     - RO
     - Start address of the burst that timed out.
   * - ``Qq_BASE_LO``
     - 31:6
     - ``ADDR``
     - RW
     - Ring base, 64-byte aligned. Bits 5:0 read as zero.
   * - ``Qq_BASE_HI``
     - 31:0
     - ``ADDR``
     - RW
     - Ring base, bits 63:32.
   * - ``Qq_HEAD``
     - 5:0
     - ``INDEX``
     - RO
     - Index of the oldest descriptor whose completion entry has not been
       written.
   * - ``Qq_TAIL``
     - 5:0
     - ``INDEX``
     - RW
     - Index of the next free ring entry.
   * - ``Qq_ENABLE``
     - 0
     - ``ENABLE``
     - RW
     - Descriptors of the queue are fetched only while set.
   * - ``CPL_BASE_LO``
     - 31:4
     - ``ADDR``
     - RW
     - Completion ring base, 16-byte aligned. Bits 3:0 read as zero.
   * - ``CPL_BASE_HI``
     - 31:0
     - ``ADDR``
     - RW
     - Completion ring base, bits 63:32.
   * - ``CPL_HEAD``
     - 7:0
     - ``INDEX``
     - RW
     - Index of the next entry firmware will read.
   * - ``CPL_TAIL``
     - 7:0
     - ``INDEX``
     - RO
     - Index of the next entry the engine writes.

``IRQ_STATUS`` bits are set by their events whatever ``IRQ_ENABLE`` holds.
An event in the cycle of a write that clears its bit, in ``IRQ_STATUS`` or
``STATUS.ABORT_DROPPED``, leaves the bit set.
``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is nonzero. Clearing
``IRQ_STATUS.FAULT`` or ``IRQ_STATUS.CPL_ERROR`` lowers the interrupt but
leaves the sticky ``STATUS`` and ``FAULT`` bits set.

A write to a base register takes effect at the next descriptor fetch of that
queue, or at the next completion entry that the writer starts. Firmware sets the
bases before it enables a queue or dispatch.

Descriptor rings
----------------

Each queue has a ring of 64 entries of 64 bytes at its base address. Entry i is
at ``BASE + 64*i``. A ring is empty when ``HEAD == TAIL`` and holds at most 63
outstanding descriptors. Firmware writes a descriptor into entry ``TAIL`` and
then writes ``TAIL + 1`` (mod 64) to the tail register. It may post several
descriptors with one tail write. A descriptor must not be changed from the tail
write that posts it until its completion entry has been written. Moving ``TAIL``
backwards, or past ``HEAD + 63``, leaves the ring contents undefined.

The engine keeps one fetched descriptor per queue in a head buffer. While the
queue is enabled and an entry past the one in flight is posted, the next
descriptor is fetched as a single 4-beat read. ``HEAD`` advances by one when the
completion entry of the descriptor at ``HEAD`` has been written. A queue has at
most one job in flight and the completion FIFO keeps the order of its entries,
so its completions are written in ring order. Clearing
``ENABLE`` stops further fetches of the queue. A descriptor already in the head
buffer stays there and is dispatched normally.

A job is in flight for its queue from its dispatch up to the cycle in which
its completion entry enters the completion FIFO. In that cycle it no longer
counts, and from that cycle on the next head descriptor of the queue competes
for a free context exactly like the head of any other waiting queue, so strict
and weighted priority apply to it. Its entry need not have been written. The
context of the finished job is free only from the next cycle (see below).

Dispatch
~~~~~~~~

The opcode selects the context. ``LOAD_KEY``, ``SIGN`` and ``SIGN_DET`` run in
context F, ``VERIFY`` in context V and ``ZEROIZE`` in context Z. A descriptor
with any other opcode goes to context F, where it completes ``INVALID``. Each
context runs one job at a time. A head descriptor is dispatched when
``CTRL.DISPATCH`` and ``CONST_VALID`` are set, ``STATUS.WIPE_DONE`` is set, no
bus fault is recorded, the queue has no job in flight, its context is free,
and, for a ``LOAD_KEY``, no ``ZEROIZE`` holds a region it overwrites.
A head that waits blocks only its queue.

A context is free from the cycle after the entry of its previous job has
entered the completion FIFO. Context F is free only once it has also finished
its wipe after that job (see `Wipe after a job`_).

The wipe of context F holds back only F jobs. A ``ZEROIZE`` is dispatched
while it runs as at any other time, and its hold on a ``LOAD_KEY`` starts at
that dispatch. A ``ZEROIZE`` whose regions include one that the last F job
named then waits in context Z for the end of the wipe before it forms its
entry (see `Key slots`_). Those cycles are part of its ``cycles`` and are not
waiting cycles.

A ``ZEROIZE`` holds the regions it wipes from the cycle it is dispatched
until its completion entry has been formed. These are the region named by its
slot and half, and also the partner half when the named region holds a key of
logn ``MAX_LOGN``. A ``ZEROIZE`` that completes ``INVALID`` holds no region. A
``LOAD_KEY`` overwrites the named region, and also the partner half when its
logn is ``MAX_LOGN`` or the named region holds a key of logn ``MAX_LOGN``. A
held ``LOAD_KEY`` waits in its head buffer, whether or not it would complete
``INVALID``, and is not dispatched in the cycle a ``ZEROIZE`` of one of its
regions is dispatched. When the hold ends it runs
normally and completes with its own status, its entry is written after the
entry of the ``ZEROIZE``, and the region ends holding the new key. Other
queues may dispatch F jobs meanwhile. A ``LOAD_KEY`` dispatched before the
``ZEROIZE`` is cut off instead (see `Stopping a job`_).

When several queues wait for the same free context, strict priority picks the
lowest queue index. Weighted round robin keeps a turn per context. The queue
holding the turn may take up to ``WEIGHT_q`` consecutive dispatches in that
context before the turn passes to the next waiting queue in index order. The
order of jobs between queues is free in both modes.

Completion ring
---------------

The completion ring has 256 entries of 16 bytes at ``CPL_BASE``. Entry i is at
``CPL_BASE + 16*i``. It is full when ``CPL_TAIL + 1 == CPL_HEAD`` (mod 256), so
at most 255 entries are unread. The engine writes one entry per descriptor,
advances ``CPL_TAIL`` and the queue's ``HEAD`` when the write response returns
``OKAY``, and then sets ``IRQ_STATUS.CPL``. Firmware reads entries from
``CPL_HEAD`` and writes the new ``CPL_HEAD`` when it is done with them.

Entries from all contexts pass through one FIFO in the order their jobs
finish. While the ring is full the writer waits, the FIFO (4 entries) fills,
and a context whose entry cannot enter the FIFO stays occupied. No entry is
lost or dropped.

Descriptors
-----------

A descriptor is 64 bytes, little-endian. Fields that an opcode does not use,
and the reserved bytes, are ignored.

.. list-table::
   :header-rows: 1
   :widths: 12 8 16 64

   * - Bytes
     - Size
     - Field
     - Use
   * - 0
     - 1
     - ``opcode``
     - Operation, see below.
   * - 1
     - 1
     - ``logn``
     - Degree n = 2^logn, 2 to ``MAX_LOGN``. Used by ``LOAD_KEY``,
       ``VERIFY`` and ``KEYGEN``. ``SIGN`` and ``SIGN_DET`` take logn from the
       key.
   * - 2
     - 1
     - ``slot``
     - Key slot, 0 to ``SLOTS - 1``.
   * - 3
     - 1
     - ``half``
     - Half of the slot, 0 or 1. A ``MAX_LOGN`` key always has half 0.
   * - 4 to 7
     - 4
     - ``tag``
     - Copied to the completion entry.
   * - 8 to 15
     - 8
     - ``msg_addr``
     - Message address, or the seed address of a ``KEYGEN``, any alignment.
   * - 16 to 23
     - 8
     - ``key_addr``
     - Key source or public key address, 16-byte aligned.
   * - 24 to 31
     - 8
     - ``sig_addr``
     - Signature address, 16-byte aligned.
   * - 32
     - 1
     - ``flags``
     - ``KEYGEN`` flags (see `Key generation`_).
   * - 33 to 35
     - 3
     - reserved
     -
   * - 36 to 39
     - 4
     - ``msg_len``
     - Message length in bytes, 0 to 2^32 - 1.
   * - 40 to 55
     - 16
     - reserved
     -
   * - 56 to 63
     - 8
     - ``export_addr``
     - Key source image address of a ``KEYGEN``, 16-byte aligned.

.. list-table::
   :header-rows: 1
   :widths: 8 14 10 30 38

   * - Code
     - Opcode
     - Context
     - Fields used
     - Operation
   * - ``0x01``
     - ``LOAD_KEY``
     - F
     - ``logn``, ``slot``, ``half``, ``key_addr``
     - Read the key source, check it, and expand it into the key region.
   * - ``0x02``
     - ``SIGN``
     - F
     - ``slot``, ``half``, ``msg_addr``, ``msg_len``, ``sig_addr``
     - Salted signature with the salt and tape seed from the TRNG.
   * - ``0x03``
     - ``SIGN_DET``
     - F
     - ``slot``, ``half``, ``msg_addr``, ``msg_len``, ``sig_addr``
     - Deterministic signature.
   * - ``0x04``
     - ``VERIFY``
     - V
     - ``logn``, ``key_addr``, ``sig_addr``, ``msg_addr``, ``msg_len``
     - Verify a signature against a public key in memory.
   * - ``0x05``
     - ``ZEROIZE``
     - Z
     - ``slot``, ``half``
     - Wipe every region of the key in the named slot and half.
   * - ``0x06``
     - ``KEYGEN``
     - F
     - ``logn``, ``slot``, ``half``, ``flags``, ``msg_addr``, ``key_addr``,
       ``export_addr``
     - Generate a key pair, expand it into the key region and write the
       public key (see `Key generation`_).

All opcodes also use ``tag``. Code ``0x00`` and codes above ``0x06`` are
invalid.

Key slots
~~~~~~~~~

A slot holds two regions (half 0 and half 1). A key of logn below
``MAX_LOGN`` occupies the region of its half. A key of logn ``MAX_LOGN``
occupies both regions of its slot and is named by half 0. ``LOAD_KEY`` first
wipes every region it overwrites, including both regions of a ``MAX_LOGN`` key
that shares the slot. Loading a smaller key into either half of a slot that
holds a ``MAX_LOGN`` key therefore removes that key. ``ZEROIZE`` wipes every
region of the key it names, both regions for a ``MAX_LOGN`` key, and completes
``OK`` also when the region is already empty. A ``ZEROIZE`` whose regions
include one that the last F job named also waits for the F-context wipe after
that job (see `Wipe after a job`_), whatever the state of the region and the
status of that job, so when it completes ``OK`` no store of the engine holds
a word derived from that key. The regions an F job names are those a ``LOAD_KEY``
overwrites (see `Dispatch`_) and the regions of the key that a ``SIGN`` or
``SIGN_DET`` uses. A ``LOAD_KEY`` whose key fails its checks therefore holds
back a ``ZEROIZE`` of its regions until its wipe has finished, even once the
regions are empty. An F job that completes ``INVALID`` without a
memory access names no region and has no wipe. The key checks and the
contents of a region are given in Architecture, section Key regions, and
Arithmetic and operation order.

Completion entries
------------------

A completion entry is 16 bytes, little-endian.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Bytes
     - Field
     - Content
   * - 0 (bits 3:0)
     - ``status``
     - Status code, see below. Bits 7:4 are zero.
   * - 1
     - ``queue_id``
     - Queue of the descriptor, 0 to 3.
   * - 2
     - ``index``
     - Ring index of the descriptor, 0 to 63.
   * - 3
     - reserved
     - Zero.
   * - 4 to 5
     - ``restarts``
     - Norm restarts of a ``SIGN`` or ``SIGN_DET``, rejected candidates of a
       ``KEYGEN``, otherwise zero.
   * - 6 to 7
     - reserved
     - Zero.
   * - 8 to 11
     - ``cycles``
     - Cycle count of the job (see `Cycle count`_), saturating at 2^32 - 1.
   * - 12 to 15
     - ``tag``
     - ``tag`` of the descriptor, or zero if the descriptor fetch failed.

Status codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 6 16 78

   * - Code
     - Status
     - Causes
   * - 0
     - ``OK``
     - The job finished and all writes of its output returned ``OKAY``.
   * - 1
     - ``VERIFY_FAIL``
     - ``VERIFY``: a public key coefficient is q or more, an s2 coefficient
       lies outside [-(q-1)/2, (q-1)/2], or the squared norm of (s1, s2) is above
       the bound of the descriptor's logn. ``SIGN``, ``SIGN_DET``: the
       verify-after-sign of the new signature failed, and nothing is released.
   * - 2
     - ``DMA_ERROR``
     - A read or write of the job received ``SLVERR`` or ``DECERR``, including
       the fetch of the descriptor itself.
   * - 3
     - ``ABORTED``
     - The descriptor was aborted before dispatch, or the job was aborted in
       flight, or an F job was stopped because a ``ZEROIZE`` took its key
       region.
   * - 4
     - ``INVALID``
     - The descriptor cannot run: unknown opcode, logn outside 2 to
       ``MAX_LOGN`` (``LOAD_KEY``, ``VERIFY``), slot of ``SLOTS`` or more, half
       above 1, half 1 with a ``MAX_LOGN`` key (a ``LOAD_KEY`` at ``MAX_LOGN``,
       or a ``SIGN``, ``SIGN_DET`` or ``ZEROIZE`` naming half 1 of a slot that
       holds a ``MAX_LOGN`` key), ``key_addr`` or ``sig_addr`` not 16-byte
       aligned, or a ``SIGN`` or ``SIGN_DET`` on a region that is not valid.
       Such a descriptor completes without any memory access. A ``LOAD_KEY``
       whose key fails its checks also returns ``INVALID`` and leaves the region
       empty. The region is wiped by the time its entry is written, unless a
       ``ZEROIZE`` took the wipe over, whose own entry then follows the wipe.
   * - 5
     - ``LIMIT``
     - A ``SIGN`` or ``SIGN_DET`` reached ``RESTART_LIMIT`` norm restarts, or
       one sampler pair ran 64 rounds without both calls accepting. Nothing is
       released. A ``KEYGEN`` reached ``KEYGEN_LIMIT`` rejected candidates
       (see `Key generation`_).

A region is not valid while it is empty, being expanded, being wiped, or after
a constant-window write has marked it for wiping. A ``SIGN`` or ``SIGN_DET``
releases its signature only after the norm check and the verify-after-sign have
passed. The signature write of a ``SIGN`` or ``SIGN_DET`` starts only after the
verify-after-sign has passed, so after ``VERIFY_FAIL`` or ``LIMIT`` no write
burst of the job reaches the bus. No address of the job is presented on the AW
channel and the signature buffer is unchanged. After ``DMA_ERROR`` or
``ABORTED`` the signature buffer holds undefined data, and an ``INVALID``
descriptor makes no memory access at all. A job never reports ``OK`` before
every write response of its output has returned ``OKAY``.

Memory images
-------------

Coefficients are 16-bit little-endian. Coefficient i of a polynomial is at byte
offset 2i from the start of that polynomial.

.. list-table::
   :header-rows: 1
   :widths: 18 16 16 50

   * - Image
     - Address
     - Length
     - Layout
   * - Key source
     - ``key_addr`` (``LOAD_KEY``)
     - 8n bytes
     - f, g, F, G, each n signed coefficients, at offsets 0, 2n, 4n and 6n.
   * - Public key
     - ``key_addr`` (``VERIFY``)
     - 2n bytes
     - h, n unsigned coefficients.
   * - Signature
     - ``sig_addr``
     - 40 + 2n bytes
     - 40-byte salt, then n signed coefficients of s2 from offset 40.
   * - Message
     - ``msg_addr``
     - ``msg_len`` bytes
     - Bytes in order, any alignment.

``SIGN`` and ``SIGN_DET`` write the signature in whole 16-byte blocks and fill
the bytes after the image with zeros up to the next multiple of 16. The
signature buffer must therefore hold 40 + 2n bytes rounded up to a multiple of
16 (1,072 bytes at logn 9, 2,096 at logn 10). ``VERIFY`` reads 40 + 2n bytes.

Salt, seed and the TRNG
~~~~~~~~~~~~~~~~~~~~~~~

A ``SIGN`` takes 13 words from the TRNG stream at its start. The first 5 words
are the 40-byte salt and the next 8 words are the 64-byte tape seed. Byte k of
this 104-byte string is bits 8(k mod 8)+7 : 8(k mod 8) of word k/8.
``trng_ready`` is high only while a ``SIGN`` still needs words, and no other
opcode reads the TRNG. The engine does not time the TRNG, and a ``SIGN`` waits
as long as ``trng_valid`` stays low.

A dispatched ``SIGN`` takes its 13 words before any other step. A ``SIGN``
that is neither aborted nor dropped by a bus fault takes exactly 13 words,
whatever its status (``OK``, ``VERIFY_FAIL``, ``DMA_ERROR`` or ``LIMIT``). A
``SIGN`` that completes ``INVALID`` takes none. When an abort, or a
``ZEROIZE`` that cuts the ``SIGN`` off, reaches a ``SIGN`` that is still taking
words, no TRNG handshake of that ``SIGN`` occurs from t0 + 1 on (t0 as in
`Stopping a job`_). The words already taken are discarded and never reused,
and the next ``SIGN`` takes the next words of the stream.

No TRNG handshake occurs from the cycle in which a timeout count expires (see
`Bus timeout`_) until reset. The words that a ``SIGN`` dropped by the fault
took before that cycle are discarded. ``trng_ready`` is also low in a cycle
that follows exactly ``DMA_TIMEOUT`` waiting cycles of a channel but is not a
waiting cycle itself. No count expires then, and the ``SIGN`` takes its word in
a later cycle.

A ``SIGN_DET`` uses the fixed salt of deterministic Falcon: byte 0 is the
version 0, byte 1 is logn, bytes 2 to 11 are the ASCII string ``FALCON_DET``
and bytes 12 to 39 are zero. Its tape seed is the first 64 bytes of SHAKE256
over the logn byte, the 8n-byte key source image as loaded by ``LOAD_KEY``, and
the message.

``SIGN_DET`` reads the message from memory once. Each block of the
message is absorbed into the target hash (sponge 0, which has absorbed the
salt) and into the seed hash (sponge 2, restored from the prefix saved at
``LOAD_KEY``) as it arrives. One target therefore always comes with one tape,
even if the message buffer changes while the job runs. ``SIGN`` also reads its
message once.

The hash-to-point rule, the tape record format, the sampler and the
floating-point order are defined in Arithmetic and operation order.

Key generation
--------------

A ``KEYGEN`` generates a Falcon key pair of degree n = 2^logn from a 48-byte
seed inside the engine. It expands the private key (f, g, F, G) into the key
regions exactly as ``LOAD_KEY`` expands a key source, writes the public key h
to memory, and writes the private key out only when the descriptor asks for
the key source image. The seed stream, the sampling, the candidate checks and
the NTRU solve are defined in doc/falcon_math.rst.

``KEYGEN`` runs on blocks of version 1.1 and later, whose ``ID`` reads
``0x52460101``. On a block of version 1.0 opcode ``0x06`` completes
``INVALID`` without any memory access, as an unknown opcode does, so software
should read ``ID`` before it issues the opcode. Page 1 of the constant store
must hold the keygen items of `Page 1`_ before the first ``KEYGEN``, and
``KEYGEN_LIMIT`` bounds the candidates that one job may reject.

Descriptor
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Use
   * - ``logn``
     - Degree, 2 to ``MAX_LOGN``.
   * - ``slot``, ``half``
     - Key region, with the rules of ``LOAD_KEY``.
   * - ``flags`` bit 0
     - 1: the seed is read from ``msg_addr``. 0: the seed is taken from the
       TRNG.
   * - ``flags`` bit 1
     - 1: the key source image is written to ``export_addr``.
   * - ``flags`` bits 7:2
     - Ignored.
   * - ``msg_addr``
     - Seed, 48 bytes at any alignment. Used only with ``flags`` bit 0.
   * - ``key_addr``
     - Public key destination, 16-byte aligned.
   * - ``export_addr``
     - Key source image destination, 16-byte aligned. Used only with
       ``flags`` bit 1.
   * - ``tag``
     - Copied to the completion entry.

``msg_len`` and ``sig_addr`` are ignored. A ``KEYGEN`` completes ``INVALID``
without any memory access when logn lies outside 2 to ``MAX_LOGN``, the slot
is ``SLOTS`` or more, the half is above 1, the half is 1 at logn
``MAX_LOGN``, ``key_addr`` is not 16-byte aligned, or ``flags`` bit 1 is set
and ``export_addr`` is not 16-byte aligned. Such a descriptor names no region,
takes no TRNG word and has no wipe.

Operation
~~~~~~~~~

A dispatched ``KEYGEN`` first names and wipes the regions that a
``LOAD_KEY`` of its logn, slot and half overwrites (see `Dispatch`_ and `Key
slots`_), then takes its seed, from the TRNG or with one read of 48 bytes at
``msg_addr``. It holds the regions ``EXPANDING`` until its completion entry
is formed. It then draws candidates from the seed stream until one passes
every check and the NTRU solve, and expands that key with the checks of
``LOAD_KEY`` and the saved ``SIGN_DET`` prefix over its 8n-byte key source
image. Only when the expansion checks have passed does it write its outputs,
h first and then the key source image if asked for. The regions become
``VALID`` with the key's logn when the job completes ``OK``.

.. list-table::
   :header-rows: 1
   :widths: 20 16 14 50

   * - Output
     - Address
     - Length
     - Layout
   * - Public key
     - ``key_addr``
     - 2n bytes
     - h, n unsigned coefficients, the image that ``VERIFY`` reads.
   * - Key source image
     - ``export_addr``
     - 8n bytes
     - f, g, F, G as ``LOAD_KEY`` reads them (see `Memory images`_).

Both outputs are written in whole 16-byte blocks. At logn 2 the public key
takes 8 bytes and is followed by 8 zero bytes, so its buffer must hold 16
bytes. Every other output length is a multiple of 16.

A ``KEYGEN`` that reads its seed from memory is deterministic. The same seed
and logn give the same f, g, F, G and h on every build whose ``MAX_LOGN`` is
at least logn, and in the model. Its key signs exactly as the exported image
loaded by ``LOAD_KEY``, so a ``SIGN_DET`` after the ``KEYGEN`` returns the
signature of a ``SIGN_DET`` after that ``LOAD_KEY``.

Seed from the TRNG
~~~~~~~~~~~~~~~~~~

With ``flags`` bit 0 clear the seed is 6 words of the TRNG stream, taken
after the wipe of its regions and before any other step of the job. Byte k of
the seed is bits 8(k mod 8)+7 : 8(k mod 8) of word k/8. The rules of `Salt,
seed and the TRNG`_ hold for a ``KEYGEN`` as they hold for a ``SIGN``, with 6
words in place of 13. ``trng_ready`` is high only while a ``SIGN`` or a
``KEYGEN`` still needs words. A ``KEYGEN`` that is neither aborted nor dropped
by a bus fault takes exactly 6 words, whatever its status. An abort, or a
``ZEROIZE`` that cuts it off, stops its TRNG handshakes from the cycles given
there, and a bus fault stops them from the cycle in which the timeout count
expires. The words already taken are discarded. With ``flags`` bit 0 set the
job takes no TRNG word.

Candidates and the limit
~~~~~~~~~~~~~~~~~~~~~~~~

Every candidate that fails a check or the solve is rejected and counted, and
the next candidate continues the same seed stream. The ``restarts`` field of
the completion entry returns the count. A ``KEYGEN`` whose count reaches
``KEYGEN_LIMIT`` ends with ``LIMIT`` and returns that count. The job uses the
value that ``KEYGEN_LIMIT`` holds when it is dispatched. ``RESTART_LIMIT``
applies only to ``SIGN`` and ``SIGN_DET`` and ``KEYGEN_LIMIT`` only to
``KEYGEN``.

Status
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 44 20 22

   * - Status
     - Cause
     - Regions
     - Output buffers
   * - ``OK``
     - The key was generated and expanded, and every write of its outputs
       returned ``OKAY``.
     - ``VALID``
     - Written.
   * - ``DMA_ERROR``
     - The seed read or a write of an output received a slave error.
     - Wiped, ``EMPTY``
     - Undefined.
   * - ``ABORTED``
     - The job was aborted, or a ``ZEROIZE`` of one of its regions cut it
       off (see `Stopping a job`_).
     - Wiped, ``EMPTY``
     - Undefined.
   * - ``LIMIT``
     - ``KEYGEN_LIMIT`` candidates were rejected.
     - Wiped, ``EMPTY``
     - Not written.
   * - ``INVALID``
     - The descriptor cannot run (see `Descriptor`_).
     - Unchanged
     - No memory access.
   * - ``INVALID``
     - The generated key failed an expansion check.
     - Wiped, ``EMPTY``
     - Not written.

A ``KEYGEN`` in flight at a bus fault is dropped without a completion entry,
like every F job (see `Bus timeout`_). Its regions stay ``EXPANDING`` and are
wiped by the reset. A job never completes ``OK`` with part of its output
written, and no status other than ``OK`` leaves a region ``VALID``.

A failed expansion check is handled as for a ``LOAD_KEY`` whose key fails its
checks (see `Wipe after a job`_). The status is fixed in the cycle in which
context F hands the entry over, the regions are wiped again, one row of every
region a cycle, and the entry enters the completion FIFO once that region wipe
has finished, with the same cycle counts and the same outcome of a
``ZEROIZE`` that meets it.

Abort and zeroize
~~~~~~~~~~~~~~~~~

An abort applies at every step of a ``KEYGEN``: the seed intake, the
candidates and their checks, the NTRU solve, the expansion and the output
writes. The stop bound, the zero write data and the last address follow
`Stopping a job`_. The solver stops at the end of its current step, which
ends at most 2^(MAX_LOGN+2) cycles (4,096 at ``MAX_LOGN`` 10) after the
abort reaches context F, and discards the lane results in flight. The
completion bound is counted as in the table of `Stopping a job`_.

.. list-table::
   :header-rows: 1
   :widths: 22 22 28 28

   * - Bound
     - Limit
     - From
     - To
   * - Completion of a ``KEYGEN``
     - 2^(MAX_LOGN+3) + 192 cycles (8,384 at ``MAX_LOGN`` 10)
     - The later of t0 + 96 and td
     - The first cycle in which ``m_axi_awvalid`` is high for the write of
       the job's completion entry.

A ``KEYGEN`` waits in its head buffer while a ``ZEROIZE`` holds one of the
regions it overwrites, as a ``LOAD_KEY`` does. A ``ZEROIZE`` of one of its
regions dispatched before the cycle in which context F hands over its entry
cuts it off, and it completes ``ABORTED`` with its regions empty and wiped. A
``ZEROIZE`` of its regions dispatched later waits for the wipe of context F
after it (see `Key slots`_).

Wipe
~~~~

Context F wipes its stores after every ``KEYGEN``, whatever the status, as
after the other F jobs, and also on abort, after a bus fault and after reset.
The F row of the table in `Stopping a job`_ then also covers the solver
memory (all 2^(MAX_LOGN+3) words), the lane, operand and result registers of
the solver, and the candidate, seed and count registers of ``rf_kgen``. The
clear of the solver memory runs beside the NTT clears and is no longer than
they are. The wipe after a job therefore still takes 2^MAX_LOGN + 18 cycles
at every build, ``WIPE_DONE`` is still set 2^(MAX_LOGN+1) + 6 cycles after
``rst_n`` rises (table in `Wipe after a job`_), and the wipe after a bus
fault keeps the bound of `Bus timeout`_.

Sharing the engine
~~~~~~~~~~~~~~~~~~

A ``KEYGEN`` holds context F for its whole run, which takes millions of
cycles at logn 9 and 10. ``LOAD_KEY``, ``SIGN`` and ``SIGN_DET`` descriptors
wait in their head buffers meanwhile, and those cycles are waiting cycles of
their ``cycles`` count. A ``VERIFY`` runs beside a ``KEYGEN`` as it runs
beside a ``LOAD_KEY``, with its own grant of ``rf_ntt`` first, and keeps its
targets. A ``ZEROIZE`` of other regions runs at once.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Outcome
   * - ``KEYGEN`` and ``SIGN`` or ``SIGN_DET`` on one slot, from two queues
     - As for a ``LOAD_KEY``. The order between the queues is free and the
       jobs do not overlap. A ``SIGN`` uses the key that is in the region when
       it is dispatched, or completes ``INVALID`` if the region is not valid
       then.
   * - ``ZEROIZE`` of a region of a running ``KEYGEN``
     - The ``KEYGEN`` completes ``ABORTED`` before the ``ZEROIZE`` completes
       ``OK``. The region ends empty and wiped.
   * - ``KEYGEN`` of a region that a ``ZEROIZE`` still wipes
     - The ``KEYGEN`` waits until the ``ZEROIZE`` has formed its entry, then
       runs and completes with its own status.
   * - ``KEYGEN`` whose output buffer overlaps a buffer of another job
     - The order of the writes is free and the overlapping bytes are
       undefined.

Phase counts
~~~~~~~~~~~~

On an idle engine, with the memory answering at a fixed latency, every phase
of a ``KEYGEN`` takes a fixed number of cycles. The phases are the values of
``rf_kgen_phase_e`` on the ``phase`` output of ``rf_kgen``. A candidate takes
one SAMPLE phase, which covers its 2,048 words and the range, parity and norm
checks. A candidate that passes them takes one CHECK phase for the
Gram-Schmidt and invertibility checks, and a candidate that passes those
takes one SOLVE phase. CHECK measured the same count for a candidate that
passed and for one that the Gram-Schmidt check rejected. A solve that
rejects the candidate ends at the step that rejects it, so its count depends
on that step.

The ``cycles`` field of the completion entry is the sum of the counts of the
phases that the job ran, plus the cycles outside the phases. The cycles of a
``KEYGEN`` therefore follow from the model's list of its candidates with
their reasons. The counts below were measured by ``make
perf-keygen-measure`` on the default build, with ``m_axi_arready`` and
``m_axi_awready`` high, ``m_axi_wready`` high from the cycle after the AW
handshake of its burst, and the first R beat and each B response in the third
cycle after the AR handshake and the last W handshake.

.. list-table::
   :header-rows: 1
   :widths: 36 16 16 16 16

   * - Phase
     - logn 2
     - logn 3
     - logn 9
     - logn 10
   * - SEED, seed from memory
     - 51
     - 51
     - 51
     - 51
   * - SEED, seed from the TRNG
     - not measured
     - not measured
     - 49
     - 49
   * - SAMPLE, per candidate
     - 4,500
     - 4,500
     - 4,500
     - 4,500
   * - CHECK
     - 319
     - 457
     - 12,766
     - 25,654
   * - SOLVE, whole solve
     - 8,530 or 8,531
     - 17,856 or 17,857
     - 2,079,417 or 2,079,418
     - 6,478,313 or 6,478,314
   * - SOLVE, rejected at the gcd
     - 1,968
     - 3,733
     - 291,420
     - 832,005
   * - SOLVE, rejected by the reduction at depth 7, step 15 (logn 9) or
       depth 8, step 13 (logn 10)
     - not measured
     - not measured
     - 849,615
     - 2,362,701
   * - EXPAND
     - 2,249
     - 3,600
     - 212,576
     - 444,700
   * - OUT_H
     - 70
     - 95
     - 2,567
     - 5,277
   * - OUT_IMAGE
     - 26
     - 48
     - 2,820
     - 5,636
   * - FINISH
     - 8
     - 8
     - 8
     - 8
   * - Cycles outside the phases
     - 2,077
     - 2,077
     - 2,077
     - 2,077

A whole solve measured two counts one cycle apart in different runs at every
logn, so the rule of a fixed count does not yet hold for it. A solve whose final F or G coefficient fails the range
check took the count of a whole solve at logn 2.

Constant store
--------------

The constant store holds two pages of 8,192 words. The window at ``0x8000``
to ``0xFFFF`` shows the page that ``CONST_PAGE`` selects, and byte address
``0x8000 + 4*w`` holds word w of that page. Page 0 holds the signing and
verification constants and page 1 the key generation constants. ``CONST_PAGE``
resets to 0, so an image of page 0 alone loads exactly as in version 1.0.
Binary64 values take two words with the low word first. Integers are
right-aligned in their word, and bits above a field read as zero. Firmware
loads the whole image, sets ``CONST_VALID``, and only then enables dispatch.
The engine holds no default values.

A window access uses the page that ``CONST_PAGE`` holds in the cycle of its
AW handshake for a write and of its AR handshake for a read. A write of
``CONST_PAGE`` is a register write, so it neither clears ``CONST_VALID`` nor
marks the key regions for wiping.

Page 0
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 26 58

   * - Word
     - Item
     - Format
   * - 0
     - ``Q``
     - Modulus q, bits 13:0.
   * - 1
     - ``QINV``
     - -1/q mod 2^16, bits 15:0 (12,287 for q = 12,289).
   * - 2
     - ``R2``
     - 2^32 mod q, bits 13:0 (10,952).
   * - 3
     - ``BARRETT``
     - floor(2^32 / q), 32 bits (349,496).
   * - 4
     - ``HASH_KQ``
     - k*q with k = floor(65536 / q), bits 15:0 (61,445 for q = 12,289).
   * - 6, 7
     - ``SIGMA_MAX``
     - binary64.
   * - 8, 9
     - ``INV_2SIGMA2_MAX``
     - 1 / (2 sigma_max^2), binary64.
   * - 10, 11
     - ``INV_LN2``
     - 1 / ln 2, binary64.
   * - 12, 13
     - ``LN2``
     - ln 2, binary64.
   * - 14, 15
     - ``INV_Q``
     - 1 / q, binary64.
   * - 16 + 2u, 17 + 2u
     - ``EXP_COEF[u]``
     - Coefficient u of the exp polynomial, u = 0 to 12, 64-bit unsigned.
   * - 48 + 3i to 50 + 3i
     - ``CDT[i]``
     - Base-sampler cumulative table entry i, i = 0 to 17, 72-bit unsigned,
       bits 31:0, 63:32 and 71:64 in that order.
   * - 128 + 16(logn - 2) + 0, 1
     - ``INV_SIGMA``
     - 1 / sigma for leaf normalization at logn, binary64.
   * - 128 + 16(logn - 2) + 2, 3
     - ``SIGMA_MIN``
     - sigma_min at logn, binary64.
   * - 128 + 16(logn - 2) + 4
     - ``BOUND``
     - Squared signature bound at logn, 32 bits.
   * - 128 + 16(logn - 2) + 5
     - ``NINV``
     - 1/n mod q at logn, bits 13:0.
   * - 512 + i
     - ``NTT_TW[i]``
     - Forward NTT twiddle i, i = 0 to 2^MAX_LOGN - 1, bits 15:0.
   * - 1536 + i
     - ``NTT_ITW[i]``
     - Inverse NTT twiddle i, i = 0 to 2^MAX_LOGN - 1, bits 15:0.
   * - 4096 + 4k to 4099 + 4k
     - ``FFT_TW[k]``
     - Twiddle gm[k], k = 0 to 1023, as re then im, each binary64 low word
       first.

There is one row per logn from 2 to ``MAX_LOGN``. A job uses the row of its
own logn, taken from the key region for ``SIGN`` and ``SIGN_DET`` and from the
descriptor otherwise. The contents of the NTT twiddle tables and of gm are
defined in Arithmetic and operation order. Words outside the
table accept writes, which are discarded, and read as zero.

Page 1
~~~~~~

Page 1 holds the items of ``KEYGEN`` (see `Key generation`_). Their values,
the primes and their order are defined in doc/falcon_math.rst, and the
model's image generator writes them.

.. list-table::
   :header-rows: 1
   :widths: 16 26 58

   * - Word
     - Item
     - Format
   * - 2i, 2i + 1
     - ``KT[i]``
     - Base key table entry i, i = 0 to 25, 63-bit unsigned.
   * - 64, 65
     - ``Q_SQUARED``
     - q^2, binary64.
   * - 66, 67
     - ``K_LIMIT``
     - Reduction factor limit 2^31 - 1, binary64.
   * - 128 + 8(logn - 2) + 0
     - ``FG_BITS``
     - Encoding width of f and g at logn, bits 3:0.
   * - 128 + 8(logn - 2) + 1
     - ``FG_BIG_BITS``
     - Encoding width of F and G at logn, bits 3:0.
   * - 128 + 8(logn - 2) + 2
     - ``NORM_BOUND``
     - Bound on the squared norm of (f, g) at logn, 32 bits.
   * - 128 + 8(logn - 2) + 4, 5
     - ``GS_BOUND``
     - Bound on the squared Gram-Schmidt norm at logn, binary64.
   * - 1024 + 128(logn - 2) + 8d + k
     - ``SCHED[logn][d]``
     - Solver schedule of depth d = 0 to logn at logn, k = 0 to 5, two 16-bit
       fields per word with the first in bits 15:0 (table below).
   * - 4096 + 8j + k
     - ``PRIME[j]``
     - Prime j of the prime table, k = 0 to 7 (table below), j = 0 to
       ``PRIMES`` - 1.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - k
     - ``SCHED`` bits 15:0
     - ``SCHED`` bits 31:16
   * - 0
     - f, g bits, low end
     - f, g bits, high end
   * - 1
     - f, g words
     - f, g primes
   * - 2
     - lifted bits
     - lifted words
   * - 3
     - lifted primes
     - k f primes
   * - 4
     - reduction steps
     - F, G bits
   * - 5
     - F, G words
     - gcd steps (depth logn only)

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - k
     - Item
     - Format
   * - 0
     - ``P``
     - The prime p, bits 30:0.
   * - 1
     - ``P0I``
     - -1/p mod 2^32, 32 bits.
   * - 2
     - ``R2``
     - R^2 mod p with R = 2^32, bits 30:0.
   * - 3
     - ``RADIX``
     - 2^31 R mod p, bits 30:0.
   * - 4
     - ``ROOT``
     - psi_p R mod p, bits 30:0.
   * - 5
     - ``IROOT``
     - psi_p^-1 R mod p, bits 30:0.
   * - 6
     - ``CRT``
     - The mixed-radix constant c_j R mod p, bits 30:0.
   * - 7
     - ``HALF``
     - 2^-1 R mod p, bits 30:0.

The prime table holds ``PRIMES`` entries, 314 at ``MAX_LOGN`` 10 and 159 at
``MAX_LOGN`` 9. Schedule rows exist for logn 2 to ``MAX_LOGN`` and depths 0
to logn. Every other word of the page accepts writes, which are discarded,
and reads as zero.

Window access
~~~~~~~~~~~~~

Window accesses are accepted only while ``CTRL.DISPATCH`` is clear and no
context holds a job. Otherwise a read or write completes with ``SLVERR`` and
changes nothing. A context that wipes after its job holds no job. After a bus
fault every window access completes with ``SLVERR`` until reset.

Every accepted write into the window, whatever page and word it hits, clears
``CONST_VALID`` and marks every key region for wiping. Keys that were valid are
lost, and a later ``SIGN`` or ``SIGN_DET`` on them returns ``INVALID``.
Dispatch resumes only after the wipe has finished (``STATUS.WIPE_DONE``) and
firmware has set ``CONST_VALID`` again, and keys must then be loaded again.
This keeps a key from being used with constants other than those it was
expanded with.

Abort
-----

A write to ``ABORT`` names a queue and a ring index. The index is inside the
queue's window when ``(INDEX - HEAD) mod 64 < (TAIL - HEAD) mod 64``. An abort
inside the window sets the index's bit in the queue's pending-abort mask. An
abort outside it is dropped and sets ``STATUS.ABORT_DROPPED`` and
``IRQ_STATUS.ABORT_DROPPED``. A bit clears when the completion entry of its
index is written. A second abort of an index whose bit is set has no further
effect. The bit is set in the cycle t0 defined in `Stopping a job`_, so a
descriptor that has not been dispatched by t0 - 1 is never dispatched.

An aborted descriptor that is not dispatched is completed in its head buffer.
The abort reaches it at ta, the latest of these cycles:

* t0,
* the first cycle in which the descriptor is complete in the head buffer, at
  most 6 cycles after the last R beat of its fetch,
* the cycle after the completion entry of the previous job of its queue has
  entered the completion FIFO.

Its ``ABORTED`` entry enters the completion FIFO within 3 cycles of ta, or
later only while the FIFO is full. With the writer idle, ``m_axi_awvalid``
rises for its completion write 4 cycles after the entry enters the FIFO. Its
``cycles`` field follows `Cycle count`_. Every cycle in which it is complete
in its head buffer before ta is a waiting cycle.

The effect of a pending bit depends on how far the descriptor has got.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Descriptor state when the bit is set
     - Outcome
   * - Posted, not yet fetched, being fetched, or in the head buffer
     - The descriptor is fetched and completes ``ABORTED`` without being
       dispatched, so it occupies no context.
       A fetch that fails completes ``DMA_ERROR`` instead.
   * - Dispatched, job in flight
     - The job is stopped within the bounds of `Stopping a job`_, whatever
       step it is in, and completes ``ABORTED``.
   * - Completion entry formed but not yet written
     - The entry is written unchanged.
   * - Any state, opcode ``ZEROIZE``
     - The abort is ignored, also before dispatch. The ``ZEROIZE`` runs as if
       no abort had been written, and the bit is cleared when its entry is
       written.

Stopping a job
~~~~~~~~~~~~~~

The bounds below count from t0, the first cycle in which ``s_axil_bvalid`` is
high for the write to ``ABORT``. The abort reaches the job's context by
t0 + 2. A job whose completion entry is already formed by then completes with
its normal status, and every other job of the F or V context completes
``ABORTED``. A job that received a slave error before the abort reached it
completes either ``DMA_ERROR`` or ``ABORTED``.

A ``LOAD_KEY``, ``SIGN`` or ``SIGN_DET`` whose flow ends before the abort
reaches it and without a slave error forms its entry in the cycle in which
context F hands the entry over, before the wipe after the job (see `Wipe after
a job`_). A ``LOAD_KEY`` whose key fails its checks has its status fixed in
that cycle and forms its entry after the wipe of its regions. An abort that
reaches context F during that wipe changes nothing, and the entry is written
unchanged. Every other entry is formed when the job has received the last
response of its transfers and its context has finished its wipe.

An abort applies at any step of a job, including the key expansion of a
``LOAD_KEY``, the message hash, ffSampling and the signature write of a
``SIGN`` or ``SIGN_DET``, and the message read of a ``VERIFY``. The context
stops issuing transfers for the job and flushes the operations in flight.
A read burst whose address has already been presented or queued in the
master is completed on the bus, and its data is discarded. A write burst whose
address has already been presented or queued is completed on the bus. Every W
beat of the job that is first presented at or after t0 + 2 (its first cycle
with ``m_axi_wvalid`` high) carries zero data with all strobes set. A beat
presented earlier carries the job's data and keeps it until it is accepted.
The master queues at most two addresses per direction. No other burst of the
job follows. The last address of the job is presented by t0 + 2, and later
only by one cycle for every cycle from t0 + 1 on in which the slave holds
``m_axi_arready`` (``m_axi_awready`` for a write) low while ``m_axi_arvalid``
(``m_axi_awvalid``) is high. When every response owed to the job has
returned, the context wipes what it holds (see below) and then forms the
entry.

.. list-table::
   :header-rows: 1
   :widths: 22 22 28 28

   * - Bound
     - Limit
     - From
     - To
   * - Stop
     - At most 2 read and 2 write bursts
     - t0 + 4
     - Bursts of the job whose address is presented (``m_axi_arvalid`` or
       ``m_axi_awvalid`` rises) after the start cycle.
   * - Completion of a ``SIGN``, ``SIGN_DET`` or ``VERIFY``
     - 2^(MAX_LOGN+1) + 192 cycles (2,240 at ``MAX_LOGN`` 10)
     - The later of t0 + 96 and td
     - The first cycle in which ``m_axi_awvalid`` is high for the write of
       the job's completion entry.
   * - Completion of a ``LOAD_KEY``
     - 2^(MAX_LOGN+2) + 192 cycles (4,288 at ``MAX_LOGN`` 10)
     - The later of t0 + 96 and td
     - As above.

td is the cycle of the last R beat or B response on the master for a burst of
the job, or t0 when the job has none outstanding. The completion bounds assume
that the ring is not full. Every entry that is in the completion FIFO or being
written when the job's entry is formed is written first, and each adds to the
bound its own write time, from the rise of ``m_axi_awvalid`` to its B
handshake, plus 6 cycles for the turnaround of the writer.

The wipe depends on the context. When the entry's write starts, these stores
hold zero:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Context
     - Stores wiped
   * - F
     - The work memory, the F partition of the NTT memory (all 4 x 2^MAX_LOGN
       coefficients and the input and read registers of its banks), the load
       and norm registers of the F NTT port and the F registers of the NTT core,
       sponges 0 and 2 with their output FIFOs and reduction stages, the
       ffSampling stack and leaf registers, the sampler, lane and tape
       registers, the FP pipes and the divider, the row buffers, sum
       register and write-back registers of rf_fft, the squared-norm
       accumulator of rf_sign, and the key and seed registers of rf_keyx and
       rf_sign.
   * - V
     - The V partition of the NTT memory (all 4 x 2^MAX_LOGN coefficients)
       and sponge 1.

rf_ntt keeps one squared-norm accumulator per partition, and the NTT clears
of the F wipe clear the one of the F partition. Commands of one context never
change the accumulator of the other, so the wipe of an F job does not disturb
the norm pass of a ``VERIFY`` that runs beside it.

An aborted ``LOAD_KEY`` also wipes the regions it was expanding, which end
empty. An aborted ``SIGN`` or ``SIGN_DET`` leaves its key region valid. Once
the signature write of a ``SIGN`` or ``SIGN_DET`` has begun, an abort stops
the write after the bursts already presented or queued and the job completes
``ABORTED`` (see `Status codes`_ for the buffer contents). A job never
completes ``OK`` with part of its output written.

A ``ZEROIZE`` of a region that the running F job uses stops the F job in the
same way. For this case t0 is the cycle of the last R beat of the ``ZEROIZE``
descriptor fetch, provided the ``ZEROIZE`` is dispatched at once (its queue
has no job in flight, context Z is free, no other ``ZEROIZE`` is waiting and
dispatch is enabled). Such a ``ZEROIZE`` is dispatched in the cycle its
descriptor is complete in the head buffer, by t0 + 6. The stop bound then
counts from t0 + 12, the TRNG rule of `Salt, seed and the TRNG`_ from t0 + 8
in place of t0 + 1, the zero write data from t0 + 9 in place of t0 + 2, and
the last address from t0 + 9 in place of t0 + 2, with the cycles of a refused
address counted from t0 + 8. The F job completes ``ABORTED`` and its entry is
written before the entry of the ``ZEROIZE``, which completes ``OK`` after the
region wipe. A ``SIGN`` or ``SIGN_DET`` on that region dispatched after the
``ZEROIZE`` completes ``INVALID``. A ``LOAD_KEY`` stopped this way leaves the
region empty and wiped.

A ``ZEROIZE`` of a region of an F job that is dispatched before the cycle in
which context F hands over the job's entry cuts the job off, and the job
completes ``ABORTED`` even if its flow had already ended. Its entry then
waits for the wipe of context F after the flow. A ``ZEROIZE``
dispatched in that cycle or later stops no job and waits for the wipe after
it (see `Key slots`_).

Errors
------

A slave error on a job's transfer ends that job with ``DMA_ERROR``. The job
first waits for all responses it is owed and wipes its context as after an
abort. A slave error on a descriptor fetch completes that descriptor with
``DMA_ERROR`` and a zero tag, without dispatch. A slave error on a completion
write sets ``STATUS.CPL_ERROR`` and ``IRQ_STATUS.CPL_ERROR`` and stops the
completion writer. The failed entry does not count as written. ``CPL_TAIL``
and the queue's ``HEAD`` stay where they were. Later completions wait in the
FIFO, the contexts stall once it is full, and only a reset restarts the ring.
``STATUS.IDLE`` then stays clear until reset, and firmware resets the engine
together with its interconnect port without waiting for it.

Bus timeout
~~~~~~~~~~~

The timeout counts cycles without progress on the master, with one count per
channel. A cycle is a waiting cycle of the AR, AW or W channel when its VALID is
high and its READY is low. Cycle c + 1 is a waiting cycle of the R channel when
at the end of cycle c a read burst has had its AR handshake but not its last R
beat, and no R beat arrived in cycle c. Cycle c + 1 is a waiting cycle of the B
channel when at the end of cycle c a write burst has had its AW handshake and
its last W beat but no B response, and no B response arrived in cycle c.

A count is 0 in the first waiting cycle of a run, grows by one in each further
waiting cycle and returns to 0 in a cycle that is not a waiting cycle. The count
expires in the first waiting cycle in which it is at least ``DMA_TIMEOUT``. A
channel that waits in every cycle from cycle T on therefore expires in cycle
T + ``DMA_TIMEOUT``, which raises a bus fault. The fault is recorded within 8
cycles after the count expires. Each count is compared with the value that
``DMA_TIMEOUT`` held in the previous cycle, so a new value applies from the
cycle after the register holds it. A ``DMA_TIMEOUT`` of 0 disables every count.

Because an AXI transfer cannot be abandoned, a fault is terminal until reset.
The engine records the channel, the queue and index of the descriptor that owns
the transfer (the entry's queue and index for a completion write) and the
burst address in ``FAULT`` and ``FAULT_ADDR``, sets ``STATUS.FAULT`` and
``IRQ_STATUS.FAULT``, and stops dispatch. The master issues no new address and
keeps ``m_axi_rready`` and ``m_axi_bready`` high. Register reads keep working.

From the cycle after the count expires the master takes and drops every new
command of its clients, drops the bursts it has not issued, passes no write
response on and no longer waits for the bursts left on the bus. By the cycle
after the fault is recorded the descriptor fetch and the F and V contexts have
cancelled their read clients (see `Stopping a job`_), so no read beat reaches
them. The descriptor fetch and the completion writer stop, and the jobs in
flight in the F and V contexts are dropped without a completion entry. No
further completion entry is written, and no unit of the engine waits for a
transfer on the master.

The AXI handshake rules still hold. An address or a W beat that has been
presented stays on its channel with its payload until the slave takes it. An
address that was queued in the master before the fault is presented when the
slave takes the one ahead of it. The W beats of every burst whose address was
presented or queued are still presented, and a W beat first presented two or
more cycles after the count expires carries zero data with all strobes set.
R beats and B responses that still arrive are taken and discarded.

Without using the master, contexts F and V then wipe the stores of their rows
in the table of `Stopping a job`_, whether or not a job was running. Both
wipes start in the same cycle and clear their own NTT partitions side by side,
so the fault wipe takes the same time after every fault. It has finished
2^(MAX_LOGN+1) + 256 cycles after the count expires (2,304 cycles at
``MAX_LOGN`` 10). A key-region wipe that is running at the fault goes on to
its end. The key regions and the constant store otherwise keep their contents
until reset, which wipes the regions. The engine then waits for reset.

After a fault ``STATUS.IDLE`` shows the end of the fault wipe and nothing
else. It is set once both contexts have finished their fault wipes and does
not wait for the descriptor fetch, the completion writer, the completion FIFO,
the key-region wipes or the transfers left on the bus. When the count expires
in cycle E, ``IDLE`` is set in cycle E + 2^MAX_LOGN + 22 and stays set until
reset. The fault is recorded in cycle E + 2, both contexts start their wipes
in cycle E + 3, context F ends its wipe 2^MAX_LOGN + 18 cycles later, as after
a job (see `Wipe after a job`_), and ``IDLE`` follows one cycle after that. A
read whose AR handshake is in cycle E + 2^MAX_LOGN + 21 or later returns it
set.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Build (lanes, pipes, slots, ``MAX_LOGN``)
     - Expiry to ``IDLE``
     - Measured by
   * - 2, 2, 2, 10 (default)
     - 1,046 cycles
     - ``make test-top-fault_idle_job``, ``make test-top-fault_idle_fetch``,
       ``make test-top-fault_idle_completion``, ``make test-top-idle_during_wipe``
   * - 1, 1, 1, 9
     - 534 cycles
     - the assertion ``a_fault_idle_time`` in ``bus_timeout`` on this build
       through ``dv/top/run_tests.py``, which no make target runs
   * - 4, 2, 3, 10
     - 1,046 cycles
     - derived, no make target runs a fault test on this build
   * - 4, 1, 4, 9
     - 534 cycles
     - derived, no make target runs a fault test on this build

The assertion ``a_fault_idle_time`` at the end of ``rf_falcon`` checks this
cycle after every fault in a simulation of the engine, at any build.

When ``IDLE`` is set after a fault, the valid signals below may still be high.
Firmware that waits for ``IDLE`` resets the engine together with its
interconnect port, as `Reset`_ requires, and the transfers left on the bus end
with that reset.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Channel
     - State when ``IDLE`` is set after a fault
   * - AR
     - ``m_axi_arvalid`` may be high with an address presented or queued
       before the fault, the one that timed out among them. The master queues
       at most two addresses per direction.
   * - R
     - ``m_axi_rvalid`` may be high for any read burst whose address was
       taken. ``m_axi_rready`` is high and the beats are discarded.
   * - AW
     - ``m_axi_awvalid`` may be high as on AR.
   * - W
     - ``m_axi_wvalid`` may be high with a beat that has been presented, or
       with a zero beat of a burst whose address was presented or queued.
   * - B
     - ``m_axi_bvalid`` may be high for any write burst whose address and
       data were taken. ``m_axi_bready`` is high and the responses are
       discarded.

Wipe after a job
----------------

Context F wipes the stores of its row in the table of `Stopping a job`_ after
every ``LOAD_KEY``, ``SIGN`` and ``SIGN_DET`` it runs, whatever the status,
and takes its next job only when the wipe has finished. After an abort or a
slave error the wipe comes before the completion entry, as described there.
After any other completion the wipe starts as the entry is handed on to the
completion FIFO, so it adds nothing to the job's ``cycles``. The one exception
is a ``LOAD_KEY`` whose key fails its checks (see below). The datapath
registers of the context are held at zero from the first cycle of every wipe
until the next job starts. The operand and lane registers of the NTT core,
which context V shares, take a word only from a read the core issued and hold
zero a few cycles after the core goes idle. The input register of each NTT
memory bank takes a word only with a write and holds zero from the cycle after
the bank's last write.

The wipe after a completion runs from the cycle after the F context hands
over the entry until the context is free again, and its length is counted
from the hand-over to the first cycle in which the context is free. It
covers four clears of the NTT partition at four coefficients a cycle, the
clear pass of the work memory at one row of every bank a cycle
(2^(MAX_LOGN+2) / FP_PIPES rows in all) and the refill of the tape buffer,
which run side by side. The NTT clears are the longest at every build, and
the wipe after a job takes 2^MAX_LOGN + 18 cycles, the same after every job.
With the writer idle, ``m_axi_awvalid`` rises for the entry 6 cycles after the
hand-over, and ``STATUS.IDLE`` is set 2^MAX_LOGN + 13 cycles after that rise.

.. list-table::
   :header-rows: 1
   :widths: 22 16 22 40

   * - Build (lanes, pipes, slots, ``MAX_LOGN``)
     - Wipe after a job
     - ``WIPE_DONE`` after ``rst_n`` rises
     - Measured by
   * - 2, 2, 2, 10 (default)
     - 1,042 cycles
     - 2,054 cycles
     - ``make test-top-wipe_after_jobs``, ``make test-top-reset_wipe``
   * - 4, 2, 3, 10
     - 1,042 cycles
     - 2,054 cycles
     - ``make test-top-wipe-4-2-3-10``, on the RTL before the NTT memory
       request registers
   * - 1, 1, 1, 9
     - 530 cycles
     - 1,030 cycles
     - ``make test-top-wipe-1-1-1-9``, on the RTL before the NTT memory
       request registers
   * - 4, 1, 4, 9
     - 530 cycles
     - 1,030 cycles
     - ``make test-top-wipe-4-1-4-9``, on the RTL before the NTT memory
       request registers

``make test-slow`` runs ``wipe_after_jobs`` and ``reset_wipe`` on the corner
builds, and ``make test-top-wipe-<build>`` runs them on a corner build that
is already built.

A ``LOAD_KEY``, ``SIGN`` or ``SIGN_DET`` held in its head buffer by the wipe
counts those cycles as waiting cycles (see `Cycle count`_). A ``VERIFY`` does
not wait for the wipe, and a ``ZEROIZE`` is not held back by it (see
`Dispatch`_).

A ``LOAD_KEY`` whose key fails its checks completes ``INVALID``, and its
status is fixed in the cycle in which context F hands its entry over. Context
F starts its wipe in that cycle, and the regions the ``LOAD_KEY`` overwrote
are wiped again, one row of every region a cycle, 2^(MAX_LOGN+1) rows. The
entry enters the completion FIFO only once that region wipe has finished.
With the writer idle and no entry ahead, ``m_axi_awvalid`` rises for it
2^(MAX_LOGN+1) + 9 cycles after the hand-over (2,057 cycles at ``MAX_LOGN``
10, ``make test-top-zeroize_after_rejected_key``), and these cycles are part
of the job's ``cycles``. Context F takes no other job before then. A
``ZEROIZE`` of those regions dispatched in the hand-over cycle or later takes
the region wipe over and the ``LOAD_KEY`` still completes ``INVALID``. Its
entry then no longer waits for the region wipe: ``m_axi_awvalid`` rises for it
8 cycles after the dispatch of the ``ZEROIZE`` (with the writer idle and no
entry ahead), and the ``ZEROIZE`` writes its own entry after the region wipe
and the wipe of context F. A ``ZEROIZE`` dispatched before the hand-over cuts
the ``LOAD_KEY`` off, which then completes ``ABORTED`` (see `Stopping a
job`_).

Cycle count
-----------

The ``cycles`` field counts from the first cycle in which ``m_axi_arvalid``
is high for the descriptor read to the first cycle in which ``m_axi_awvalid``
is high for the completion write, less the cycles in which the fetched
descriptor waited in its head buffer. A waiting cycle is one in which the
descriptor was complete in the head buffer and could not be dispatched because
the queue still had a job in flight, its context was busy or wiping, another
queue won the context, ``CTRL.DISPATCH`` or ``CONST_VALID`` was clear, a
wipe was pending, or a ``ZEROIZE`` held a region of the ``LOAD_KEY``. A
descriptor completed in its head buffer after an abort waits until ta (see
`Abort`_). Every cycle in which a complete descriptor is held in its head
buffer counts as waiting, whatever holds it, so a ``LOAD_KEY`` held there by a
``ZEROIZE`` of its region leaves that hold out of its count.
On an idle engine with dispatch enabled there are no waiting cycles, and the
count equals the interval at the ports. Time spent in the completion FIFO and
behind a full completion ring is counted.

ffSampling walk bound
~~~~~~~~~~~~~~~~~~~~~

The ffSampling walker (``rf_tree``) of a ``SIGN`` or ``SIGN_DET`` descends the
tree, issues the split and merge passes to the FFT unit and hands each logn 2
leaf to the leaf sampler. Its own share of the job is bounded. The bound counts
from the cycle in which the walker takes its command to the cycle in which it
reports the walk done. It holds when the FFT unit takes every pass after at
most 4 waiting cycles and, while passes are open, answers them in issue order
with at most 4 cycles between answers, and when the leaf sampler takes and
finishes every leaf after at most 4 waiting cycles each.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - logn
     - Bound
     - Measured by
   * - 2
     - 24 cycles
     - ``make formal-tree``
   * - 3
     - 80 cycles
     - ``make formal-tree``

Reset
-----

``rst_n`` resets the whole engine. Registers return to their reset values,
the ring pointers of all queues and of the completion ring return to zero,
pending aborts, the fault record and the sticky flags are cleared,
``CONST_VALID`` is cleared, and every key region becomes empty. Contents of the
constant store are not reset but are unusable until firmware sets
``CONST_VALID``. After reset the engine wipes every key region and the stores
of both rows of the table of `Stopping a job`_. Context F runs the same wipe
as after a job (see `Wipe after a job`_), and context V clears every quarter
of its partition of the NTT memory and sponge 1. ``STATUS.WIPE_DONE`` is set
when all of these wipes have finished, and no job is dispatched before that.
``WIPE_DONE`` is set 2^(MAX_LOGN+1) + 6 cycles after ``rst_n`` rises (2,054
cycles at the default build, table in `Wipe after a job`_). The wipe of the
key regions, one row of every region a cycle, sets that length. At the
default build contexts F and V are free again 1,046 cycles after ``rst_n``
rises. A reset during any job or wipe therefore leaves
none of its words in those stores once ``WIPE_DONE`` is set.
The constant store is not wiped. After a bus fault during the wipe after
reset, ``WIPE_DONE`` stays clear until the next reset.

While ``rst_n`` is low no port accepts or starts a transfer.
``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``, ``s_axil_bvalid``,
``s_axil_rvalid``, all ``m_axi_*valid`` signals, ``m_axi_rready``,
``m_axi_bready``, ``trng_ready`` and ``irq`` are low. An AXI4-Lite access
presented in the first cycle after ``rst_n`` rises is accepted once the engine
has left reset and completes normally, and a read returns the reset value.

``rst_n`` must be asserted together with the reset of the AXI interconnect port
that the master connects to, because the engine cannot finish a burst that was
cut by an engine reset. Before a planned reset firmware clears ``CTRL.DISPATCH``
and, unless ``STATUS.CPL_ERROR`` is set (see `Errors`_), waits for
``STATUS.IDLE``, which is set only once the wipe of context F after its last
job has finished, or after a bus fault once the fault wipe has finished (see
`Bus timeout`_).

Ordering between requests
-------------------------

These are the places where requests can meet on one address, key region or
resource. Where the order is free, a test must accept any order.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Outcome
   * - Descriptors of one queue
     - Completed in ring order. One job per queue is in flight.
   * - Descriptors of different queues
     - The order is free, also for completion entries.
   * - ``LOAD_KEY`` and ``SIGN`` or ``SIGN_DET`` on one slot, from two queues
     - The order between the queues is free. F jobs run one at a time and the
       two do not overlap. A ``SIGN`` uses the key that is in the region when
       it is dispatched (the old key, the new key, or ``INVALID`` if the region
       is not valid then).
   * - ``ZEROIZE`` of a region used by the running F job
     - The ``ZEROIZE`` cuts the F job off the region and aborts it. The F job
       completes ``ABORTED`` before the ``ZEROIZE`` completes ``OK``.
   * - ``ZEROIZE`` of a region while a ``LOAD_KEY`` expands it
     - As above. The region ends empty and wiped.
   * - ``LOAD_KEY`` of a region that a ``ZEROIZE`` still wipes
     - The ``LOAD_KEY`` waits in its head buffer until the ``ZEROIZE`` has
       formed its entry (see `Dispatch`_), then completes with its own status
       after the ``ZEROIZE``. The region ends holding the new key.
   * - Read and write of one register
     - Old value when the AR handshake is no later than the later of the AW
       and W handshakes, new value otherwise (see `AXI4-Lite slave`_).
   * - Abort and completion of the same job in one cycle
     - A formed completion is never changed. The bit is cleared when the entry
       is written.
   * - Abort of an index outside the window
     - Dropped and flagged in ``STATUS.ABORT_DROPPED``.
   * - Abort of a ``ZEROIZE``
     - Ignored. The ``ZEROIZE`` completes as if not aborted.
   * - Tail write during a descriptor fetch
     - The fetch in progress completes unchanged. The new tail makes later
       entries eligible for fetch.
   * - Constant-window access while a job runs or dispatch is enabled
     - ``SLVERR``, nothing changes.
   * - Two jobs whose output buffers overlap
     - The order of their writes is free and the overlapping bytes are
       undefined.
   * - A job that reads a buffer another job writes (a ``VERIFY`` of a
       signature that a ``SIGN`` in another queue is writing)
     - The order is free. The reader may see old data, new data or a mix.
       Firmware orders such jobs by putting them in one queue or by waiting
       for the completion entry.
   * - Full completion ring
     - The writer stalls, then the FIFO and the contexts. No entry is lost.
   * - Slave error on a job's transfer
     - The job completes ``DMA_ERROR`` after its outstanding responses.
   * - Bus timeout
     - Sticky fault, dispatch stops, internal wipe, wait for reset.
   * - ``VERIFY`` and an F job at the same time
     - They run in parallel. The order of their completions is free.
