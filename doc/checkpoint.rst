Checkpoint unit
===============

The checkpoint unit (``thb_ckpt``, ``rtl/ckpt``) copies the drive's DRAM
state to flash, so that recovery can rebuild the block after a power loss. It
stops the write path at a quiet point, takes the PBs for the image from the
block table's free pool, has the heap spill its head caches and the cache
write back every dirty line, and then programs the directory, the heap, the
heap metadata and the block table unit by unit into those PBs with
``FlashProgramDram``. A commit record, written twice into a small log of
fixed anchor PBs, makes the copy valid and names the image's PBs. Once the
record has committed, the PBs of the previous image are erased and go back to
the pool. Until then the previous record and its image are never touched, so
there is always one complete checkpoint on flash once the first has
committed.

The image PBs wear like every other PB of the pool. Only the anchor PBs are
fixed, and each of them takes hundreds of records between erases (see
`Wear`_).

The record log (``thb_ckpt_log``) and the release walk (``thb_ckpt_release``)
are modules of their own inside the unit.

The same unit runs ``CMD.FLUSH``, a lone ``CacheFlushAll``. It shares cache
client ``ClientCkpt``, flash client ``FlashClientCkpt`` and block-table
source ``BlkSrcFormat`` with format and recovery, which never run at the same
time as it.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Port
     - Use
   * - ``cfg_i``
     - region bases and sizes, ``PB_COUNT``, ``CKPT_ON``, ``CKPT_BASE`` and
       the image PB count ``I`` (``ckpt_pbs``, from the register unit)
   * - ``timestamp_i``
     - the timers' timestamp, recorded at the quiet point
   * - ``cmd_ckpt_i``, ``timer_i``, ``gc_req_i``
     - checkpoint requests (pulses) from ``CMD.CHECKPOINT``, the checkpoint
       timer and GC, which wants its set-aside PBs back; ``timer_i`` is taken only while
       ``cfg_i.enable`` is 1
   * - ``cmd_flush_i``
     - ``CMD.FLUSH`` (pulse)
   * - ``format_done_i``, ``format_gen_i``
     - format has finished: forget the newest record and image, continue the
       generations above ``format_gen_i``, then take a checkpoint
   * - ``recover_image_valid_i``, ``recover_image_index_i``,
       ``recover_image_pbn_i``
     - recovery names image PB ``index`` of the record it is loading, one
       per cycle, no ready
   * - ``recover_load_i``, ``recover_gen_i``, ``recover_floor_i``,
       ``recover_anchor_i``, ``recover_write_i``, ``recover_anchor_bad_i``,
       ``recover_next_i``, ``recover_image_pbs_i``
     - recovery has loaded the record of that generation, with these floors,
       found in that anchor PB, whose first erased unit is ``write``, with
       the record's bad-anchor mask, its ``{next_ready, next_anchor}`` and
       that many image PBs
   * - ``recover_done_i``
     - recovery has finished: take a checkpoint
   * - ``other_busy_i``
     - format or recovery owns the shared ports
   * - ``busy_o``
     - a checkpoint runs, including the release of PBs after it ends
   * - ``pending_o``
     - a checkpoint is requested and not yet started, and no retry delay
       holds it back; the top reports it in ``STATUS.CKPT_BUSY``
   * - ``flush_busy_o``
     - a flush command runs
   * - ``hold_o``
     - level to the packer and GC, high from the start of a checkpoint until
       it ends
   * - ``packer_quiet_i``, ``gc_quiet_i``, ``update_idle_i``,
       ``blocks_idle_i``
     - the quiet inputs of the packer, GC, update engine and block table
   * - ``snapshot_i``, ``serial_next_i``
     - the packer's ``snapshot_o`` and the block table's ``serial_next_o``
   * - ``free_count_i``
     - the block table's ``free_count_o``
   * - ``blocks_lost_i``
     - the block table's ``lost_o``: its counts are lost, so every attempt
       fails (see `Failures`_)
   * - ``pb_req_valid_o``, ``pb_req_ready_i``, ``pb_gnt_valid_i``,
       ``pb_gnt_i``
     - the checkpoint writer's PB requests to the block table and its grants
   * - ``pb_need_o``
     - image PBs the block table keeps in the pool for this unit (see
       :doc:`blocks`), registered
   * - ``blk_op_valid_o``, ``blk_op_ready_i``, ``blk_op_o``
     - block-table source ``BlkSrcFormat``: ``BlkErased`` and ``BlkBad`` of
       released image PBs
   * - ``spill_req_o``, ``spill_done_i``
     - heap spill, a pulse each way
   * - ``erase_floor_o``
     - floors of the newest committed checkpoint, to GC, which marks its
       set-aside victims below them (:doc:`gc`, "Set-aside victims")
   * - ``generation_o``
     - generation of the newest record, 0 when there is none
   * - ``end_o``
     - one-cycle pulse when a checkpoint ends, committed or failed, or a request
       is dropped, to GC's
       ``ckpt_done_i``. ``events_o.ckpt_done`` and ``ckpt_fail`` go to GC's
       ``ckpt_commit_i`` and ``ckpt_fail_i`` as well.
   * - ``released_valid_i``, ``released_pbn_i``, ``released_take_o``
     - GC's released set-aside PB, erased by the release, and its take
       (pulse, registered, the cycle after the erase is issued)
   * - ``cache_req_*``, ``cache_rsp_*``
     - cache client ``ClientCkpt``
   * - ``flash_cmd_*``, ``flash_cpl_*``
     - flash client ``FlashClientCkpt``, local tags 0 to 63
   * - ``events_o``
     - ``ckpt_done``, ``ckpt_fail``, ``bad_block`` for an anchor PB marked
       bad, and ``gc_victim_done`` for a set-aside victim erased (the cycle
       after its ``BlkErased`` is taken)
   * - ``clk_en_o``
     - the clock enable, registered

The unit drives ``cache_req_valid_o``, ``flash_cmd_valid_o`` and
``blk_op_valid_o`` only while ``busy_o`` or ``flush_busy_o`` is high, and
``flash_cpl_ready_o`` only while ``busy_o`` is high. Every request payload is
all zeros whenever its valid is low, so the top can OR them with format's and
recovery's. Responses and completions that arrive while the unit is idle are
ignored. The top must keep format and recovery from starting while
``busy_o`` or ``flush_busy_o`` is high, and must include their busy signals in
``other_busy_i``. The configuration is read while the checkpoint runs, so
software must not change it then. ``cfg_i.ckpt_on``, ``cfg_i.enable`` and
``cfg_i.ckpt_pbs`` are registered before the requests, the grants and the
record's OOB read them, so those see a write one cycle later.

Flash layout
------------

The image goes into data PBs (0 to ``PB_COUNT - 1``) that the block table
grants from its free pool. The four anchor PBs follow the data PBs: anchor
``a`` is PB ``PB_COUNT + a``, a = 0 to 3, and the flash must have these
``PB_COUNT + 4`` PBs while ``CKPT_ON`` is 1. The anchor PBs have no
block-table entry and hold nothing but commit records.

The image is ``U`` units (see `Image size`_) in ``I = (U + 1023) >> 10``
image PBs. Image unit ``u`` is unit ``u & 1023`` of image PB ``u >> 10``, and
the units of the last image PB past the image stay erased. For example, a
1,295-unit image takes two PBs, the second holding units 0 to 270.

Operation
---------

Requests
~~~~~~~~

A request from any source sets one pending bit. The unit starts a checkpoint
from it when it is idle, ``other_busy_i`` is low and no retry delay runs. A
request that arrives while the checkpoint is still waiting for its quiet point
is covered by that checkpoint, because the snapshot is taken later, and is
dropped. One arriving after the quiet point stays pending, and any number of
them give exactly one more checkpoint. For example, a GC request during the
copy of a checkpoint started by the timer leads to a second checkpoint right
after the first, once the first has released its PBs.

``cmd_flush_i`` has its own pending bit and goes first when both are set. A
flush and a checkpoint never overlap.

Periodic checkpoints belong to an online block. A ``timer_i`` pulse that
arrives while ``cfg_i.enable`` (``CTRL.ENABLE``) is 0 is dropped, and when
``ENABLE`` falls while the pending bit was set by the timer alone, the request
is dropped too, also while it waits out a retry delay. It is not served when
``ENABLE`` is set again, and the next token makes the next periodic
checkpoint. A checkpoint that has already started runs to its end, and
requests from the command, GC, format and recovery are served whatever
``ENABLE`` holds, because GC may hold set-aside PBs that the pool needs.

Every checkpoint ends with one ``end_o`` pulse, together with ``ckpt_done``
when it committed or ``ckpt_fail`` when it failed. GC releases its set-aside
PBs on ``ckpt_done`` (on ``ckpt_fail`` only those below their floors), and
after any ``end_o`` it may ask again, so a failed checkpoint never leaves it
waiting.

Dropped requests
~~~~~~~~~~~~~~~~

A request that the unit will not serve ends with ``end_o`` as well, so a
requester never waits for a checkpoint that is not coming. The unit drops a
pending request when ``CKPT_ON`` becomes 0, and one that only the timer set
when ``ENABLE`` falls. It refuses a request from GC, the command, format or
recovery that arrives while checkpoints are off, and one from GC or the
command that arrives before format or recovery (see `Format and recovery`_).
A refused ``timer_i`` token has nobody waiting, so it ends nothing.

The drop's ``end_o`` comes alone, without ``ckpt_done`` or ``ckpt_fail``, and
starts no retry delay. No checkpoint ran and nothing failed on the flash, and
software that turned checkpoints off or took the block offline already knows
why nothing follows, so ``CKPT_FAIL`` and ``CKPT_FAILS`` keep counting only
attempted checkpoints. GC cannot tell a drop from a failure and does not need
to: it may ask again after either.

Any ``end_o`` in the cycle of a drop or later covers it. The drop's own pulse
is sent only while the unit is idle or running a lone flush, and not in the
cycle a checkpoint starts, so it never falls next to the ``end_o`` of a
checkpoint. A drop while a checkpoint runs is covered by that checkpoint's
end. A drop during the release that follows an end waits for the release and
pulses when ``busy_o`` falls.

For example, GC holds set-aside PBs and its request waits out a retry delay.
Software clears ``ENABLE`` and writes ``CKPT_ON`` 0. The unit sees ``CKPT_ON``
0 a cycle later, drops the request and pulses ``end_o`` in the next cycle.
GC has already released its list when ``CKPT_ON`` fell (:doc:`gc`) and erases
those PBs. The unit test ``drop`` and the top-level test ``ckpt_off_gc_wait``
build this case.

A checkpoint that only the timer asked for is skipped when nothing was
programmed since the newest commit. At the quiet point the unit compares the
snapshot's ``seq_next`` and the floors it would commit with those of the
newest record it committed. When both are equal it ends there, with ``end_o``
and no event, takes no PB and no generation, and starts a retry delay of
``2^10`` steps (see `Retry delay`_). No program means no new LU in the
directory and no new heap block. The block table may have
moved on (a victim with nothing live erased, a PB marked bad), which the
older image shows one step behind: after a recovery such a victim is listed
and erased again, and such a PB fails again. A command, GC, format and
recovery always take their checkpoint. GC asks only while it holds PBs set
aside since the newest commit, and only a commit releases them, so a skip
would leave them waiting. After ``recover_load_i`` nothing is skipped
until the first commit, since the unit does not know the loaded record's
``seq_next``. An idle drive therefore writes no checkpoints at all.

Retry delay
~~~~~~~~~~~

A checkpoint that fails usually fails again when it is retried at once. After
a failure we therefore start no checkpoint for ``2^e`` timestamp steps,
counted from ``timestamp_i`` in the cycle before the one in which
``ckpt_fail`` pulses. A checkpoint may start two cycles after the first cycle
in which ``timestamp_i`` is at least ``2^e`` above that value, because the
timestamp and the end of the delay are both registered. ``e`` is 10 after a first failure and grows by one with each
further failure in a row, up to 24, apart from a failure for want of a PB,
after which ``e`` is 10. Such a failure comes only when bad PBs have left the
pool below the image, and the next erase usually returns a PB. A commit returns ``e`` to 10 for the next
failure, and ``format_done_i`` and ``recover_load_i`` also end a running
delay.

A skip starts a delay of ``2^10`` steps, counted the same way from the cycle
before its ``end_o``, so that the timer tokens of an idle drive do not reach
a quiet point every few cycles. A skip is no failure. It leaves ``e`` as it
is, so skips in a row always wait ``2^10`` steps each, and the first failure
after a commit waits ``2^10`` steps even when skips came between. For
example, with ``TS_PRESCALE`` 0 and ``CKPT_PERIOD`` 150 on an idle drive, a
token always arrives during the delay, so each skip is followed by the next
attempt about 1,024 cycles later. A write then waits at most about that long
for a checkpoint that holds it to start.

Requests from the timer and GC that arrive during a delay stay
pending and start when it ends, but ``pending_o`` stays low while they wait,
so ``STATUS.CKPT_BUSY`` reads 0 and software's commands are not refused for
seconds. Note that such a checkpoint can start after ``STATUS`` has shown
every unit idle. ``cmd_ckpt_i`` ends the delay and its checkpoint starts at once, so
the command shows busy in the cycle after its pulse as the register unit
requires.

At the usual ``TS_PRESCALE`` of 532 a step is 1 us, so the delays run from
about 1 ms to 16.8 s. The delay is measured as the 28-bit difference from the
stored timestamp, so a request that arrives more than 2^28 steps after the
failure may wait up to one more delay.

Quiet point and image PBs
~~~~~~~~~~~~~~~~~~~~~~~~~

The checkpoint raises ``hold_o`` and waits for a cycle in which all four quiet
inputs are high. In that cycle it records ``timestamp_i`` and checks for a skip
(above). It then takes the
``I`` image PBs from the block table, one request at a time. Before each
request it waits for ``blocks_idle_i`` to be high, so that the previous
grant's entry has been written and ``free_count_i`` counts it. It raises
``pb_req_valid_o`` only while ``free_count_i`` is above 0, and when it finds
``free_count_i`` at 0 the checkpoint fails (see `Failures`_). The grants'
PBNs go into the unit's image list in grant order, image PB ``k`` being the
``k``-th grant, counted from 0.

The block table writes a PB granted to the checkpoint writer as an image PB
(state 6 in :doc:`blocks`), which is never on a bucket list or in the pool,
so GC never picks it as a victim and nothing else is granted it. The grants
come before the spill and the flush, so the copy of the block table holds the
attempt's own PBs as image PBs, together with those of the newest committed
image, which are still held. A grant to the checkpoint writer lowers the
pool and the PBs kept for the image together, so it leaves what the others may
take unchanged (see :doc:`interface`, "Free space"), and a stream request that
waited at the quiet point still waits.

After the last grant and a high ``blocks_idle_i``, the unit pulses
``spill_req_o``. After ``spill_done_i`` it sends one ``CacheFlushAll``. When
the flush answers with ``CacheOk``, the write path's state is in DRAM. The
unit took ``snapshot_i`` and ``serial_next_i`` at the quiet point, and nothing
in the write path can change them while ``hold_o`` is high. A flush answered
with an error ends the checkpoint with ``ckpt_fail``.

Image size
~~~~~~~~~~

Each region is rounded up to whole 4 KiB units. We compute the unit counts
with shifts, round them up in a second cycle and add them over two more.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Region
     - Units
   * - directory
     - ``ceil(LB_COUNT / 1024)``
   * - heap
     - ``ceil(HEAP_SIZE / 4096)``
   * - heap metadata
     - ``ceil(min(HEAP_SIZE >> 13, 2^23) / 64)``
   * - block table
     - ``ceil(PB_COUNT / 128)``

The image is ``U`` units, the sum of the four, and takes
``I = (U + 1023) >> 10`` PBs. The register unit computes ``I`` from the same
registers and gives it to the checkpoint unit and the block table
(``cfg.ckpt_pbs``). The image list holds at most 1,024 PBs
(``CkptImagePbsMax``), so ``I`` may be 1 to 1,024, and the register unit
refuses a configuration above that (see :doc:`registers`). For example,
``LB_COUNT`` 4,096, ``HEAP_SIZE`` 64 KiB and ``PB_COUNT`` 1,024 give 4 + 16 +
1 + 8 = 29 image units in one PB.

Image programs
~~~~~~~~~~~~~~

Image unit ``u`` is programmed to image PB ``u >> 10``, unit ``u & 1023``,
from DRAM at ``base + 4096 * k``, where ``k`` counts the units within the
region. Regions go in table order, and an empty region is skipped. The OOB of
an image unit (``thb_ckpt_image_oob_t``, laid out in :doc:`interface`,
"Out-of-band record") holds stream ``StreamCkpt``, the checkpoint's
generation where ``thb_oob_t`` has ``seq``, the timestamp of the quiet point,
``index`` (the unit's image PB ``k``) and ``next`` (the PBN of image PB
``k + 1``, all ones in the last image PB).

Every unit of an image PB carries the same ``index`` and ``next``, so the
image forms a chain from the PB the record names, and any readable unit of a
PB gives the next one. The packer's sequence numbers are not used here, and
the image units take none.

One command can leave per cycle, and up to 64 are in flight. Local tags are
handed out in turn from 0, so a command waits only if the one issued 64
commands earlier has not completed. Completions come in any order and are
always taken at once. Unit 1 of an image PB is issued only after unit 0 of that
PB has completed with ``FlashOk``, as the write streams do with data PBs, so a
PB whose unit 0 reads erased after a reset holds no programmed unit and
recovery can return it as empty. This costs one program latency per image PB.
A program that fails stops the issue from the cycle after its completion is
taken. The command loaded in that cycle and those already sent still go out,
and the checkpoint fails once every one of them has completed. Because the
flash command unit queues both commands and completions, a few programs of the
failed attempt can still reach the flash after the failed completion has left
it, but never after the attempt has ended.

Commit record
~~~~~~~~~~~~~

The record (``thb_ckpt_record_t``) is laid over the 999 OOB bits of its unit
as :doc:`interface` ("Out-of-band record") shows. Its data is programmed from
``CKPT_BASE`` with ``FlashProgramDram`` and is not used. It holds stream
``StreamCkpt``, the timestamp of the quiet point, the generation where
``thb_oob_t`` has ``seq``, the packer's ``seq_next``, the snapshot's three
starts, the block table's three ``serial_next``, ``U`` (``units``),
``CkptMagic``, ``copy``, the PBN of image PB 0 (``image_head``), ``I``
(``image_pbs``), the bad-anchor mask (``anchor_bad``) and the prepared anchor
(``next_ready``, ``next_anchor``, see `Record log`_). The two copies are equal
apart from ``copy``.

The floor of stream s is ``start[s].serial`` when ``start[s].valid`` is set,
and ``serial_next[s]`` otherwise.

Record log
~~~~~~~~~~

The anchor PBs are used one at a time as a log. The unit keeps the active
anchor ``A``, its write point ``w`` (the next unit to program), the home anchor
``H`` that holds the newest committed record (none after format), the
bad-anchor mask, and at most one prepared anchor ``P``: an anchor that has
been erased to take the log once ``A`` is full. Every record names ``P``
(``next_ready`` 1 and ``next_anchor`` ``P``, or ``next_ready`` 0), so once a
record naming ``P`` has committed, recovery knows that the log may have moved
there. An anchor is erased only while no committed record names it, so an
erase cut by a reset, or one that fails, leaves an anchor that recovery may
ignore.

When every image unit has completed with ``FlashOk``, the record is appended
in these steps:

#. Moving on. With ``w`` above 1,022 (fewer than two units left), or after
   format, the log leaves ``A``. A prepared ``P`` becomes ``A`` with ``w`` 0,
   without an erase. With none prepared, the next anchor is opened: the first
   anchor after ``A`` in the order 0, 1, 2, 3, 0, ... that is neither marked
   bad nor ``H`` is erased with ``FlashErase`` and becomes ``A`` with ``w``
   0. An erase that fails marks that anchor bad and pulses ``bad_block``, and
   the next one is tried.
#. Preparing. With ``w`` at 512 or above and no anchor prepared, the first
   anchor after ``A`` that is neither bad nor ``H`` is erased and becomes
   ``P``. A failed erase marks it bad, pulses ``bad_block``, and the next one
   is tried. When none is left, nothing is prepared and the record goes on.
#. Copy 0 is programmed to unit ``w`` of ``A``. When it fails, ``w`` steps
   over that unit, and copy 0 is programmed again at the new ``w``, after
   step 1 when ``w`` is above 1,022.
#. When copy 0 has completed with ``FlashOk``, copy 1 is programmed to the
   unit after it. When it fails, ``w`` steps over that unit and copy 1 is
   programmed again, or the whole record starts again at step 1 when ``w`` is
   above 1,023.

The checkpoint commits when copy 1 completes with ``FlashOk``, and ``w`` then
points past it. Each copy carries the mask and ``P`` as they stand when the
copy is programmed. One attempt erases at most three anchors. It fails when it
would need a fourth for step 1, or when no anchor is left to open.

Copy 1 goes out only after copy 0 has completed, so a record whose copy 1 is
readable is always complete, and copy 0 directly before an erased unit shows a
record cut by a reset. A unit that failed its program reads uncorrectable
until its anchor is erased, and recovery steps over it.

For example, after format the first checkpoint erases anchor 0 and writes its
copies to units 0 and 1, the next to units 2 and 3, and so on. The 257th finds
``w`` at 512, erases anchor 1 as ``P`` and writes units 512 and 513, naming
anchor 1. The 512th writes units 1,022 and 1,023, and the 513th moves to
anchor 1 and writes its units 0 and 1, while anchor 0 still holds the 512th
record as the newest until then. When the program of unit 1 fails, copy 1 goes
to unit 2 instead, and the next record starts at unit 3.

Never erasing ``H`` keeps the newest committed record on flash while a record
is written, and the anchor that is erased holds only older records, because
the log moves through the anchors in one order. The log can move into a ``P``
that no committed record names only when ``A`` fills up within one attempt,
which takes more than 500 failed units in a row. Recovery cannot see records
there if all of their units later read unreadable, which we accept.

After a recovery the log goes on in the anchor that holds the loaded record,
at its first erased unit, which recovery passes on ``recover_write_i``. A
program cut by the reset at that unit is programmed again. If it later reads
badly, it is stepped over at recovery like any failed unit, and the other copy
holds the record.

Commit and release
~~~~~~~~~~~~~~~~~~

At the commit, in one cycle, the attempt's image list becomes the held one,
``H`` becomes ``A``, ``generation_o`` takes the checkpoint's generation, and
``erase_floor_o[s]`` takes the record's floor of stream s. In the same cycle
``end_o`` and ``ckpt_done`` pulse and ``hold_o`` falls.

The unit then releases the previous image: each of its PBs is erased with
``FlashErase``, up to 64 in flight, and each completion sends ``BlkErased``
for the PB on the block-table port, or ``BlkBad`` when the erase failed, so
the PB goes back to the pool or is retired like any other. ``busy_o`` stays
high until the last operation has been taken, and the next checkpoint starts
only after that. After format there is no previous image to release, and a
recovered image's PBs are the ones recovery named on ``recover_image_*``.

After the image's PBs the same release erases GC's set-aside victims that the
end released (:doc:`gc`, "Set-aside victims"). Both sides of this handshake
are registered. From its third cycle on, and once the image's list is done,
the release issues the erase of the PB that GC offers on ``released_valid_i``
and ``released_pbn_i`` whenever a command can go out, and pulses
``released_take_o`` in the next cycle. GC holds its offer until the take
arrives and drops it in the cycle after, so the release ignores the offer for
two cycles after each erase and takes every PB once. A PB therefore goes out
at most every third cycle. The completion sends ``BlkErased`` or ``BlkBad`` as
for an image PB, and ``gc_victim_done`` pulses in the cycle after the
``BlkErased`` is taken. The release ends when GC offers none and every
completion has been answered. This runs
after a failed attempt too, which releases GC's victims below their floors.

An attempt that fails after its copy 0 has completed (no anchor left for copy
1) holds a record that recovery takes as the newest. Its image therefore
replaces the previous one as the held image as if it had committed, and the
previous image is released instead, while the generation and the floors stay
those of the last commit. Such an end is a failure, so it releases only GC's
set-aside victims below the floors of the last commit, which neither record
replays.

Failures
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cause
     - What is written
   * - ``free_count_i`` at 0 while the attempt still needs a PB
     - nothing
   * - flush answered with an error
     - nothing
   * - flush answered while ``blocks_lost_i`` is high
     - nothing
   * - an image program fails
     - part of the image, no record
   * - no anchor left to open, or a fourth opening needed
     - the whole image, possibly copy 0 and failed record units

Every failure pulses ``end_o`` with ``ckpt_fail``, drops ``hold_o``, starts
the retry delay and keeps the newest record, generation, floors and, unless
copy 0 completed (above), image. The attempt's own PBs are then released like
a previous image after a commit:
each PB it was granted is erased and sent ``BlkErased`` or ``BlkBad``, and
``busy_o`` falls when the last one has been taken. A PB in which an image
program failed is sent ``BlkBad`` at once, without an erase, as the write
streams retire a PB after a failed program. All programs in flight lie within
64 units, so at most two PBs are retired this way per attempt. The anchor state
(``A``, ``w`` and the mask) keeps what the attempt did.

A table whose counts are lost must not reach an image, because recovery would
take them for right ones, so an attempt fails at the end of its flush while
``blocks_lost_i`` is high. The image of the newest committed record predates
the loss, and the replay rebuilds the counts from it. The table is idle at
the quiet point, so any loss before it shows by the flush's end.

A reset in the middle of a checkpoint leaves the newest committed record and
its image intact: the record sits in ``H``, which is never erased, and its
image PBs are erased only after a newer record has committed. The attempt's
own PBs hold units with a newer generation, which recovery erases and returns
(see :doc:`recovery`).

Generations
~~~~~~~~~~~

Every checkpoint that is not skipped takes a new generation, one more than the
highest generation that was started, committed or loaded by
``recover_load_i``, or given by ``format_gen_i``. A failed checkpoint uses its
generation up, and its retry takes the next one, so while the unit runs every
image unit on flash belongs to exactly one attempt. After a reset the unit
goes on from the loaded record's generation, and a cut attempt above it may
have left units of the generation that the next attempt takes. Recovery has
erased every such PB before it ends (:doc:`recovery`), and the first
checkpoint after it starts only on ``recover_done_i``, so no unit of an older
attempt is left to be taken for the new one's.
``generation_o`` shows the generation of the newest committed or loaded
record, not of an attempt.

Wear
~~~~

A record takes two anchor units, so an anchor PB holds 512 records when no
program fails, and the four anchors take 2,048 records per turn. Every anchor
PB is then erased once per 2,048 checkpoints. Every checkpoint also erases the
``I`` PBs of the image it replaces. The pool is a queue, so a checkpoint takes
its ``I`` PBs from the head and the ``I`` it releases join the tail, and when
the host and GC take few PBs only the free PBs and the held image, ``FREE_PBS +
I`` PBs, share these erases. Periodic and GC checkpoints with nothing
programmed since the last one are skipped, so an idle drive wears nothing.

With one checkpoint a minute (``CKPT_PERIOD`` 60,000,000 at ``TS_PRESCALE``
532, 525,600 checkpoints a year, each with something written since the last):

.. list-table::
   :header-rows: 1
   :widths: 44 28 28

   * - PBs
     - Erases a year
     - Life at 3,000 cycles
   * - each anchor PB, four good anchors
     - 257
     - 11.7 years
   * - each anchor PB, one anchor bad
     - 342
     - 8.8 years
   * - pool PBs sharing the image, ``I`` 1, ``FREE_PBS`` 1,023 (empty drive)
     - 513 on top of the data's
     - 5.8 years from checkpoints alone
   * - pool PBs sharing the image, ``I`` 1, ``FREE_PBS`` 9 (full drive, few
       writes)
     - 52,560
     - 21 days
   * - pool PBs sharing the image, in general
     - ``checkpoints a year * I / (FREE_PBS + I)``
     - ``3,000 / that``

So ``CKPT_PERIOD`` must be chosen for the drive's life from the last row. For
a life of ``L`` years the checkpoints a year must stay below ``3,000 * (FREE_PBS
+ I) / (I * L)``. For example, ``I`` 1, ``FREE_PBS`` 9 and 10 years allow 3,000
a year, one checkpoint every three hours, and ``LB_COUNT`` 2^24, ``HEAP_SIZE``
1 GiB and ``PB_COUNT`` 65,536 give ``I`` 275, which with ``FREE_PBS`` 300 and
10 years allows 627 a year, one every 14 hours.

GC asks for a checkpoint to get its set-aside victims back (:doc:`gc`,
"Set-aside victims") when 16 wait, when its list of 32 is full, or when the
host waits at the reserve and no victim fits. Each commit releases every
victim set aside before its quiet point, and a periodic checkpoint does so
too, so GC asks for none while the period is shorter than the time GC takes
for 16 victims. Otherwise GC adds up to ``victims a year / 16`` checkpoints,
plus one per wait of the host at the reserve with no victim left, and the
rules above must be applied to the periodic and GC's checkpoints together.
Each costs two anchor units and ``I`` pool erases. At 16 victims a checkpoint
each anchor PB is erased once per 32,768 victims, so at one victim a second
the anchors last 3.1 years at 3,000 cycles, and at one victim every ten
seconds 31 years. For example, a full drive with ``I`` 1, ``FREE_PBS`` 9 and
one host PB written an hour needs about 43 victims of ``curpgs`` 1,000 per
host PB, so GC asks for about 23,400 checkpoints a year, which a period of
one minute makes unnecessary. Note that the pool then wears less than the
formula above says, because GC's grants carry the released image PBs into the
data.

The host waits at the reserve only when GC falls behind. At the reserve a
batch is as many victims as fit the PBs above it, about ``RESERVE - 1`` full
victims, so with a small ``RESERVE`` GC's checkpoints come almost one per
victim there. The host then also
waits for a whole checkpoint: for the largest image, ``I`` 1,024, 1,048,576
programs at 64 in flight and 2 ms each take about 33 s. ``GC_THRESHOLD``
should therefore leave room above ``RESERVE`` for the PBs that 16 victims take
for their survivors and the PBs the host fills during one checkpoint, so that
GC's batch commits before the host reaches the reserve, and a drive that must
keep full batches under a burst of writes needs a ``RESERVE`` of at least 18.

Only one good anchor is the end of the log's life: the home anchor can never
be erased, so once it is full every checkpoint fails, the floors stop moving
and only GC's set-aside victims below their floors come back, through the
failures' releases. Every anchor marked bad counts in
``BAD_BLOCKS`` and raises ``FLASH_ERR``, so software sees it coming.

Format and recovery
~~~~~~~~~~~~~~~~~~~

Format reads the head of each anchor PB and then erases the four of them with
the data PBs (:doc:`flash`). An anchor whose erase fails may still hold records
of the drive's earlier life, so the generations must go on above them:
format gives the largest generation it found at the anchor heads plus 512 on
``format_gen_i`` (0 when it found none), because an anchor holds at most 512
records. ``format_done_i`` clears the newest record, the held image (nothing
to release), ``H``, ``P``, the bad-anchor mask and every floor, sets the
generations to ``format_gen_i`` and ``A`` to 3 so that the next record opens
anchor 0, and requests a checkpoint. Its generation is ``format_gen_i + 1``,
so every record of the new life is newer than every one an anchor kept.

Recovery names each image PB of the record it loads on
``recover_image_valid_i`` with its index and PBN, one per cycle, all before
``recover_load_i``. The unit writes them into its spare image list, and
``recover_load_i`` makes that list the committed image of
``recover_image_pbs_i`` PBs, takes the generation, floors and mask, sets both
``A`` and ``H`` to ``recover_anchor_i`` and ``w`` to ``recover_write_i``, and
takes ``P`` from ``recover_next_i``. ``recover_done_i`` requests a checkpoint,
which goes on in the same anchor.
After a reset the unit has no record and every floor is 0, until recovery
loads one or a checkpoint commits.

After a reset the unit does not know which anchor holds the newest record, and
a checkpoint taken then could erase it. Command, timer and GC requests are
therefore dropped after a reset until ``format_done_i`` or ``recover_load_i``
has arrived, the command's and GC's with ``end_o`` (test ``unknown``).

Checkpoints off
~~~~~~~~~~~~~~~

With ``CKPT_ON`` 0, ``erase_floor_o`` reads all ones one cycle later,
``pb_need_o`` is 0, and every checkpoint request is dropped without an event
or ``hold_o``. A request that was pending is dropped too. Each drop ends with
``end_o`` as in `Dropped requests`_. ``format_done_i``
and ``recover_load_i`` still update the stored state, and ``cmd_flush_i``
still runs a flush.

Block-table reserve
~~~~~~~~~~~~~~~~~~~

``pb_need_o`` is ``I`` less the PBs granted to the running attempt, and ``I``
while no attempt holds grants, so the block table keeps that many PBs in the
pool for the next image (the rule is in :doc:`interface`, "Free space"). It
returns to ``I`` in the cycle of ``end_o``, a cycle before the attempt's grants
are cleared, because the block table registers it once more and must never
see fewer kept PBs than the next image needs. The PBs of the image being
released are then still out of the pool, so for the length of a release the
others see up to ``I`` PBs fewer.

The block table keeps one more PB, the spare, and lends only that one to GC,
or to the host in a full period, when bad PBs have left the pool at the kept
PBs with GC holding none and no set-aside PB (:doc:`blocks`, "Image PBs").
While GC holds set-aside PBs it keeps a retry PB as well and lends nothing,
so the checkpoint GC asks for starts with ``I + 2`` PBs in the pool and two
image PBs lost to failed programs still leave the third attempt its image.
Only when more PBs go bad at the image's own grants before a commit does the
pool drop below ``I``, and a checkpoint then finds ``free_count_i`` at 0
before its last grant and fails like any other, while the newest image stays
as it was.

Flush command
-------------

``cmd_flush_i`` sends one ``CacheFlushAll`` with ``flush_busy_o`` high until it
answers. An error response needs no action here, because the cache already
raised ``axi_err`` or ``dirty_loss`` for it.

Clock gate
----------

The unit sits behind its own clock gate. Its work in a cycle is a request or
state input arriving, a handshake, a response or completion, a phase change or
a cycle of the size computation. Those terms are too deep for the gate's
enable, so the enable is a flop set after every cycle with work, ORed with the
wake terms: the requests and the loads from format and recovery, the start of
a flush or checkpoint (which reads the registered end of a retry delay), the
quiet point, the spill's end, a grant or the block table's idle flag in the
grant phase, the cache's and flash command unit's readies and answers, and the
block table's ready for a release operation. The clock runs in every cycle
with work and in the cycle after it. While the unit waits for the quiet point,
a grant, the spill, the flush or commands in flight, the clock is off. An idle
unit keeps its enable low on every cycle.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure (``make test-ckpt``, ``duration``)
     - Value
   * - checkpoint of 29 image units in one PB, 30-cycle erases and programs,
       prompt neighbours, quiet point to commit
     - 193 cycles, enable high on 100 of them
   * - release of the replaced one-PB image after the commit
     - 36 cycles
   * - enable while idle (2,000 cycles)
     - 0 cycles
   * - synthesis at the ASAP7 slow corner, 1,876 ps (``make synth-ckpt``)
     - 18,468 cells, 4,073 of them flops
   * - worst slack, with the estimate of wires and clock tree
     - +9 ps, from ``blocks_idle_i`` into the clock gate's enable

The duration is about ``t_quiet + I * t_grant + t_spill + t_flush + 2 *
t_program + U + 2 * t_program + 10`` cycles: the grants, unit 0 of the image
PB and then the rest of the image, and the two record copies one after the
other, as long as fewer than 64 programs are in flight at once. Larger images
are limited by the sequencers, at up to 64 programs per program time, plus
one program time per image PB for its unit 0, and one erase time whenever an
anchor is opened or prepared.

Half of the flops are the PB of each local tag (64 of 30 bits), which the
release needs to name the PB of each erase completion and the image walk
reuses for the image PB index of each program.

The testbench is described in ``dv/ckpt/README.rst``.
