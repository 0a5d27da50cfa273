Write path
==========

A host write travels through five units. The front end hands each LU to the
write packer once its compressed size is in. The packer sorts the batch by LPN,
packs it into PUs of its stream's open PB and issues the programs through the
flash command unit. When every program of the batch has completed, it passes
the batch to the update engine one LB group at a time. The update engine takes
the LB's exclusive lock, builds the new descriptor with space from the heap
allocator, swaps it into the directory, and reports the commit of each host tag
back to the front end. The block table counts valid LUs per PB and keeps the
free pool and the bucket lists that GC draws its victims from.

This page fixes the ports between those units. Each unit's own document says
what happens inside it.

Units and their clients
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Unit
     - Module, folder
     - Shared resources it uses
   * - write packer
     - ``thb_packer``, ``rtl/packer``
     - flash client ``FlashClientPacker``, block-table source
       ``BlkSrcPacker``, PB requests of the three streams
   * - update engine
     - ``thb_update``, ``rtl/update``
     - cache client ``ClientUpdate``, block-table source ``BlkSrcUpdate``,
       heap allocator, front-end exclusive and commit ports
   * - heap allocator
     - ``thb_heap``, ``rtl/heap``
     - cache client ``ClientHeap``
   * - block table
     - ``thb_blocks``, ``rtl/blocks``
     - cache client ``ClientBlock``
   * - flash command unit
     - ``thb_flash``, ``rtl/flash``
     - the top's flash command and completion ports
   * - format
     - ``thb_format``, ``rtl/ckpt``
     - cache client ``ClientCkpt``, flash client ``FlashClientCkpt``,
       block-table source ``BlkSrcFormat``, heap initialization
   * - timers
     - ``thb_timers``, ``rtl/regs``
     - always clocked; the timestamp

Every unit but the timers sits behind its own clock gate and reports its
enable on ``clk_en_o``. Every port below is a valid/ready channel with the
rules of :doc:`interface`, unless it is marked as having no ready.

Front end to packer
-------------------

``host_lu`` (``thb_host_lu_t``: tag, LPN, size) carries one host LU whose size
has arrived. ``flush`` is high while a host lookup waits behind a marker whose LU
the packer holds, or while a later write to that LU's LPN waits for its commit
or is in the packer itself, and makes the packer close its host batch.

Packer to update engine
-----------------------

``upd_lu`` (``thb_upd_lu_t``) carries the LUs of a programmed batch in LPN
order, so the LUs of one LB are consecutive. ``last`` marks the last LU of an LB
group. A group never mixes streams. The packer sends a batch only when all of
its programs have completed, and sends the host stream's batches in the order
they closed. ``pua`` and ``slot`` are the LU's new location. For the GC and
scrub streams ``src_pua`` and ``src_slot`` name the location the LU must still
resolve to for the relocation to apply; for the host stream they are NULL and
0. ``scrub_dir`` is the directory entry a scrub group's CAS expects, and 0 on
the other streams.

Update engine to front end
--------------------------

The update engine asks for the exclusive lock with ``excl_req`` (LBN), is
granted by the one-cycle ``excl_gnt`` pulse, and releases it with
``excl_rel`` (LBN, no ready). It answers each host LU with ``commit``
(``thb_commit_t``: tag, status, slot, PUA). The status is ``RspOk`` with the
new location, or ``RspErrMem``, ``RspErrDesc`` or ``RspErrHeap`` when the
group failed and the old mapping was kept.

Heap allocator
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - Use
   * - ``alloc_req_valid_i``, ``alloc_req_ready_o``, ``alloc_class_i``
     - allocate one block of class ``alloc_class_i`` (16 B << class)
   * - ``alloc_rsp_valid_o``, ``alloc_rsp_o``
     - ``thb_heap_alloc_rsp_t``, no ready; one response per request, in order
   * - ``free_valid_i``, ``free_ready_o``, ``free_i``
     - ``thb_heap_free_t``: return a block (offset and class)
   * - ``init_i``
     - one-cycle pulse from format: the heap becomes empty

Offset 0 is never handed out, because a directory entry of 0 means that the LB
has no descriptor.

Block table
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - Use
   * - ``op_valid_i[s]``, ``op_ready_o[s]``, ``op_i[s]``
     - ``thb_blk_op_t`` from source s (``BlkSrcPacker``, ``BlkSrcUpdate``,
       ``BlkSrcGc``, ``BlkSrcFormat``)
   * - ``pb_req_valid_i[t]``, ``pb_req_ready_o[t]``
     - stream t (host, GC, scrub) asks for a free PB to open
   * - ``pb_gnt_valid_o[t]``, ``pb_gnt_o``
     - ``thb_pb_grant_t`` (PBN, block-open serial), no ready
   * - ``victim_req_valid_i``, ``victim_req_ready_o``
     - GC asks for the head of the lowest non-empty bucket list
   * - ``victim_rsp_valid_o``, ``victim_found_o``, ``victim_o``
     - ``thb_victim_t``, no ready; ``victim_found_o`` 0 when every list is empty
   * - ``free_count_o``, ``gc_needed_o``, ``host_stall_o``, ``full_o``
     - free pool size, GC wanted (pool below ``GC_THRESHOLD`` or a host request
       waiting), a host request waiting at the reserve, drive full

The block table also grants image PBs to the checkpoint unit (see "Ports
between checkpoint, block table and recovery" below), and keeps ``I`` PBs of
the pool for the next image, so the rules below count the pool less those
(``avail``). A host or scrub PB request is granted only while ``avail`` plus
the PBs the GC stream holds (the packer's ``gc_held_o``) is above
``RESERVE``. Until
then a host request waits and ``host_stall_o`` is high. A GC request, a
replacement after a program failure (``pb_req_repl_o``) and the host's one
request while the drive is full are granted from any PB of ``avail``, but only
GC's own requests take the PBs the pool keeps for GC's current victim. The full rules
are in :doc:`interface` and :doc:`blocks`.

The operations count LUs, not PUs: ``maxpgs`` is the number of LUs programmed
into a PB and ``curpgs`` the number of them still referenced. The packer sends
``BlkProgrammed`` when a program completes and ``BlkClose`` when its stream
leaves a PB. The update engine sends ``BlkCommitted`` on the new PB for every
LU of a group it has finished, applied or not, and ``BlkInvalidate`` on the
PB of every location that stopped being referenced: the old location of an
applied LU, and the new location of a relocation that did not apply or of a
group that failed. A PB joins the bucket lists once it is closed and its
pending count is zero.

Flash command unit
------------------

Four clients share the top's flash ports: ``FlashClientPacker``,
``FlashClientGc``, ``FlashClientScrub`` and ``FlashClientCkpt``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - Use
   * - ``cmd_valid_i[c]``, ``cmd_ready_o[c]``, ``cmd_i[c]``
     - ``thb_flash_cmd_t`` from client c; ``id[5:0]`` is the client's local
       tag, ``id[7:6]`` is ignored
   * - ``cpl_valid_o[c]``, ``cpl_ready_i[c]``, ``cpl_o``
     - ``thb_flash_cpl_t`` to client c, with its local tag in ``id[5:0]``

The unit sends a command with ``id = {client, local tag}`` and routes each
completion back by ``id[7:6]``. A client never has two commands outstanding
with one local tag. A completion whose ID is not outstanding is dropped and
counted.

Scrub engine
------------

The scrub engine (``thb_scrub``, ``rtl/scrub``) uses cache client
``ClientScrub`` for its scan reads, flash client ``FlashClientScrub`` for OOB
reads, background lookup IDs 8 to 15, and the packer's scrub stream.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Port
     - Use
   * - ``token_i``
     - one-cycle pulse from the timers every ``SCRUB_PERIOD`` timestamp ticks
   * - ``gc_needed_i``
     - the free pool is below ``GC_THRESHOLD``: no scan and no new LB
   * - ``arm_o`` (to the packer's ``scrub_arm_i``)
     - level: the packer's scrub stream should hold an open and a spare PB
       even while it holds no LU
   * - ``room_i`` (from ``scrub_room_o``)
     - the scrub stream holds a spare PB
   * - ``pending_i`` (from ``scrub_pending_o``)
     - the scrub stream holds an LU whose program has not completed
   * - ``fence_req_i``, ``fence_pbn_i``, ``fence_ack_o``
     - GC's erase fence, below
   * - ``bg_req``, ``bg_rsp``
     - background lookups, IDs 8 to 15 (``id[3]`` set)
   * - ``scrub_lu_valid_o``, ``scrub_lu_ready_i``, ``scrub_lu_o``
     - ``thb_reloc_lu_t`` to the packer, LPN order, ``lb_last`` on the last
       LU handed for each LB (and on an LU flushed by a fence), ``scrub_dir`` 0

The engine starts an LB only while ``room_i`` is high and ``pending_i`` is
low, so the LB's copies always fit the stream's open PB and its spare (an LB
takes at most 1,024 PUs, one PB). The scrub stream therefore never waits for
a PB in the middle of an LB and needs no abort. It takes a PB from the reserve
only as a replacement after a program failure. New LBs wait while the pool is at or below ``RESERVE``, because the
packer's spare request is not granted there.

Before it raises ``arm_o`` for a candidate, the engine looks up all 1,024 of
its LUs on its background IDs, with no OOB read and nothing handed to the
packer. If any answer is ``RspUnmapped`` or an error, the LB is not scrubbed
and the engine waits for the next token, which scans on from the LB after it.
No written LU becomes unmapped again (there is no trim), so only fully mapped
LBs are rewritten. A fence, or ``gc_needed_i``, pauses this check.

Scrub commits per LU, like GC. Each LU goes to the update engine as a
conditional relocation from its looked-up source, and is applied only where the
position still translates to that source. The plan's single compare-and-swap
of the whole LB against the recorded directory entry cannot work here: the
update engine takes groups of at most 64 LUs, a 1,024-LU LB is 16 groups, and
the first group's commit changes the entry that the next group would expect. The
per-LU condition gives the same outcome for a host write that meets a scrub on
one LPN (the host's version stays), and the rest of the LB is still rewritten.
``scrub_dir`` is therefore 0 on the scrub stream, and the update engine skips
the directory check of a scrub group whose ``scrub_dir`` is 0. Since no
commit depends on the recorded entry, the heap needs no pin for scrub. The
scan's lock-free read of a descriptor header can meet a recycled heap block,
which the scan detects by the header's LBN and skips.

GC erase fence with scrub
~~~~~~~~~~~~~~~~~~~~~~~~~

Before it erases a victim, GC raises ``fence_req_o`` with the victim's PBN on
``fence_pbn_o`` and holds both. The scrub engine then issues no new background
lookup or OOB read, drops every LU in its window whose source is in that PB
(``scrub_dropped`` event per LU), offers the LU it holds back for ``lb_last``
with ``lb_last`` 1 if that LU's source is in the PB, and raises
``fence_ack_o`` once none of its lookups or OOB reads is in flight and the
packer has taken any LU of the PB it offered. The held LU is handed rather
than dropped so that every scrubbed LB still ends on an LU with ``lb_last``,
and the next one starts a new PU. GC then
pulses the packer's ``close_i`` and waits until ``scrub_drain_o`` is low, so
every scrub copy that could read the victim has been programmed or dropped.
Only then is the victim erased and ``fence_req_o`` dropped. A dropped LU stays where it was;
GC has already relocated it if it was live.

Checkpoint and recovery
-----------------------

Format, checkpoint and recovery (``rtl/ckpt``) never run at the same time and
share cache client ``ClientCkpt``, flash client ``FlashClientCkpt`` and
block-table source ``BlkSrcFormat``. The checkpoint unit also runs the
``CMD.FLUSH`` command (a ``CacheFlushAll``).

Quiet point
~~~~~~~~~~~

A checkpoint raises ``hold`` (a level) to the packer and to GC. With ``hold``
high the packer issues no new program and starts no new group on ``upd_lu``
(a group already started finishes), and GC issues no erase and no block-table
operation. Both go on taking inputs. The quiet point is reached when the
packer's ``quiet_o``, GC's ``quiet_o``, the update engine's ``idle_o`` and the
block table's ``idle_o`` are all high: no program in flight, no group in the
update engine, no erase in flight and no block-table operation waiting
anywhere. GC's ``quiet_o`` comes from a flop, a cycle after the hold and the
state it reports. A host batch stalled at the reserve has no program in
flight, so it never holds up the quiet point. Lookups go on throughout.

At the quiet point every programmed unit is either committed or counted as
pending in the block table, and nothing writes DRAM until ``hold`` falls. The
checkpoint spills the heap, flushes the cache, reads the packer's
``snapshot_o`` (``thb_wr_snapshot_t``) and the block table's
``serial_next_o``, and copies DRAM to flash. ``hold`` stays high until the
commit record has completed, because the copy reads DRAM while it programs.

``snapshot_o.start[s]`` names stream s's oldest PU that is programmed but not
committed: the sequence number and PB serial of the PU's first program, and its
first slot not yet committed (LUs are committed in LPN order, which is slot
order, so only this PU can hold both kinds). When the stream has none, it names
the next unit the stream will program: ``seq_next``, slot 0 and the lowest
serial of the PBs the stream holds (open or spare). ``valid`` is 0 when the
stream holds no PB.

The start names the first program of the PU, not its last, because of retries.
A retried program takes a new sequence number above the later PUs of its batch,
which were issued before the failure was seen and may sit in the failed PB. If
the start named the retry, recovery would drop those PUs and place no PB below
the retry's, although their LUs were answered once the batch committed. Every
program's OOB therefore carries ``first_seq``, the sequence number of its PU's
first program (equal to ``seq`` for a first program). Recovery compares
``first_seq`` against the start, so a retry counts as part of its PU and the
retries of PUs committed before the start are dropped with them.

Sequence numbers and block-open serials
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block table counts serials per stream: the serial of a grant to stream s
is ``{s, n}`` (``SerialW`` 64 bits) with a 62-bit count n of that stream's
grants. The recovery's placement array is then dense per stream.
``serial_next_o[s]`` is the serial the next grant to stream s will carry.
Program sequence numbers (``SeqW``) are 64 bits as well.

Both are sized so that they never wrap within the drive's life, and every
compare of them is a plain unsigned compare of the whole value. The largest
drive has 2^40 PUs in 2^30 PBs, and QLC flash is rated for at most a few
thousand program/erase cycles, which we bound by 2^12. Over its life the drive
then takes at most 2^52 programs (a retry is one more program, and it costs
a PB) and 2^42 grants in all streams together. A 64-bit sequence number and a
62-bit serial count leave more than 2^10 times that. With 32 bits, as before,
the sequence number would wrap after 2^32 programs (16 TiB of host writes) and
a stream's serial after 2^30 grants, and recovery, the floors and the block
table's counts would all go wrong at the wrap.

Software presets both counters for a test through the commit record: a
testbench that rewrites the newest record's ``seq_next`` and ``serial_next[s]``
(for example to ``2^32 - 100`` and ``{s, 2^30 - 4}``, with every start invalid)
before ``CMD.RECOVER`` gets a recovery that loads the packer's sequence counter
and the block table's serial counters with those values, so the writes that
follow cross the old wrap points. No register is provided for it.

Floors and set-aside victims (DR5, DR6)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each committed checkpoint gives every stream a floor: ``start[s].serial`` when
``start[s].valid``, else ``serial_next[s]``. A PB whose serial is at or above
its stream's floor holds units that recovery may replay (programmed since the
checkpoint, or uncommitted at it). Serials are compared as plain 62-bit
counts, which do not wrap within the drive's life.

Such a PB must stay on flash until a later checkpoint has committed, and so
must a victim whose LUs the image still maps, because a relocation group can
be dropped at the replay. GC covers both the same way: with checkpoints on it
sets every emptied victim aside and erases it only after a checkpoint whose
quiet point came after that has committed (:doc:`gc`, "Set-aside victims").
It asks for that checkpoint itself when 16 victims wait, when the host waits
at the reserve with no victim left, or when its list is full, and it never
waits on one. A failed checkpoint releases the victims that were below their
floors, which keeps the pool going while checkpoints fail. After a
failure the checkpoint unit holds the next request back for a retry delay
(:doc:`checkpoint`), so a checkpoint that keeps failing cannot take and
release its image PBs at full rate, and the ``CKPT_FAIL`` interrupt tells
software.

``CKPT_ON`` 0 turns checkpoints off: GC erases its victims at once, and
checkpoint requests of any source are dropped without an event. Such a drive
cannot be recovered.

Flash layout
~~~~~~~~~~~~

The image goes into ``I`` data PBs that the checkpoint unit takes from the
free pool, and the commit records go into a log in the four anchor PBs that
follow the data PBs (``PB_COUNT`` to ``PB_COUNT + 3``). Format erases the
anchors with the data PBs. The image is four DRAM regions, each rounded up to
whole 4 KiB units and copied in this order with ``FlashProgramDram``:

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - Region
     - Base
     - Bytes
   * - directory
     - ``DIR_BASE``
     - ``4 * LB_COUNT``
   * - heap
     - ``HEAP_BASE``
     - ``HEAP_SIZE``
   * - heap metadata
     - ``HEAP_META_BASE``
     - ``64 * min(HEAP_SIZE >> 13, 2^23)``
   * - block table
     - ``BLOCK_BASE``
     - ``32 * PB_COUNT``

Each image unit's OOB names its generation, its image PB's index and the next
image PB, and the record (``thb_ckpt_record_t``, two copies in the OOB of two
anchor units) names the first image PB, ``I`` and the starts, floors and
counters listed in :doc:`checkpoint` ("Commit record"), which also gives both
layouts bit by bit. The record has a layout of its own over the OOB bits,
because its unit holds no LUs and the slots' 40-bit fields cannot hold 64-bit
sequence numbers and serials. A checkpoint whose flush meets a write-back
error, which finds no free PB for its image, one of whose image programs fails
or which finds no anchor to write its record to, does not commit and ends with
``ckpt_fail``. A reset during a checkpoint leaves the newest committed record
and its image intact.

Ports between checkpoint, block table and recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Port
     - From, to
     - Use
   * - ``ckpt_req_valid``, ``ckpt_req_ready``, ``ckpt_gnt_valid`` with
       ``pb_gnt``
     - checkpoint unit, block table
     - one image PB per grant, taken from the pool and written as an image PB
       (state 6); served while the pool holds any PB, ahead of the streams
   * - ``ckpt_need``
     - checkpoint unit, block table
     - PBs the block table keeps in the pool for the next image (``I`` less
       the running attempt's grants, 0 with checkpoints off), registered by
       the block table; the checkpoint unit raises it back to ``I`` at the
       commit or failure, a cycle before the grants are cleared
   * - ``blk_op`` of ``BlkSrcFormat``
     - checkpoint unit or recovery, block table
     - ``BlkErased`` or ``BlkBad`` for each released image PB, and from
       recovery the operations of :doc:`recovery`
   * - ``free_count``
     - block table, checkpoint unit
     - the pool's size; a checkpoint that needs a PB while it is 0 fails
   * - ``image_valid``, ``image_index``, ``image_pbn``
     - recovery, checkpoint unit
     - each image PB of the record recovery loads, before ``load_valid``
   * - ``load_valid``, ``load_gen``, ``load_floor``, ``load_anchor``,
       ``load_write``, ``load_anchor_bad``, ``load_next``, ``load_image_pbs``
     - recovery, checkpoint unit
     - the record loaded: generation, floors, active anchor and its first
       erased unit, bad-anchor mask, prepared anchor and ``I``
   * - ``format_done``, ``format_gen``
     - format, checkpoint unit
     - format has ended, and the generation to go on above
   * - ``rebuild``, ``rebuild_serial``
     - recovery, block table
     - the rebuild walk, below

The block table holds an image PB out of the pool and off every bucket list
until a ``BlkErased`` or ``BlkBad`` for it arrives, keeps it as an image PB
through a rebuild, and reopens it on ``BlkRecover``. Recovery returns every
image PB that does not belong to the record it loads (see :doc:`recovery`).

Recovery
~~~~~~~~

Recovery is started by ``CMD.RECOVER`` with ``CTRL.ENABLE`` 0, after a reset
or on a quiet block (:doc:`interface`, "Format and recovery without a
reset"). It finds the newest record in the anchor log and reads the
image back with ``FlashReadDram`` from the PBs the record names. With no
record, or with unreadable units that could hold a newer committed record, it
ends with ``recover_fail`` rather than fall back to an older record
(:doc:`recovery`). It then invalidates the cache and starts the block table's
rebuild (below).

It reads the OOB of unit 0 of every data PB. A PB of stream s whose serial is
at or above s's floor and less than ``PB_COUNT`` above it is placed in the
array at ``CKPT_BASE``: entry ``s * PB_COUNT + (serial - floor)``, four bytes,
``{1'b1, 1'b0, pbn}``, the array having been zeroed first. When unit 0 reads
anything but ``FlashOk`` or ``FlashErased`` (a failed program, or a retention
error), units 1, 2 and so on are read until one reads ``FlashOk``, and that
unit's stream and serial stand for unit 0's. If a unit reads ``FlashErased``
first, or none up to unit 1,023 reads ``FlashOk``, the PB holds nothing to
replay and is left as the image has it. A data PB whose unit 0 reads
``FlashErased`` is sent ``BlkErased`` on the block-table port after the rebuild
has ended and before the first replay operation, since GC may have erased it
after the checkpoint. The block table ignores it for a PB that is already free
or bad. A data PB whose unit reads ``FlashOk`` with stream ``StreamCkpt`` and
another generation than the record's is erased and sent ``BlkErased`` (or
``BlkBad`` when the erase fails) at the same point.

Stream s's replay walks its part of the array in order and each PB from unit 0
until 31 units past the first unit that reads ``FlashErased``, or until unit
1,023 has been read. A unit that reads any other status than ``FlashOk`` is
skipped and the walk goes on,
because a program failure or a single retention error must not cut off the
units behind it. For example, when the program to unit 40 of PB X fails while
units 41 to 60 complete and their batch is answered, the walk skips 40 and
replays 41 to 60. Programs are only issued to erased units, and a unit whose
program failed reads ``FlashUncorrectable`` until its PB is erased
(:doc:`interface`), so a unit reads ``FlashErased`` only behind the last
program that reached the PB, or where a program was in flight at the power
loss. No LU behind such a unit was answered,
because a batch is answered only after all its programs, and batches of a
stream leave in program order. The units that completed behind a cut program
are still replayed, so that their sequence numbers are not reused and the
block table counts their LUs. A stream has at most 32 programs in flight, so
they lie within 31 units of the cut.

A unit is dropped when its ``first_seq`` is below ``start[s].seq``, and in a
unit whose ``first_seq`` equals it, the slots below ``start[s].slot`` are not
sent. The three streams are merged by ``seq``, lowest first.

The replayed LUs go to the update engine on ``upd_lu`` in slot order, unit
after unit, in the LB groups of the batches they were written in as far as
the flash shows them (:doc:`recovery`, "Replay groups"). Each carries the
OOB's stream, the unit's PUA and slot as the new location and, for GC and
scrub, the OOB's source. Host LUs apply
unconditionally, GC and scrub LUs only where they still resolve to their
source, which is exactly what the update engine does with those streams. The
update engine's ``commit`` answers go to recovery, not to the front end. Before
a unit's LUs recovery sends the block-table operations the write path would
have sent: ``BlkRecover`` with the PB's serial before the PB's first unit that
reads ``FlashOk``, when that unit's sequence number is at or above
``seq_next`` (the PB was first programmed after the quiet point, or its earlier units are
unreadable), and
``BlkProgrammed`` with the unit's LU count when its sequence number is at or
above ``seq_next``. After the last unit it sends ``BlkClose``
for every PB in the array, loads the packer's sequence counter with one more
than the highest sequence number read, or with the record's ``seq_next`` if
that is larger (so a recovery with nothing written after the checkpoint does
not hand out sequence numbers again), and starts a checkpoint. The block goes
online when software sets ``CTRL.ENABLE`` after ``STATUS.RECOVER_BUSY`` falls.

A host write answered with an error after its programs (heap exhausted, or a
memory or descriptor error in the commit) has its LUs on flash like any other,
and recovery cannot tell it apart, so it replays the write, which may now
succeed. We do not prevent this, because the units would have to be marked on
flash after the commit failed. :doc:`interface` gives the outcome seen by the
host.

Block-table rebuild and ``BlkRecover``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rebuild_i`` (one-cycle pulse, with ``serial_next_i``) makes the block table
walk every entry of PB 0 to ``PB_COUNT - 1`` as the image left them and rebuild
its on-chip state: free entries, and open entries with ``maxpgs`` 0, join the
free pool (written free); open entries with ``maxpgs`` above 0 stay open;
closed entries stay closed; listed and victim entries are listed on their
bucket list; aside entries are listed on list 0; bad and image entries stay
as they are. The serial counters are loaded from
``serial_next_i``. ``idle_o`` is low during the walk, and the operation ports
take nothing until it ends.

``BlkRecover`` (pbn, serial) reopens a PB that recovery found written after
the checkpoint: a PB on a bucket list or in the free pool leaves it, and the
entry becomes open with counts 0 and the given serial. A PB that is already
open with the same serial keeps its counts. That is the case when unit 0 was
programmed before the checkpoint and has become unreadable since, so recovery
took a later unit for it, and clearing the counts would leave the LUs of
unit 0 and of the other units before the checkpoint uncounted. The free pool is linked
both ways for this, so a PB can leave it from the middle. The stream's serial
counter becomes at least ``serial + 1``. A bad PB stays bad and keeps its
counts, and the replay's ``BlkProgrammed`` and the update engine's operations
still count its LUs, as they did before the reset.
