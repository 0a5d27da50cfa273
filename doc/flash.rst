Flash command unit and format
=============================

The flash command unit (``thb_flash``, ``rtl/flash``) is the only path to the
channel sequencers. Four clients share it: the write packer, GC, scrub and the
checkpoint unit, whose client port format uses. A round-robin grant takes at
most one client command per cycle into a two-entry queue in front of the top's
command port. On the way in, the upper two bits of the command ID are replaced
with the client number, so the sequencers see 256 IDs of the form
``{client, local tag}``, and the ID is marked in a 256-bit outstanding bitmap.
Completions come back through a skid register, whose head is checked against
the bitmap and offered to its client.

Format (``thb_format``, ``rtl/ckpt``) is started by ``CMD.FORMAT`` and brings a
new drive to a consistent empty state: a zeroed directory, an empty heap, every
PB erased and entered in the block table, and the four anchor PBs of the
checkpoint record log erased. It is described after the flash command unit.

Flash command unit
------------------

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Port
     - Use
   * - ``cmd_valid_i[c]``, ``cmd_ready_o[c]``, ``cmd_i[c]``
     - ``thb_flash_cmd_t`` from client c; ``id[5:0]`` is the client's local
       tag and ``id[7:6]`` is ignored
   * - ``cpl_valid_o[c]``, ``cpl_ready_i[c]``, ``cpl_o``
     - ``thb_flash_cpl_t`` to client c; ``cpl_o`` is shared and at most one
       ``cpl_valid_o`` bit is high
   * - ``flash_cmd_valid_o``, ``flash_cmd_ready_i``, ``flash_cmd_o``
     - the top's command port
   * - ``flash_cpl_valid_i``, ``flash_cpl_ready_o``, ``flash_cpl_i``
     - the top's completion port
   * - ``events_o``
     - ``flash_unknown_cpl``, one pulse per dropped completion
   * - ``clk_en_o``
     - the clock enable, registered, for ``ACTIVE_FLASH``

Commands
~~~~~~~~

The grant is a register that names one client, and ``cmd_ready_o`` is high for
that client alone while the queue has a free entry, so no client's ready
depends on a valid. After each acceptance, and whenever the granted client has
no command, the grant moves round-robin to the next client with a command,
which takes effect in the next cycle. A client that holds its command is
therefore taken within four acceptances, and one busy client alone can issue
every cycle.

Reset sets the grant to client 0, the packer. When several clients present a
command in the first cycle after reset and hold it until it is taken, the
packer's command is accepted first and the others follow round-robin, in the
order of clients 1, 2 and 3. A client without a command is passed over, so
with only GC and the checkpoint unit waiting, GC goes first.

The queue counts as full with two entries even when the port takes one in the
same cycle, which keeps ``flash_cmd_ready_i`` off the clients' ready. With one
entry waiting at the port the unit still moves one command per cycle.

A command accepted in cycle n is offered on ``flash_cmd_o`` in cycle n + 1 when
the queue was empty. Every field passes unchanged apart from ``id``, which
becomes ``{client, local tag}``. The unit does not look at the operation:
reads of the OOB record, reads to DRAM, programs from host tags or from a source
PUA and slot, programs from DRAM and erases all take the same path. Commands of
one client reach the port in the order they were accepted.

Outstanding IDs
~~~~~~~~~~~~~~~

An ID is outstanding from the cycle its command is accepted from the client
until the client takes its completion. A client never offers a local tag that
is still outstanding, and an assertion checks this, so it can reuse a tag from
the cycle after it took the completion.

Completions
~~~~~~~~~~~

A completion taken from the port in cycle n reaches the head of the skid
register in cycle n + 1 at the earliest, where its ID is looked up in the
bitmap:

* An ID that is not outstanding is dropped at once. ``flash_unknown_cpl``
  pulses in the next cycle, and the register unit counts it in
  ``UNKNOWN_CPL`` and raises ``FLASH_ERR``.
* For an outstanding ID, ``cpl_valid_o`` of its client is high with the
  completion unchanged on ``cpl_o``, ID included, until the client takes it.
  The ID cannot stop being outstanding meanwhile, so the offer is stable.

Only the head is offered, because ``cpl_o`` is shared, so completions reach
their clients in the order they arrived. A client that holds ``cpl_ready_i``
low therefore holds up the completions of every client behind its own, and
once the skid register is full ``flash_cpl_ready_o`` falls. Nothing is lost,
but the clients must take a completion within a few cycles. Each client takes
a completion into a small state update or a FIFO of its own and keeps
``cpl_ready_i`` high while it has room.

Status is passed through, and the client acts on it:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Status
     - What the client does
   * - ``FlashOk``
     - completes the command
   * - ``FlashErased``
     - a read found the PU never programmed (used by the recovery scan)
   * - ``FlashProgramFail``
     - the packer, or the GC or scrub stream, sends ``BlkBad`` for the PB through
       its block-table source and programs the LUs again elsewhere
   * - ``FlashEraseFail``
     - GC sends ``BlkBad``, and format sends ``BlkFormatBad``
   * - ``FlashUncorrectable``
     - on a GC or scrub read the LU is left where it is and the victim is not
       erased

The block table raises ``bad_block`` when it marks a PB bad.

Top-level flash ports
~~~~~~~~~~~~~~~~~~~~~

These rules hold at the top's ``flash_cmd_*`` and ``flash_cpl_*`` ports:

* ``flash_cmd_valid_o`` comes from the queue, and ``flash_cmd_o`` is stable
  while it waits. The sequencers may hold ``flash_cmd_ready_i`` low for as long
  as they like.
* ``flash_cmd_o.id[7:6]`` is the client (0 packer, 1 GC, 2 scrub, 3 checkpoint)
  and ``id[5:0]`` its local tag. No ID is sent again before its completion has
  been taken.
* Commands of one client leave in the order that client issued them. Commands
  of different clients are interleaved and may be completed in any order.
* ``flash_cpl_ready_o`` comes from a flop and is high while the skid register
  has room, so the port takes one completion per cycle as long as the clients
  keep up.
* Every command gets exactly one completion with its ID. A completion whose ID
  is not outstanding is taken, dropped and counted. A completion for a command
  that is still in the queue counts as outstanding, so a sequencer must not
  produce one.
* While ``rst_ni`` is low, ``flash_cmd_valid_o`` and ``flash_cpl_ready_o`` are
  low, and both stay low in the first cycle after reset. The sequencers share
  ``rst_ni``, so commands in flight at a reset are forgotten on both sides.

Clock gate
~~~~~~~~~~

The unit runs behind its own clock gate. The enable is high in a cycle where a
command can be accepted, the queue head can leave, a completion can be taken
from the port, the head of the skid register leaves, or a drop is to be
reported, and in the first cycle after reset. A command or a
completion that waits for the other side's ready holds its state with the clock
off. At about one command every 100 cycles, each completed after up to 50
cycles, the enable is high on 3.2% of cycles (``make test-flash``,
``low_load``).

Format
------

Software writes ``CMD.FORMAT`` while ``CTRL.ENABLE`` is 0. The register unit
pulses ``start_i``, and format runs until it pulses ``format_done``. ``busy_o``
is high from the cycle after ``start_i`` until ``format_done``, and a
``start_i`` while it is high is ignored. The top gates the front end's enable
with ``busy_o``, so the translation ports stay not ready while format runs.
A drive that was in use can be formatted without a reset once it is quiet
(:doc:`interface`, "Format and recovery without a reset"). The write streams
then drop the PBs they hold while ``busy_o`` is high, so every PB, theirs
included, is erased and enters the new pool.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Port
     - Use
   * - ``cfg_i``
     - ``DIR_BASE``, ``LB_COUNT``, ``PB_COUNT``, ``RESERVE``, ``CKPT_ON`` and
       ``I`` (``cfg.ckpt_pbs``) are read at the start
   * - ``start_i``, ``busy_o``
     - start pulse from ``CMD.FORMAT``, busy while format runs
   * - ``heap_init_o``
     - one-cycle pulse to the heap allocator
   * - ``blk_op_valid_o``, ``blk_op_ready_i``, ``blk_op_o``
     - block-table source ``BlkSrcFormat``
   * - ``blk_idle_i``
     - ``idle_o`` of the block table
   * - ``free_count_i``
     - ``free_count_o`` of the block table, read once it is idle
   * - ``flash_cmd_*``, ``flash_cpl_*``
     - flash client ``FlashClientCkpt``
   * - ``cache_req_*``, ``cache_rsp_*``
     - cache client ``ClientCkpt``
   * - ``events_o``
     - ``format_done`` at the end, and ``mem_err`` with it when a cache
       request failed
   * - ``format_gen_o``
     - the generation the checkpoint unit goes on above, valid with
       ``format_done``
   * - ``clk_en_o``
     - the clock enable, registered, for ``ACTIVE_CKPT``

Operation
~~~~~~~~~

At the start, format takes ``DIR_BASE``, ``LB_COUNT``, ``PB_COUNT`` and
``CKPT_ON`` from the configuration, so later writes to those registers do not change a format in
progress. It reads the configuration through flops of its own, one cycle
behind the register unit, which a write two or more cycles ahead of
``CMD.FORMAT`` always covers. It pulses ``heap_init_o`` in the cycle after ``start_i``, and then
clears the directory and erases the PBs at the same time.

A configuration that breaks the rule of :doc:`interface` ("Free space"),
``RESERVE`` below 2, ``PB_COUNT`` below ``RESERVE + 5 + 2 * I`` with
checkpoints on or ``RESERVE + 4`` with them off, or ``PB_COUNT`` above ``2^30 - 4`` with checkpoints
on, is refused at the start: format touches nothing and
pulses ``cfg_refused_o`` together with ``format_done`` one cycle later.
The rule is checked once more against the good PBs when the block table is
idle after the last operation, with ``free_count_i`` (the block table's free
pool, which then holds every PB entered with ``BlkFormat``) in place of
``PB_COUNT``. A format that fails this check still sends its flush, and
then pulses ``cfg_refused_o`` with ``format_done``.

The directory holds 16 entries per 64-byte line and takes
``ceil(LB_COUNT / 16)`` lines from ``DIR_BASE``. Every whole line gets a
``CacheWriteFull`` of zero. When ``LB_COUNT`` is not a multiple of 16, the last
line gets a ``CacheWriteMask`` of zero with ``byte_en`` set on its first
``4 * (LB_COUNT mod 16)`` bytes, so the words past the directory keep their
contents. One write can be sent per cycle, and up to 64 may be unanswered.

PBs are erased in order from 0 to ``PB_COUNT - 1`` with ``FlashErase`` and
``pua = {pbn, 10'd0}``. PB ``n`` uses local tag ``n mod 64``, so up to 64
erases are in flight. Each completion becomes one block-table operation for
its PB: ``BlkFormat`` if the status is ``FlashOk`` and ``BlkFormatBad``
otherwise, with ``count`` 0.

The block table must receive these operations in PB order (see
``doc/blocks.rst``), but the sequencers complete erases in any order. Format
therefore keeps each result in a window of 64 entries, one per tag, and sends
the operation of PB ``n`` only after the operations of PBs 0 to ``n - 1``.
The tag of PB ``n`` is free again once that operation has left, so the erase
of PB ``n + 64`` waits for it. For example, when PB 5 completes before PB 4,
its result waits in entry 5 until entry 4 has been sent. Every tag has its
own result flop, so the completion port is always ready while format runs,
and a skid register in front of the block table keeps ``blk_op_valid_o`` from
a flop.

The four anchor PBs follow the data PBs, so with ``CKPT_ON`` 1 the erases
simply go on from PB ``PB_COUNT`` to ``PB_COUNT + 3`` with the same tags. This
removes the records of the drive's earlier life. An anchor whose erase fails
keeps them, so before any erase format reads the head of each anchor as
recovery does (:doc:`recovery`, "Commit record"): units 0, 1, 2 and so on with
``FlashReadOob``, one at a time, until a unit reads erased, or ``FlashOk``
with stream ``StreamCkpt`` and ``CkptMagic`` (whatever its ``units``), or
unit 1,023 has been read. The largest generation found this way plus 512
goes to the checkpoint unit on ``format_gen_o`` with ``format_done``, 0 when
none was found, and the new life's generations start above it. A head read
that finds no record costs one read per anchor. These PBs have no block-table
entry. Their results still pass through the window in order, but they free
their tag without sending an operation, and a failed erase is ignored: the
checkpoint unit erases each anchor again before it writes to it and marks it
bad if that erase fails. With ``CKPT_ON`` 0 there is nothing to erase. For
example, with 100 data PBs, format erases PBs 0 to 103 and sends operations
for PBs 0 to 99 only.

When every directory write has been answered, every erase has completed and
the block table has taken every operation, format waits for ``blk_idle_i``
and then sends one ``CacheFlushAll``. When the flush answers, ``format_done``
pulses and ``busy_o`` falls in the same cycle. DRAM then holds the zeroed
directory and the block table's entries.

The block table writes the entry of an operation some cycles after it takes
it, and the flush must come after that write. ``idle_o`` of the block table is
a register that is high only when no operation is queued or in flight, no list
action runs and every cache request it issued has been answered. It is low
from the second cycle after an operation is taken, and format looks at it no
earlier than that, so a high ``blk_idle_i`` means every entry write has
reached the cache.

The heap allocator has no idle output, and format does not wait for it. An
init writes nothing to DRAM, so the flush needs nothing from the heap. This
leaves one gap: a heap request that was already waiting at the cache port when
``heap_init_o`` pulsed may reach the cache after the flush if the format is
very short (no PBs and a small directory). Software formats with
``CTRL.ENABLE`` at 0, when no translation traffic reaches the heap, which keeps
the gap closed in practice.

A cache response other than ``CacheOk``, on a directory write or on the flush,
does not stop format. It makes ``mem_err`` pulse once, together with
``format_done``, and software should then format again. An erase failure is
not an error of the format: the PB is entered as bad.

A reset abandons a format. Nothing is left half-valid for software, because
``CTRL.ENABLE`` is 0 after reset and software formats again.

Duration
~~~~~~~~

The directory clear and the erases overlap, so a format takes about

``max(ceil(LB_COUNT / 16) * t_line, ceil(E / 64) * t_erase) + t_flush + 40``

cycles, where ``t_line`` is the cycles per line write the cache sustains
(1 when every write is taken at once, more while it writes back evicted dirty
lines), ``t_erase`` is the erase time in cycles and ``t_flush`` is the time of
the final flush-all, and ``E = PB_COUNT + 4`` (``PB_COUNT`` with checkpoints
off) is the number of
erases. The erases nearly always dominate. With 65,536 PBs and a
3 ms erase, 1,024 rounds of 64 erases take about 3 s, while a directory of
16 million LBs needs 1 million line writes, about 2 ms at one per cycle. The
sequencers may run fewer than 64 erases at once, which makes the rounds longer.

.. list-table::
   :header-rows: 1
   :widths: 46 18 36

   * - Case (simulation, ``make test-flash``, ``duration``, checkpoints off)
     - Cycles
     - Expected
   * - 4,096 LBs, 1,024 PBs, 2,000-cycle erases
     - 32,122
     - 16 rounds of 2,000 = 32,000
   * - 65,536 LBs, 64 PBs, 10-cycle erases
     - 4,113
     - 4,096 line writes

Clock gate
~~~~~~~~~~

Format runs behind its own clock gate. While all 64 erases are in flight and
nothing else can move, the enable is low, so a format dominated by erases keeps
its clock off almost all the time: the enable was high on 4.2% of the cycles
of the 1,024-PB case above.
