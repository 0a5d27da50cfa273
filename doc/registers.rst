Registers
=========

The register unit (``thb_regs``) is an APB4 slave with a 12-bit byte address
space of 32-bit, word-aligned registers. It holds the control bit that brings
the translation ports online, the format, checkpoint, recovery and flush
commands, the DRAM region, write path, scrub and checkpoint configuration, the
interrupt registers and a set of 32-bit event and activity counters. It is
always clocked, and so are the timers beside it (``thb_timers``), which keep
the timestamp and pace the scrub engine and the periodic checkpoint. ``include/thb_regs.h`` gives the
same map for C, including a table of every register with its access type and
reset value (``THB_REG_MAP``).

APB transfers
-------------

A transfer takes two cycles, a setup phase and an access phase, because
``pready_o`` is high in the cycle after its setup phase. The exception is a
write to ``CMD``, which has one wait state and takes three cycles (see
Commands). We decode the address in the setup phase and register the read
data and the error there, so a read returns the value the register held during
its setup cycle. A write takes effect at the end of its access phase. A read
whose setup phase is the next cycle already sees the new value, and ``cfg_o``
changes in that same cycle.

``paddr_i[1:0]`` is ignored. ``pprot_i`` is ignored. ``pstrb_i`` is ignored on
reads, and a write must have ``pstrb_i = 4'hf``.

``pslverr_o`` is raised in the access phase of a transfer that is refused. A
refused transfer changes nothing, and a refused read returns 0. The cases are:

* an address that no register occupies (every reserved range below);
* a write to a read-only register (``RO``);
* a write with ``pstrb_i`` other than ``4'hf``;
* a write to a configuration register (``RW-L``) while ``CTRL.ENABLE`` is 1;
* a write to ``CMD`` that breaks one of its rules (see Commands);
* a write to ``CTRL`` that sets ``ENABLE`` while it is 0, or to ``CMD`` that
  sets ``FORMAT`` or ``RECOVER``, while the checkpoint image does not fit
  (see Control and status).

Reads of mapped registers never fail. Bits that a register does not define read
as 0 and ignore writes.

While the block is in reset (``rst_ni`` low and the two cycles after it rises,
see :doc:`interface`), ``pready_o`` is low and no transfer takes place. A
transfer whose setup phase fell in reset is decoded in its first access cycle
after reset and completes in the next cycle, with one wait state. A ``CMD``
write completes two cycles later, with two. A transfer cut by reset has no
effect unless its access phase finished before reset was asserted. A transfer that the master still presents when reset ends is decoded
in its first access cycle after reset, wherever its setup phase fell.

Access types
------------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Behaviour
   * - ``RO``
     - read-only, writes get ``PSLVERR``
   * - ``RW``
     - read and write
   * - ``RW-L``
     - read and write while ``CTRL.ENABLE`` is 0; a write while it is 1 gets
       ``PSLVERR`` and changes nothing
   * - ``W1C``
     - a bit written with 1 clears, a bit written with 0 is unchanged
   * - ``RO-WC``
     - counter, read-only, but a write of any value restarts it from zero
       instead of failing
   * - ``WO``
     - command, reads 0; writing 1 to a bit starts its command, and writing 0
       does nothing

Register map
------------

Offsets are byte addresses. Every register resets to the value shown.

.. list-table::
   :header-rows: 1
   :widths: 14 20 10 16 40

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x5448_4231
     - ASCII "THB1"
   * - 0x004
     - ``VERSION``
     - RO
     - 0x0001_0000
     - ``MAJOR`` [31:16] = 1, ``MINOR`` [15:0] = 0
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - ``ENABLE`` [0], ``CNT_CLEAR`` [1]
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - ``ONLINE`` [0], ``FORMAT_BUSY`` [1], ``HOST_STALL`` [2],
       ``CKPT_BUSY`` [3], ``RECOVER_BUSY`` [4], ``FLUSH_BUSY`` [5],
       ``GC_BUSY`` [6], ``SCRUB_BUSY`` [7], ``DRIVE_FULL`` [8], ``CFG_ERR`` [9],
       ``WB_STALL`` [10], ``WRITE_BUSY`` [11], ``COUNTS_LOST`` [12]
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - interrupt sources [17:0], see below
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per ``IRQ_STATUS`` bit [17:0]
   * - 0x018
     - ``CMD``
     - WO
     - 0
     - ``FORMAT`` [0], ``CHECKPOINT`` [1], ``RECOVER`` [2], ``FLUSH`` [3]
   * - 0x01C to 0x03C
     - reserved
     -
     -
     - later control and interrupt registers
   * - 0x040
     - ``DIR_BASE_LO``
     - RW-L
     - 0
     - directory base, address bits [31:0]
   * - 0x044
     - ``DIR_BASE_HI``
     - RW-L
     - 0
     - directory base, address bits [39:32] in [7:0]
   * - 0x048
     - ``HEAP_BASE_LO``
     - RW-L
     - 0
     - heap base [31:0]
   * - 0x04C
     - ``HEAP_BASE_HI``
     - RW-L
     - 0
     - heap base [39:32] in [7:0]
   * - 0x050
     - ``HEAP_SIZE_LO``
     - RW-L
     - 0
     - heap size in bytes [31:0] (see :doc:`interface`, "DRAM layout")
   * - 0x054
     - ``HEAP_SIZE_HI``
     - RW-L
     - 0
     - heap size [39:32] in [7:0]
   * - 0x058
     - ``BLOCK_BASE_LO``
     - RW-L
     - 0
     - block table base [31:0]
   * - 0x05C
     - ``BLOCK_BASE_HI``
     - RW-L
     - 0
     - block table base [39:32] in [7:0]
   * - 0x060
     - ``CKPT_BASE_LO``
     - RW-L
     - 0
     - checkpoint staging area base [31:0]
   * - 0x064
     - ``CKPT_BASE_HI``
     - RW-L
     - 0
     - checkpoint staging area base [39:32] in [7:0]
   * - 0x068
     - ``LB_COUNT``
     - RW-L
     - 0
     - number of logical blocks [29:0]
   * - 0x06C
     - ``PB_COUNT``
     - RW-L
     - 0
     - number of physical blocks [29:0]
   * - 0x070
     - ``HEAP_META_BASE_LO``
     - RW-L
     - 0
     - heap allocator metadata base [31:0]
   * - 0x074
     - ``HEAP_META_BASE_HI``
     - RW-L
     - 0
     - heap allocator metadata base [39:32] in [7:0]
   * - 0x078
     - ``GC_THRESHOLD``
     - RW-L
     - 0
     - free PBs below which GC runs [29:0]
   * - 0x07C
     - ``RESERVE``
     - RW-L
     - 0
     - free PBs kept for GC; host PB requests wait at or below it [29:0]
   * - 0x080
     - ``BATCH_TIMEOUT``
     - RW-L
     - 0x0000_0100
     - cycles a non-empty batch waits for a new LU before it closes [15:0]
   * - 0x084
     - ``TS_PRESCALE``
     - RW-L
     - 0
     - the timestamp advances every ``TS_PRESCALE + 1`` cycles [15:0]
   * - 0x088
     - ``FREE_PBS``
     - RO
     - 0
     - free pool count [29:0]
   * - 0x08C
     - ``SCRUB_PERIOD``
     - RW-L
     - 0
     - timestamp steps between scrub tokens [27:0], 0 for none
   * - 0x090
     - ``SCRUB_AGE``
     - RW-L
     - 0
     - descriptor age in timestamp steps from which an LB is scrubbed [27:0]
   * - 0x094
     - ``SCRUB_COUNT``
     - RW-L
     - 0
     - page-mapped count from which an LB is scrubbed [10:0]
   * - 0x098
     - ``SCRUB_SCAN``
     - RW-L
     - 0x0000_0010
     - LBs scanned per scrub token [9:0]
   * - 0x09C
     - ``CKPT_PERIOD``
     - RW-L
     - 0
     - timestamp steps between periodic checkpoints [27:0], 0 for none
   * - 0x0A0
     - ``CKPT_ON``
     - RW-L
     - 0
     - 1 in [0] turns checkpoints on, with the record log in the four anchor
       PBs after the data PBs; other bits read 0
   * - 0x0A4
     - ``CKPT_GEN``
     - RO
     - 0
     - generation of the newest checkpoint committed or loaded
   * - 0x0A8 to 0x0FC
     - reserved
     -
     -
     - later configuration
   * - 0x100
     - ``CYCLES``
     - RO-WC
     - 0
     - clock cycles
   * - 0x104 to 0x170
     - event counters
     - RO-WC
     - 0
     - see the counter table
   * - 0x174 to 0x17C
     - reserved
     -
     -
     - later event counters
   * - 0x180 + 4u
     - ``ACTIVE_<unit>``
     - RO-WC
     - 0
     - cycles with the clock enable of unit u high, u = 0 to 11
   * - 0x1B0 to 0x1FC
     - reserved
     -
     -
     - later activity counters
   * - 0x200 to 0xFFC
     - reserved
     -
     -
     - registers of later units

Control and status
------------------

``CTRL.ENABLE`` brings the block online. While it is 1 the translation ports
accept requests (``cfg_o.enable``). Software programs the configuration
registers first and then sets ``ENABLE``. The configuration is locked while
``ENABLE`` is 1, so to change it software clears ``ENABLE``, rewrites the
registers and sets ``ENABLE`` again.

``STATUS.ONLINE`` reads 1 while ``ENABLE`` is 1 and neither ``FORMAT_BUSY`` nor
``RECOVER_BUSY`` is set. Setting ``ENABLE`` during a format or a recovery is
not refused, but the translation ports stay not ready until it ends.

``STATUS.HOST_STALL`` is 1 while a host PB request waits at the reserve, and
``FREE_PBS`` gives the free pool count. ``STATUS.DRIVE_FULL`` is 1 while writes
are answered ``RspErrFull`` (see :doc:`interface`).
``STATUS.WB_STALL`` is 1 while the descriptor cache is in its write-back
stall, with all eight write-back slots holding lines that DRAM refused (the
cache's ``wb_stall_o``).
``STATUS.COUNTS_LOST`` is 1 while the block table's counts are lost (its
``lost_o``): an operation was dropped on a failed DRAM access, or waited too
long for DRAM to take a write. GC then erases no victim, checkpoints fail,
and the drive fills. A format or a recovery clears it.
``GC_BUSY``, ``SCRUB_BUSY`` and ``WRITE_BUSY`` show the ``gc_busy_i``,
``scrub_busy_i`` and ``write_busy_i`` inputs as they are. ``WRITE_BUSY`` is 1
while the write path holds work (:doc:`interface`, "Format and recovery
without a reset"). These status inputs and ``CKPT_GEN`` are read in the setup
cycle of the read.

``CTRL.CNT_CLEAR`` reads 0. Writing 1 restarts every counter in the same cycle,
which is how a measurement window starts. A write to ``CTRL`` is never locked, so
``CNT_CLEAR`` can be written together with ``ENABLE = 1``.

With ``CKPT_ON`` 1, the configuration must give an image of at most 1,024
PBs, leave room in the pool for it beyond the reserve (see :doc:`interface`,
"Free space"), and leave PBNs for the four anchor PBs:

.. code-block:: text

   I <= 1024  and  PB_COUNT >= RESERVE + 5 + 2 * I  and  PB_COUNT <= 2^30 - 4

with ``I`` from the image size rule of :doc:`checkpoint`. A configuration that
breaks it is refused where it would be used: a ``CTRL`` write that sets
``ENABLE`` while it is 0, and a ``CMD`` write that sets ``FORMAT`` or
``RECOVER``, get ``PSLVERR`` and change nothing, and ``STATUS.CFG_ERR`` and
``IRQ_STATUS.CFG_ERR`` are set. The check uses the configuration registers as
they are in the access phase. For example, ``LB_COUNT`` 4,096, ``HEAP_SIZE``
64 KiB and ``PB_COUNT`` 1,024 give ``I`` 1 and need a ``RESERVE`` of at most
1,017, while ``HEAP_SIZE`` 8 GiB alone takes 2,097,152 image units, more than
1,024 PBs, and the block cannot be enabled with checkpoints on. The register unit gives
``I`` to the checkpoint unit and the block table as ``cfg.ckpt_pbs``, 0 with
``CKPT_ON`` 0.

``STATUS.CFG_ERR`` is also set by ``cfg_refused_i``, which format pulses when
it refuses a configuration, either at its start or at its end, when the good
PBs left after failed erases fall below the rule above (see :doc:`interface`,
"Free space"). ``FREE_PBS`` then shows the good PBs. The pulse is registered first and taken like an
event (see Counters). It is cleared when a later ``CTRL`` write that sets
``ENABLE``, or a ``FORMAT`` or ``RECOVER`` command, is accepted. When the
clear and a ``cfg_refused_i`` pulse meet, the pulse wins.

For example, bringing up a new drive with 4,096 LBs and the directory at
0x10_0000_0000 takes these writes: ``DIR_BASE_LO`` = 0, ``DIR_BASE_HI`` = 0x10,
then the other bases, ``HEAP_SIZE``, ``LB_COUNT`` = 4096, ``PB_COUNT``,
``GC_THRESHOLD``, ``RESERVE`` and the scrub and checkpoint registers, then
``CMD`` = 1 to format. Once ``STATUS.FORMAT_BUSY`` reads 0, the last write is
``CTRL`` = 1. Bringing up a drive that holds data is the same with ``CMD`` = 4
(recover) in place of the format, and ``CTRL`` = 1 once ``RECOVER_BUSY`` reads
0 and ``IRQ_STATUS.RECOVER_DONE`` is set.

Commands
--------

Each bit of ``CMD`` starts one command. Writing 1 to a bit pulses that bit of
``cmd_o`` in the last cycle of the access phase, the one with ``pready_o``
high, and writing 0 does nothing.
Bits above 3 are ignored.

.. list-table::
   :header-rows: 1
   :widths: 10 16 18 20 36

   * - Bit
     - Name
     - ``cmd_o`` field
     - Busy input
     - Allowed with ``ENABLE``
   * - 0
     - ``FORMAT``
     - ``format``
     - ``format_busy_i``
     - 0 only
   * - 1
     - ``CHECKPOINT`` (runs even with nothing written since the last one)
     - ``checkpoint``
     - ``ckpt_busy_i``
     - 0 or 1
   * - 2
     - ``RECOVER``
     - ``recover``
     - ``recover_busy_i``
     - 0 only
   * - 3
     - ``FLUSH``
     - ``flush``
     - ``flush_busy_i``
     - 0 or 1

A write to ``CMD`` with any command bit set is refused with ``PSLVERR`` when:

* more than one of bits 3 to 0 is set;
* it sets ``FORMAT`` or ``RECOVER`` while ``CTRL.ENABLE`` is 1;
* it sets ``FORMAT`` or ``RECOVER`` while ``gc_busy_i``, ``scrub_busy_i`` or
  ``write_busy_i`` is high;
* any of the four commands is busy.

A command is busy from the cycle of its pulse until its unit's busy input
falls. The unit must raise busy no later than two cycles after the pulse, and
the register unit counts the command as running in the cycle of the pulse and
the one after, so there is no gap. The matching ``STATUS`` bit
(``FORMAT_BUSY``, ``CKPT_BUSY``, ``RECOVER_BUSY`` or ``FLUSH_BUSY``) reads 1 over exactly that time, so a read
or a second ``CMD`` write in the very next transfer already sees it. Note that
``CKPT_BUSY`` is also set by checkpoints that the checkpoint unit starts on its
own (periodic, or asked for by GC or recovery), and a command is refused then
too. It reads 1 while such a checkpoint is requested and not yet started,
except while the request waits out the retry delay after a failed or skipped
checkpoint (see :doc:`checkpoint`), and
from the cycle a format or a recovery ends (each is followed by a checkpoint),
so software that waits for ``RECOVER_BUSY`` and ``CKPT_BUSY`` to read 0 sees
no gap before the chained checkpoint.

The refusal is decided in the setup phase and checked again against the busy
inputs (the three of the third rule included), because a checkpoint can start
between the two phases. For that check
every ``CMD`` write has a wait state, the first cycle of its access phase, with
``pready_o`` low. The check is made in the wait state, and the command is
pulsed at its end unless refused. A write whose command becomes busy by the
wait state gets ``PSLVERR`` in the next cycle and pulses nothing. For example,
a ``FLUSH`` write with setup in cycle 10 waits in cycle 11 and completes in
cycle 12 with ``cmd_o.flush`` high. The checkpoint unit raises
``flush_busy_i`` in cycle 14, and a read of ``STATUS`` with its setup phase in
cycle 13 already sees ``FLUSH_BUSY``.

Software waits for the busy bit to clear, or for the interrupt of the command
(``FORMAT_DONE``, ``CKPT_DONE`` or ``CKPT_FAIL``, ``RECOVER_DONE`` or
``RECOVER_FAIL``), before it writes the next command. A flush has no interrupt
of its own, so software polls ``FLUSH_BUSY``.

``CKPT_DONE`` and ``CKPT_FAIL`` (and the counters ``CKPTS`` and
``CKPT_FAILS``) report checkpoints that ran. A checkpoint request that the
checkpoint unit drops raises neither, for example a ``CHECKPOINT`` command
with ``CKPT_ON`` 0, or a request still waiting when software writes
``CKPT_ON`` 0 (:doc:`checkpoint`, "Dropped requests"). ``CKPT_BUSY`` reads 0
again right after such a command, so software that may have turned
checkpoints off polls ``CKPT_BUSY`` instead of waiting for the interrupt.

Timers
------

The timers keep a 28-bit timestamp for the OOB records and descriptor headers.
It is 0 after reset and advances by one every ``TS_PRESCALE + 1`` cycles,
wrapping at 2^28. A prescaler counts the cycles since the last step and
restarts when it reaches ``TS_PRESCALE``, so with a constant value the
timestamp after n cycles is ``floor(n / (TS_PRESCALE + 1)) mod 2^28``. A new
value is compared from the cycle after the write, and a value below the
current count ends the count in progress at once. For example,
``TS_PRESCALE`` = 532 gives one step per microsecond at 533 MHz, and the
timestamp wraps after about 4.5 minutes.

The timers also send two tokens, one-cycle pulses on ``scrub_token_o`` (to the
scrub engine) and ``ckpt_token_o`` (to the checkpoint unit). Each counts
timestamp steps with its own period, ``SCRUB_PERIOD`` or ``CKPT_PERIOD``, and
pulses once every period steps. The rules for a token with period P are:

* With P = 0 the token never pulses.
* The count restarts in the cycle in which ``cfg_o`` first shows P, the
  cycle after the access phase of the write. Call T0 the timestamp shown in
  the cycle after that one. Steps are counted from T0.
* The token is high in exactly the cycles in which the timestamp has just
  stepped to T0 + k * P (modulo 2^28) for some k of 1 or more. It pulses in
  the same cycle that ``timestamp_o`` first shows that value.
* A write that changes P starts the count again under the same rules, and the
  count in progress is dropped. A write of the value already held changes
  nothing.

For example, with ``TS_PRESCALE`` = 532 and ``CKPT_PERIOD`` = 60,000,000 the
checkpoint unit gets a token once a minute. Because the periods are locked
while ``ENABLE`` is 1, the tokens of an online block never restart.

Tokens run whatever ``ENABLE`` holds, but while it is 0 the engines drop
them. A token is never held until ``ENABLE`` is set again. The scrub engine
also drops the token it kept and gives up an LB it has checked but not
started, and the checkpoint unit drops a periodic request still waiting to
start (see :doc:`scrub` and :doc:`checkpoint`). Work already started runs to
its end. So after software clears ``ENABLE`` and ``SCRUB_BUSY`` and
``CKPT_BUSY`` read 0, no scrub or periodic checkpoint starts until
``ENABLE`` is set again, and the first ones after that come with the next
tokens. GC likewise takes no new victim while ``ENABLE`` is 0 (:doc:`gc`).

Interrupts
----------

Each ``IRQ_STATUS`` bit is set by its events whatever ``IRQ_ENABLE`` holds, and
stays set until software writes 1 to it. ``irq_o`` is high while any bit is set
in both ``IRQ_STATUS`` and ``IRQ_ENABLE``. It comes from a flop that follows the
two registers, so it changes at the same edge as they do. When an event and a
clear of the same bit meet at one edge, the event wins and the bit stays set.
Because events are registered first (see below), this happens to an event pulsed
in the setup cycle of the clearing write.

.. list-table::
   :header-rows: 1
   :widths: 8 16 30 46

   * - Bit
     - Name
     - Set by (``events_i`` fields)
     - Meaning
   * - 0
     - ``REQ_ERR``
     - ``fe_err_rsp``, ``bad_size``, ``bad_release``
     - a request got an error response from the front end, or a size or release
       was dropped
   * - 1
     - ``DESC_ERR``
     - ``desc_err``
     - a corrupt descriptor was found
   * - 2
     - ``MEM_ERR``
     - ``mem_err``, ``ecc_uncorrected``, ``axi_err``
     - a descriptor read failed, or DRAM returned an uncorrectable line or an
       AXI error
   * - 3
     - ``DIRTY_LOSS``
     - ``dirty_loss``
     - a dirty cache line was lost to an uncorrectable error
   * - 4
     - ``ECC_CORR``
     - ``ecc_corrected``
     - a single-bit error was corrected
   * - 5
     - ``HEAP_ERR``
     - ``heap_exhausted``
     - the heap could not serve an allocation, and a write group failed
   * - 6
     - ``FLASH_ERR``
     - ``bad_block``, ``flash_unknown_cpl``
     - a PB was marked bad, or a flash completion with an unknown ID was
       dropped
   * - 7
     - ``RESERVE``
     - ``reserve_stall``
     - host writes wait because the free pool reached ``RESERVE``
   * - 8
     - ``FORMAT_DONE``
     - ``format_done``
     - a format finished
   * - 9
     - ``CKPT_DONE``
     - ``ckpt_done``
     - a checkpoint wrote its commit record
   * - 10
     - ``CKPT_FAIL``
     - ``ckpt_fail``
     - a checkpoint ended without a commit record
   * - 11
     - ``RECOVER_DONE``
     - ``recover_done``
     - recovery finished, and the block can be enabled
   * - 12
     - ``RECOVER_FAIL``
     - ``recover_fail``
     - recovery found no complete checkpoint, or failed
   * - 13
     - ``READ_UNCORR``
     - ``read_uncorrectable``
     - an OOB read of GC, scrub or recovery came back uncorrectable
   * - 14
     - ``DRIVE_FULL``
     - ``drive_full``
     - the host ran out of space with nothing for GC to collect, see
       :doc:`interface`
   * - 15
     - ``CFG_ERR``
     - a refused write or ``cfg_refused_i`` (not an ``events_i`` field)
     - a configuration was refused, see Control and status
   * - 16
     - ``WB_STALL``
     - the rise of ``wb_stall_i`` (not an ``events_i`` field)
     - the descriptor cache entered its write-back stall, see Control and status
   * - 17
     - ``COUNTS_LOST``
     - the rise of ``counts_lost_i`` (not an ``events_i`` field)
     - the block table lost its counts, see Control and status

Counters
--------

Every counter is 32 bits and wraps. An event pulse on ``events_i`` or a high
bit of ``unit_active_i`` in cycle t is registered first and counted at the end
of cycle t + 1. The counter and ``IRQ_STATUS`` show it to a read whose setup
phase is cycle t + 2 or later, and ``irq_o`` rises in cycle t + 2.
``CYCLES`` counts every cycle outside reset.

A write to a counter, or ``CTRL.CNT_CLEAR``, restarts it at the end of the
access phase. The counter then holds only what that access cycle adds, so an
event pulsed in the setup cycle of the clearing write is kept. For example,
clearing ``CYCLES`` and reading it back in the very next transfer returns 1 (the
clearing access cycle).

.. list-table::
   :header-rows: 1
   :widths: 12 20 32 36

   * - Offset
     - Name
     - Adds per cycle
     - Notes
   * - 0x100
     - ``CYCLES``
     - 1
     -
   * - 0x104
     - ``LOOKUPS``
     - ``lookup_done``
     - lookups answered
   * - 0x108
     - ``ERR_RSP``
     - ``fe_err_rsp`` + ``lookup_err_rsp``
     - error responses; adds 2 when both pulse together
   * - 0x10C
     - ``BAD_SIZE``
     - ``bad_size``
     - sizes dropped
   * - 0x110
     - ``BAD_RELEASE``
     - ``bad_release``
     - releases dropped
   * - 0x114
     - ``DESC_ERR``
     - ``desc_err``
     -
   * - 0x118
     - ``MEM_ERR``
     - ``mem_err``
     - failed descriptor reads
   * - 0x11C
     - ``CACHE_HIT``
     - ``cache_hit``
     -
   * - 0x120
     - ``CACHE_MISS``
     - ``cache_miss``
     -
   * - 0x124
     - ``ECC_CORR``
     - ``ecc_corrected``
     -
   * - 0x128
     - ``ECC_UNCORR``
     - ``ecc_uncorrected``
     -
   * - 0x12C
     - ``AXI_ERR``
     - ``axi_err``
     -
   * - 0x130
     - ``DIRTY_LOSS``
     - ``dirty_loss``
     -
   * - 0x134
     - ``WRITES``
     - ``write_done``
     - host writes committed
   * - 0x138
     - ``HEAP_EXHAUSTED``
     - ``heap_exhausted``
     -
   * - 0x13C
     - ``BAD_BLOCKS``
     - ``bad_block``
     - PBs marked bad
   * - 0x140
     - ``UNKNOWN_CPL``
     - ``flash_unknown_cpl``
     - flash completions dropped
   * - 0x144
     - ``RESERVE_STALLS``
     - ``reserve_stall``
     -
   * - 0x148
     - ``FORMATS``
     - ``format_done``
     - formats finished
   * - 0x14C
     - ``GC_VICTIMS``
     - ``gc_victim_done``
     - victims erased
   * - 0x150
     - ``GC_RELOCATED``
     - ``gc_relocated``
     - LUs handed to the GC stream
   * - 0x154
     - ``READ_UNCORR``
     - ``read_uncorrectable``
     - uncorrectable reads of GC, scrub and recovery
   * - 0x158
     - ``SCRUB_LBS``
     - ``scrub_lb_done``
     - LBs whose last LU scrub handed to its stream
   * - 0x15C
     - ``SCRUB_DROPPED``
     - ``scrub_dropped``
     - scrub LUs dropped before their copy
   * - 0x160
     - ``CKPTS``
     - ``ckpt_done``
     - checkpoints committed
   * - 0x164
     - ``CKPT_FAILS``
     - ``ckpt_fail``
     -
   * - 0x168
     - ``RECOVERIES``
     - ``recover_done``
     -
   * - 0x16C
     - ``RECOVER_FAILS``
     - ``recover_fail``
     -
   * - 0x170
     - ``DRIVE_FULLS``
     - ``drive_full``
     - full periods begun

The activity counters follow the unit numbering of ``thb_pkg``:

.. list-table::
   :header-rows: 1
   :widths: 12 24 14 50

   * - Offset
     - Name
     - Bit
     - Unit
   * - 0x180
     - ``ACTIVE_FE``
     - 0
     - front end
   * - 0x184
     - ``ACTIVE_LOOKUP``
     - 1
     - lookup engine
   * - 0x188
     - ``ACTIVE_CACHE``
     - 2
     - descriptor cache
   * - 0x18C
     - ``ACTIVE_AXI``
     - 3
     - AXI4 master
   * - 0x190
     - ``ACTIVE_UPDATE``
     - 4
     - update engine
   * - 0x194
     - ``ACTIVE_HEAP``
     - 5
     - heap allocator
   * - 0x198
     - ``ACTIVE_PACKER``
     - 6
     - write packer
   * - 0x19C
     - ``ACTIVE_BLOCK``
     - 7
     - block table
   * - 0x1A0
     - ``ACTIVE_GC``
     - 8
     - GC engine
   * - 0x1A4
     - ``ACTIVE_SCRUB``
     - 9
     - scrub engine
   * - 0x1A8
     - ``ACTIVE_CKPT``
     - 10
     - checkpoint and recovery
   * - 0x1AC
     - ``ACTIVE_FLASH``
     - 11
     - flash command unit

The share of cycles a unit is enabled is ``ACTIVE_<unit>`` over ``CYCLES``
across the same window. Software opens the window with ``CTRL.CNT_CLEAR`` so
that every counter starts in the same cycle, and it should read the counters
before ``CYCLES`` wraps (about 8 seconds at 533 MHz).

Ports
-----

Besides the APB4 slave port, ``thb_regs`` has these ports:

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Use
   * - ``cfg_o``
     - out
     - ``thb_cfg_t``, every configuration register and ``CTRL.ENABLE``
   * - ``cmd_o``
     - out
     - ``thb_cmd_t``, one-cycle command pulses
   * - ``format_busy_i``, ``ckpt_busy_i``, ``recover_busy_i``, ``flush_busy_i``
     - in
     - high while the unit runs its command, from the cycle after the pulse
   * - ``gc_busy_i``, ``scrub_busy_i``, ``write_busy_i``
     - in
     - shown in ``STATUS``, and each refuses ``FORMAT`` and ``RECOVER``
   * - ``host_stall_i``, ``free_count_i``
     - in
     - shown in ``STATUS`` and ``FREE_PBS``
   * - ``wb_stall_i``
     - in
     - shown in ``STATUS``, its rise sets ``IRQ_STATUS.WB_STALL``
   * - ``counts_lost_i``
     - in
     - shown in ``STATUS``, its rise sets ``IRQ_STATUS.COUNTS_LOST``
   * - ``ckpt_gen_i``
     - in
     - shown in ``CKPT_GEN``
   * - ``cfg_refused_i``
     - in
     - one-cycle pulse from format when it refuses a configuration
   * - ``events_i``, ``unit_active_i``
     - in
     - ``thb_event_t`` pulses and clock enables for the counters
   * - ``irq_o``
     - out
     - interrupt

``thb_timers`` takes ``cfg_i`` and drives ``timestamp_o``, ``scrub_token_o``
and ``ckpt_token_o``. Every output of both units comes from a flop.
