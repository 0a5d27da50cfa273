Recovery
========

The recovery unit (``thb_recover``, ``rtl/ckpt``) brings the block back after a
reset from the newest checkpoint. It searches the log of commit records in the
four anchor PBs for the newest record, copies the image back into DRAM with
``FlashReadDram`` from the chain of image PBs that the record names, and has
the block table rebuild itself from that image. It then finds every PB opened
since the checkpoint by reading unit 0 of each data PB, returns the image PBs
of other checkpoints to the pool, sorts the PBs opened since the checkpoint by
block-open serial in a DRAM array, and replays their units to the update
engine in program order, merging the three streams by sequence number.
Finally it closes every PB it placed, loads the packer's sequence counter and
pulses ``done_o``. The contract with the other units is in :doc:`write_path`
(sections "Checkpoint and recovery" and "Block-table rebuild and
``BlkRecover``"), and the record and image formats are in :doc:`checkpoint`.

A recovery can also be started without a reset, once the block is quiet
(:doc:`interface`, "Format and recovery without a reset"). The other units
then drop what a reset would have cleared, as it starts and while it runs,
so the unit itself runs the same steps either way.

Recovery shares cache client ``ClientCkpt``, flash client ``FlashClientCkpt``
and block-table source ``BlkSrcFormat`` with format and the checkpoint unit.
It drives those ports only while ``busy_o`` is high and ignores whatever
arrives on them while it is idle.

Structure
---------

The unit is split into six modules:

* ``thb_recover`` holds the sequence, the shared cache and flash request
  registers and the clock gate;
* ``thb_recover_load`` sizes the image, chooses the record and reads the image
  back;
* ``thb_recover_place`` zeroes the array, issues the unit-0 scan reads (and the
  reads that follow an unreadable unit 0), sends ``BlkErased`` and forms the
  bounds of each stream's part of the array;
* ``thb_recover_scan`` turns the scan's OOB records into array entries;
* ``thb_recover_replay`` merges the three streams and sends the block-table
  operations and the LUs;
* ``thb_recover_stream`` (one per stream) walks its part of the array and reads
  the OOB records of its PBs ahead of the merge.

Operation
---------

Commit record
~~~~~~~~~~~~~

At ``start_i`` we size the image in three cycles with shifts and adds only, as
the checkpoint unit does (see :doc:`checkpoint`, "Image size"):

.. code-block:: text

   U = (LB_COUNT + 1023) >> 10
     + (HEAP_SIZE + 4095) >> 12
     + (min(HEAP_SIZE >> 13, 2^23) + 63) >> 6
     + (PB_COUNT + 127) >> 7
   I = (U + 1023) >> 10

With ``CKPT_ON`` 0 recovery fails at once without a read.

The records sit in the anchor PBs ``PB_COUNT`` to ``PB_COUNT + 3``, appended
in generation order, two copies per record, with units whose program failed
stepped over (:doc:`checkpoint`, "Record log"). We sort every unit read from an
anchor into one of three kinds:

* valid: status ``FlashOk``, stream ``StreamCkpt``, magic ``CkptMagic``,
  ``units`` equal to U and ``image_pbs`` equal to I. Its generation is
  ``oob.seq``;
* erased: status ``FlashErased``;
* unreadable: anything else, which includes ``FlashOk`` with other contents.

A committed record needs two programmed units, copy 0 and then copy 1 in a
later unit, and either copy gives the whole record. A record whose copies both
read unreadable therefore leaves at least two unreadable units behind the last
valid unit, and a lone unreadable unit can never hide one. The search rests
on this.

First we read the head of each anchor: units 0, 1, 2 and so on, until a unit
reads valid or erased, or unit 1,023 has been read. Every anchor has its own
local tags, so the four heads are read in parallel. The anchor is then

* used, with first generation g, when a valid unit of generation g ended the
  read;
* empty, when an erased unit ended it with at most one unreadable unit before
  it;
* suspect, otherwise: two or more unreadable units and no valid one.

The active anchor X is the used anchor with the largest first generation. The
log moves through the anchors in one order and erases an anchor before it
takes records again, so every record in X is newer than every record in the
other anchors. With no used anchor, recovery fails.

Then we walk X from unit 0 to its first erased unit, or to unit 1,023, with up
to 64 reads in flight. The record taken, r, is the valid unit with the largest
generation in X. Recovery fails when

* two or more units after the last valid unit of r's generation and before the
  first erased unit read unreadable, since they may hold a newer committed
  record; or
* r names a prepared anchor (``next_ready`` 1) that is suspect and that
  ``anchor_bad`` does not mark, since the log may have moved on to it.

Every other suspect anchor, and every anchor that r marks bad, is ignored
whatever it reads. The checkpoint unit erases an anchor only while no
committed record names it (:doc:`checkpoint`, "Record log"), so a suspect
anchor that r does not name is an erase that was cut by a reset or failed, and
holds no record newer than r. For example, with
anchor 0 full and anchor 1 holding records 513 to 600 at units 0 to 175, unit
176 uncorrectable and unit 177 erased, r is record 600. If units 176 and 177
both read uncorrectable and 178 erased, recovery fails, because they may be the
two copies of record 601.

A record whose copy 0 is followed by an erased unit was cut by a reset before
its copy 1 completed. It is still taken when it is the newest, since copy 0 is
programmed only over a complete image, whose PBs are released only after a
later record commits or after the attempt fails (below, "Image"). No victim
set aside after its quiet point has been erased, because such an attempt
releases none. The record of the attempt before it has
committed, but its image PBs are now those of an older generation, which the
scan below returns to the pool.

From r come the generation, the floors, ``seq_next``, ``serial_next``, the
starts, ``image_head``, ``anchor_bad`` and ``{next_ready, next_anchor}``. The floor of stream s is
``start[s].serial`` when ``start[s].valid`` is set, otherwise
``serial_next[s]``.

Note that recovery fails, although falling back would be safe, when a failed
copy 1 and a failed retry left two unreadable units behind the newest record
and the reset cut the next retry. We prefer this to a fallback whose safety we
cannot show. An anchor whose erase failed at format may still hold records of
the drive's earlier life, but format has set the generations above them
(:doc:`checkpoint`, "Format and recovery"), so they never win.

Image
~~~~~

The image is read back from the chain of image PBs: image PB 0 is
``r.image_head``, and image PB ``k + 1`` is the ``next`` field of any unit of
image PB ``k`` read with ``FlashOk``. Unit u of the image is unit ``u & 1023``
of image PB ``u >> 10``. The image goes back directory first, then heap, heap
metadata and block table, unit k of a region to ``base + 4096 * k``. Up to 64
reads are in flight, one per local tag. Every image read must return
``FlashOk`` with stream ``StreamCkpt``, ``seq`` equal to r's generation and
``index`` equal to its image PB, and the last image PB's ``next`` must be all
ones, while that of every other image PB must name a data PB (below
``PB_COUNT``). When the units of one image PB disagree on ``next``, the first
one read with ``FlashOk`` names the next PB. Anything else ends with
``recover_fail`` after the reads in flight have completed, and there is no
fallback to an older record, whose image PBs are erased once r has
committed. Recovery also fails when the lowest valid unit of the largest
generation lies at or past the first erased unit, which a log written one
program at a time never shows.

Each image PB is named to the checkpoint unit on ``image_valid_o`` with its
index and PBN, once, before ``load_valid_o``. When every read has completed,
a ``CacheInvalAll`` drops whatever the cache held, and ``load_valid_o``
pulses with the generation, the floors, X on ``load_anchor_o``, X's first
erased unit on ``load_write_o`` (1,024 when X has none), ``r.anchor_bad``,
``{r.next_ready, r.next_anchor}`` and I for the checkpoint unit. In the same cycle
``rebuild_o`` pulses with ``serial_next`` from the record.

Placement array
~~~~~~~~~~~~~~~

The array has ``3 * PB_COUNT`` entries of four bytes at ``CKPT_BASE``, one part
per stream. We zero it with full-line cache writes and one masked write for a
partial last line, so nothing past the array is touched. Meanwhile unit 0 of
every data PB is read, up to 64 reads in flight, PB n using local tag
``n mod 64``. A record with ``FlashOk`` and a data stream s is placed when its
serial, taken as a 62-bit count, is at or above the floor and less than
``PB_COUNT`` above it:

.. code-block:: text

   index = open_serial[61:0] - floor[s][61:0]
   entry s * PB_COUNT + index = {1'b1, 1'b0, pbn}     (masked 4-byte write)

For example, with ``PB_COUNT`` 64 and a GC floor of ``{1, 30}``, a GC PB 17
opened with serial ``{1, 32}`` lands in entry ``64 + 2``, at byte
``CKPT_BASE + 264``. The subtraction is split over two cycles, the low 31 bits
first, because a 64-bit subtraction does not fit one cycle. The entry writes
wait until the last zeroing write has been accepted, and the cache keeps the
order of requests to one line.

When unit 0 reads anything but ``FlashOk`` or ``FlashErased``, the scan reads
unit 1 of the same PB under the same local tag, then unit 2 and so on, until a
unit reads ``FlashOk`` or ``FlashErased`` or unit 1,023 has been read. A unit
that reads ``FlashOk`` is placed as unit 0 would have been, by its own stream
and serial. A PB with no such unit is not placed and gets no operation. These
reads go ahead of the unit-0 reads of further PBs, and PB n + 64 waits until
PB n has its answer, because it takes the same tag. Note that a PB whose every
programmed unit reads uncorrectable costs up to 1,024 reads in series on its
tag.

A PB whose unit 0 reads ``FlashErased`` gets a ``BlkErased`` on the
block-table port instead. Such a PB holds no programmed unit even after a
reset in mid-program, because the packer issues unit 1 of a PB only after
unit 0 has completed (:doc:`packer`). GC erases a set-aside PB after the
newest checkpoint has committed, and the image then still shows it as an aside
PB, which the rebuild lists, so without this GC would later pick it as a
victim and erase it again. The block table ignores ``BlkErased`` for a PB that is
already free or bad, so we send it for every erased PB. These PBs queue in an
eight-entry FIFO and go out only after the rebuild has ended (``blk_idle_i``
high after the pulse), because the rebuild walk takes no operation and would
overwrite the entry again. The scan does not finish until the last one has
been taken, so every ``BlkErased`` comes before the first replay operation.
When the FIFO is full, the completions are held back until the rebuild ends.

A data PB whose unit 0, or the later unit that stands for it, reads
``FlashOk`` with stream ``StreamCkpt`` is an image PB and is never placed.
When its generation (``oob.seq``) is r's, it belongs to the image just loaded,
which the rebuilt table already holds as image PBs, and it gets no operation.
Any other generation marks a PB of an older image that was not yet released,
or of an attempt that failed or was cut by the reset. Recovery erases such a
PB with ``FlashErase`` and sends ``BlkErased`` for it when the erase completes
with ``FlashOk``, or ``BlkBad`` otherwise. These operations go out like the
``BlkErased`` of erased PBs, after the rebuild and before the first replay
operation, and the scan does not finish until the last has been taken. An
image PB whose unit 0 reads ``FlashErased`` (an older image released since the
checkpoint) gets ``BlkErased`` like any erased PB, which the block table
applies to image PBs too. A data PB in which no unit reads ``FlashOk`` and
whose unit 0 does not read ``FlashErased`` (a failed program of unit 0 whose
``BlkBad`` was lost at the reset, or a PB that reads unreadable throughout) is
sent ``BlkBad`` at the same point, so no PB is left out of the pool unseen.
After the scan the table holds exactly r's image PBs as image PBs.

The zeroing and the scan run while the block table rebuilds, because neither
touches the block table or its region. Only the replay waits until
``blk_idle_i`` is high again, and it samples ``blk_idle_i`` only from the cycle
after the ``rebuild_o`` pulse on, when the block table has dropped it.

Replay
~~~~~~

Each stream cursor reads its part of the array one cache line at a time and
takes the placed entries in index order, skipping zero entries. It only reads
up to the highest index the scan placed for that stream. For each PB it reads
the OOB of unit 0, 1, 2 and so on, up to eight reads in flight per stream,
and stops 31 units past the first unit that reads ``FlashErased`` (or after
unit 1,023). A unit that reads ``FlashErased``, or any other status but
``FlashOk`` (``FlashUncorrectable`` from a failed program or a
retention error), is dropped and the walk goes on. Units whose ``first_seq`` is
below ``start[s].seq`` are dropped too, and in a unit whose ``first_seq``
equals it, the slots below ``start[s].slot`` are not sent.

``first_seq`` rather than ``seq`` decides, so that a retry belongs to its PU.
For example, take a host batch whose PU 3 goes to unit 40 of PB X with sequence
number 100 and fails, while PUs 4 to 6 go to units 41 to 43 with 101 to 103 and
complete. The retry goes to unit 0 of PB Y with ``seq`` 104 and ``first_seq``
100. If the checkpoint is taken after slot 0 of PU 3 has been committed, the
start is ``{X's serial, 100, slot 1}``: X is placed, unit 40 reads
uncorrectable and is dropped, units 41 to 43 are replayed whole, and the retry
in Y is replayed from slot 1.

An erased unit in mid-PB is usually the write point, but it can also be a
program cut by the reset while later programs to the same PB completed, since
a stream has up to 32 programs in flight. We read up to 31 units past the
erased unit that completed first and replay the ones that read ``FlashOk``.
Their batch never committed, so their writes were never answered, and
replaying them keeps the packer above their sequence numbers and the block
table's ``maxpgs`` equal to the LUs on flash. For example, with units 0 to 9 of
a PB programmed and unit 6 cut, units 0 to 5 and 7 to 9 are replayed and reads
go on to unit 37.

The merge takes the oldest head of the three streams, but only when every
stream that has not finished offers one, so a slow stream can never be
overtaken. There is one exception. While a host group is open (the held LU
below is a host LU), the merge waits for the host stream's next unit or its
end, and takes that unit first when the group goes on into it (see `Replay
groups`_). Each unit goes out in this order:

#. the last LU of the unit before, held back until recovery knows whether its
   group goes on into this unit (see `Replay groups`_);
#. ``BlkRecover`` with the unit's ``open_serial``, when it is the first unit
   of its PB that reads ``FlashOk`` and its sequence number is at or above
   ``seq_next`` (the block table keeps the counts of a PB already open with
   that serial);
#. ``BlkProgrammed`` with the unit's ``count``, when its sequence number is at
   or above ``seq_next``;
#. its LUs on ``upd_lu`` in slot order but the last, once both operations
   have been taken.

After the last unit of the replay its held LU goes out with ``last`` set.
Every LU carries the unit's stream, tag 0, its LPN, the unit's PUA and its
slot, and ``scrub_dir`` 0. GC and scrub LUs carry their source PUA and slot,
and host LUs carry ``PuaNull`` and 0. Commits from the update engine are taken
every cycle and dropped. The update engine still counts every host LU it
commits in ``WRITES``.

Replay groups
~~~~~~~~~~~~~

The LUs go to the update engine in the LB groups it took before the power
loss, as far as the flash shows them. A batch of the packer holds at most 64
LUs in LPN order and never shares a PU with another batch, and inside a batch
a PU ends only when the next LU does not fit it (:doc:`packer`, "Packing
rule"). An LB group of a batch is therefore a run of LUs of one LB with rising
LPNs in consecutive units of one stream, and every unit of the run but the
last is full for the LU that follows it. Two LUs that follow each other in the
replay are sent in one group when all of these hold:

* they have the same stream and the same LB (``lpn[39:10]``), and the second
  has the higher LPN;
* they lie in one unit, or the first is the last LU of its unit and that unit
  holds 8 LUs or its ``end_offset`` plus the size of the next unit's slot 0 is
  above 4,096. That size is the next unit's ``slots[1].offset`` when it holds
  two LUs or more, and its ``end_offset`` otherwise;
* the group holds fewer than 64 LUs.

The next unit is the one the merge takes. For a host group that is the host
stream's next unit whenever the rule joins it, even if GC or scrub units with
lower sequence numbers wait. Host LUs apply unconditionally, so taking them
ahead changes no mapping, and GC programs that fall between the units of a
host batch, as they do on a full drive, no longer split its groups. GC and
scrub units keep the order of sequence numbers. A relocation in a later batch
can take its source from a host unit programmed between the two batches, and
if its group ran ahead of that unit, the relocation would not apply and the
LPN would stay in the source's PB, which may have been set aside and erased
since the record loaded, so its data would be lost.

Otherwise ``last`` is set on the first of the two. For example, take a host
batch of 1,000-byte LUs with LPNs 0x1001 to 0x1004 of LB 4 and 0x1401 to
0x1409 of LB 5, programmed to units 20 to 23 with four LUs in each of the
first three. It goes out as a group of four for LB 4 and one of nine for LB 5,
because units 21 and 22 end at offset 4,000 and a fifth LU of 1,000 bytes
would not have fit. If the next batch starts at unit 24 with LPN 0x140A of LB
5 and 500 bytes, that LU starts a new group, because it would have fit into
unit 23 behind its single LU had it been in the same batch.

The groups matter because of the heap. Each group allocates a block for the
LB's new descriptor and frees the old one. Sent as one group per unit, the
LB 5 group above would allocate and free blocks for two descriptors that never
existed before the power loss. The buddy heap then holds the same descriptors
at other offsets, and near a full heap a size class that had a free block
before the power loss can have none. The group with an answered write then
fails with ``RspErrHeap`` and the write is lost. With the groups as they were, the allocator starts from
the checkpoint's state and gets the same requests in the same order, so the
groups that found a block before the power loss find one again, and those of
writes answered ``RspErrHeap`` fail again.

The groups and the heap can still differ from what they were in these cases:

* two batches of a stream meet in one LB with rising LPNs and the last PU of
  the first is full for the first LU of the second (always so with 4,096-byte
  LUs). Their groups go out as one;
* a program of another stream lies between two units of a GC or scrub batch,
  which splits the batch's group there;
* a retried PU comes after the later PUs of its batch and starts a group;
* during GC's scrub fence, LUs of the LB being scrubbed that are handed after
  the LU with ``lb_last`` join its batch and group but start a PU of their
  own, which splits the group;
* the update engine took the batches of different streams in the order their
  programs completed, which can differ from the order of their sequence
  numbers;
* programmed batches that were never committed (one stalled at the reserve,
  or cut by the power loss) commit at the replay and take heap that they never
  had before;
* a write answered ``RspErrMem`` or ``RspErrDesc`` can commit at the replay;
* the allocator hands out blocks from head caches that its sequencer refills
  and spills in the background, so which block a request gets can depend on
  timing.

In those cases a replayed group can still find the heap exhausted near a full
heap where the commit before the power loss did not, and it is dropped like
any failed group. ``HEAP_EXHAUSTED`` then counts during recovery, as it does
for the groups of writes answered ``RspErrHeap`` that fail again, so the
count does not tell the two apart. A dropped host group loses the answered
writes in it. A dropped GC or scrub group is worse: when GC erased the
relocation's source PB after the relocation committed, the LPN stays mapped
to that PB, which may hold other data by now. Recovery cannot prevent this on
its own, because it cannot tell such a group from one that also failed before
the power loss. It needs heap that only the replay may use, which the
allocator does not provide. :doc:`interface` ("Power loss") gives what the
host sees.

Close and finish
~~~~~~~~~~~~~~~~

After the last unit we wait two cycles and then for ``update_idle_i``. The
cursors then walk the array once more, and every placed PB gets a
``BlkClose``. ``seq_load_valid_o`` and ``done_o`` pulse together with the
``recover_done`` event, and ``busy_o`` falls.

The packer must never reuse a sequence number, so ``seq_load_o`` is the larger
of ``seq_next`` from the record and one more than the highest sequence number
read from a data unit (a unit read by the scan, or any unit the walk read with
``FlashOk``, replayed or not). Every compare of sequence numbers and serials
takes the whole 64-bit value, since neither wraps within the drive's life. When
nothing was written after the checkpoint, this is ``seq_next``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Port
     - Use
   * - ``cfg_i``
     - ``LB_COUNT``, ``PB_COUNT``, the region bases and sizes, ``CKPT_BASE``
       and ``CKPT_ON``, which must not change while ``busy_o`` is high
   * - ``start_i``
     - one-cycle pulse from ``CMD.RECOVER``; ignored while busy
   * - ``busy_o``, ``done_o``
     - busy from the cycle after the start until the end; ``done_o`` pulses
       once after a successful recovery
   * - ``image_valid_o``, ``image_index_o``, ``image_pbn_o``
     - image PB ``index`` of the record taken is ``pbn``; one pulse per image
       PB, all before ``load_valid_o``, no ready
   * - ``load_valid_o``, ``load_gen_o``, ``load_floor_o``,
       ``load_anchor_o``, ``load_write_o``, ``load_anchor_bad_o``,
       ``load_next_o``, ``load_image_pbs_o``
     - one-cycle pulse with the record taken: its generation and floors, the
       active anchor X and its first erased unit (11 bits), the record's
       ``anchor_bad`` and ``{next_ready, next_anchor}``, and I; the values
       hold afterwards
   * - ``cache_req_*``, ``cache_rsp_*``
     - client ``ClientCkpt``: ``CacheInvalAll``, zeroing and entry writes,
       array line reads (request id = stream)
   * - ``flash_cmd_*``, ``flash_cpl_*``
     - client ``FlashClientCkpt``: ``FlashReadOob``, ``FlashReadDram`` and
       ``FlashErase`` (image PBs of other generations)
   * - ``blk_op_*``
     - source ``BlkSrcFormat``: ``BlkErased``, ``BlkBad``, ``BlkRecover``,
       ``BlkProgrammed``, ``BlkClose``
   * - ``rebuild_o``, ``rebuild_serial_o``, ``blk_idle_i``
     - the block-table rebuild
   * - ``upd_lu_*``, ``update_idle_i``
     - replayed LUs as ``thb_upd_lu_t`` groups
   * - ``commit_*``
     - the update engine's commits; ``commit_ready_o`` is always high
   * - ``seq_load_valid_o``, ``seq_load_o``
     - the packer's next sequence number, with ``done_o``
   * - ``events_o``
     - ``recover_done``, ``recover_fail`` and ``read_uncorrectable``, which
       pulses for every unit read in the scan or the walk whose status is
       neither ``FlashOk`` nor ``FlashErased``
   * - ``clk_en_o``
     - the clock enable, registered

``flash_cpl_ready_o`` is high while recovery reads records, the image or
replay units. During the unit-0 scan it comes from a flop that falls when the
eight-entry FIFO in front of the entry writes, or the one in front of the
``BlkErased`` operations, could overflow.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Result
   * - no used anchor
     - ``recover_fail``, nothing loaded
   * - ``CKPT_ON`` is 0
     - ``recover_fail`` at once, no flash read
   * - two or more unreadable units after the newest record in X, or a
       suspect anchor that the record does not mark bad
     - ``recover_fail`` after the anchor reads, nothing loaded
   * - an image read that is not ``FlashOk`` with stream ``StreamCkpt``, the
       record's generation and the right ``index``, or a last image PB whose
       ``next`` is not all ones
     - the remaining image reads complete, then ``recover_fail``, nothing
       loaded
   * - a data PB holds image units of another generation
     - the PB is erased and sent ``BlkErased``, or ``BlkBad`` when the erase
       fails
   * - a cache response with an error
     - the current phase ends, then ``recover_fail`` (after the
       invalidate-all, the scan or the close walk)
   * - a replayed unit reads ``FlashErased``
     - the unit is dropped, and the walk of its PB ends 31 units past the
       first such unit
   * - a replayed unit reads any other status than ``FlashOk``
     - the unit is dropped and the walk of its PB goes on
   * - unit 0 of a data PB reads neither ``FlashOk`` nor ``FlashErased``
     - the first later unit that reads ``FlashOk`` stands for it, and without
       one the PB is sent ``BlkBad``

After ``recover_fail`` nothing is left in flight, and ``done_o`` does not
pulse. A cache error in an array read returns zeros, so that stream's walk
ends early, and the groups already sent stay sent.

Clock gating
------------

The unit sits behind its own ``thb_clock_gate``. Its work in a cycle is any
of: a command or request taken, a completion or response arriving, a pipeline
stage or an output register to load, a pulse to end, or a state change. Those
terms are too deep for the gate's enable, so the enable is a flop that is set
after every cycle with work, ORed with the wake terms: the start pulse, a
completion or cache response, the ready of a command, cache request, block
operation or group held at an output, the block table's idle flag while
recovery waits for the rebuild, and the update engine's idle flag in the wait
before the close walk. The clock runs in every cycle with work and in the
cycle after it. While recovery waits for flash completions, cache responses,
the rebuild or the update engine, the clock is off, and while idle the enable
is low except for the start pulse.

Timing and cost
---------------

Synthesis at the ASAP7 slow corner (``make synth-recover``) gives 73,441
cells, 18,524 of them registers, and an area of 12,022 um2. The slot store of
the replay (32 rows of 664 bits, the eight slots of each unit without their
offsets) takes 15 ``fakeregfile_32x46`` macros. The walk's ring of unit
outcomes (64 entries of 34 bits) and the stream cursors' rings, which carry
each unit's first LPN, slot 0 size and end offset for the replay groups, are
flops. With ideal clocks the latest path, from the completion port into the
scan's erase flag, misses the 1,876 ps clock by 148 ps, and the synthesis
estimate of the layout meets the clock with 30 ps to spare, on the path from
the update engine's ready into the enable's work flop.

Completions are registered before the stream cursors see them, and so are
the record, image and scan completions before they are checked. The merge
compares registered heads, the active anchor is chosen from registered
generations a cycle after the heads are in, and the slot store is read from
a register the cycle after the merge picks a unit. In the scan, the floor is
selected when the completion is taken, the high bits of the serial are only
compared with the floor's, and the entry address is formed before the FIFO. A
scan completion is registered before it frees or reuses its tag, and the
64-bit compare and increment of ``seq_load_o`` take a cycle each.
The 40-bit end address of each stream's part of the array is added over two
cycles.

The ``timing`` test of the bench measures a recovery with a 22-unit image and
100 replayed units (404 LUs in 16 PBs), with flash reads answering after 100
cycles, cache responses after 6 cycles, a 64-cycle rebuild and no
backpressure.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Point
     - Cycle after the start
   * - ``load_valid_o`` (anchor heads, walk, image, invalidate-all)
     - 419
   * - first LU (zeroing, scan of 64 PBs, first OOB reads)
     - 721
   * - last LU
     - 8,268
   * - ``done_o``
     - 8,300

A unit costs seven cycles plus one per LU in the emitter, and each stream has
at most eight OOB reads in flight, so with long flash reads the replay rate is
eight units per read latency per stream. Every PB of this test ends at an
erased unit after a few units, so each also costs the 31 reads past it, about
four read latencies, and those dominate the 75 cycles per unit seen here. On a
drive in use the PBs before the newest of each stream are full, and only the
newest ones and the PBs left after a failed program pay for those reads. The
last LU goes out only when every walk has ended, because it is held until
the replay has no unit left.

The bench's update engine takes each group at once. In the block the update
engine takes a group, commits it and releases the LB's lock before it takes
the next, so the number of groups sets the replay time there. For example,
in the top-level test ``recover_err_write`` (seed 1) 1,196 host LUs replay
in the same groups the update engine took before the power loss, and
recovery takes 69,115 cycles.

Verification
------------

The testbench (``dv/recover/thb_recover_tb.sv``) contains models of the flash
(per-unit OOB records, erased and uncorrectable units, out-of-order
completions with random latency), the cache port over a DRAM array, the block
table (records every operation, keeps ``blk_idle_i`` low for a random time
after the rebuild pulse and takes nothing meanwhile) and the update engine
(random backpressure, ``update_idle_i`` low for a while after each group,
random commits). It writes a history into flash: three streams program units
into PBs with consecutive serials (with gaps, as from a spare that was never
written), or whole batches packed by the packing rule, a checkpoint records
the starts somewhere among each stream's last units, GC erases and reuses some
PBs below the floors, and more units follow. The checkpoint's image goes into
a chain of data PBs and its record copies into an anchor's log. A model of
the record search, written from this page, picks the record, the anchor, the
write point and the image chain from the flash contents. A reference model
built from the history gives the expected array, the image PBs to erase and
the ``BlkErased`` and ``BlkBad`` operations, the replay in merge order with
its operations and replay groups, the closes and ``seq_load_o``, and the
bench compares every transfer against them.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it covers
   * - ``basic``
     - one unit after a checkpoint, nothing after it, a small mix, erased and
       reused PBs, an uncorrectable unit in mid-PB that is skipped
   * - ``w3_gap``
     - unit 40 of a PB fails and units 41 to 60 follow, and single
       uncorrectable units in several PBs, with the checkpoint before and
       among them
   * - ``cut_programs``
     - a program cut in mid-PB with up to 31 later units of the PB completed,
       the newest of them above every other unit. They must be replayed and
       raise ``seq_load_o``
   * - ``unit0_unreadable``
     - PBs whose unit 0 reads uncorrectable, placed by unit 1 or a later unit,
       with and without ``BlkRecover``, and one with no readable unit, which
       gets ``BlkBad``
   * - ``retry_order``
     - retries whose ``first_seq`` lies below later units of the stream, with
       the start on the retried PU and behind it
   * - ``wrap``
     - sequence numbers and serials from just below 2^32 to above it, and
       near 2^62
   * - ``random``
     - random sizes, PB lengths, gaps, latencies and backpressure
   * - ``long_pb``
     - a PB written to unit 1,023 after the checkpoint
   * - ``big_image``
     - a 1,295-unit image in a chain of two image PBs
   * - ``reset``
     - reset in mid-recovery, then a full recovery
   * - ``records``
     - a log over all four anchors with the active one picked by first
       generation, newer units with a wrong magic, a wrong U or a wrong I, a
       copy 0 followed by an erased unit (taken), stepped-over units before
       and between copies, unit 0 of an anchor unreadable, and
       ``load_write_o`` for a full and a partly written anchor
   * - ``record_copies``
     - one unreadable copy of the newest record, one and two unreadable units
       after it (the second fails), a suspect anchor that r names as
       prepared (fails) with and without its bit in ``anchor_bad``, and one
       that r does not name (ignored), an empty anchor with one unreadable unit, an
       image unit of another generation, index or ``next`` (fails), and image
       PBs of older and newer generations in the scan, erased and returned
       with ``BlkErased`` or ``BlkBad``
   * - ``out_of_range``
     - serials more than ``PB_COUNT`` above the floor place nothing
   * - ``no_record``
     - every anchor empty or suspect, and ``CKPT_ON`` 0
   * - ``image_fail``
     - one image read fails
   * - ``cache_error``
     - an error response to the invalidate-all, a zeroing write, an entry
       write and an array read
   * - ``erased_pbs``
     - most PBs below the floors erased after the checkpoint with a slow
       rebuild, a drive with every PB erased, and erased PBs mixed with a
       replay. Every PB whose unit 0 reads erased must get exactly one
       ``BlkErased``, after the rebuild and before any replay operation
   * - ``groups``
     - batches of one LB told apart by PUs that are not full (one group per
       batch, which the model itself must find), 4,096-byte LUs whose groups
       run across batches up to 64 LUs, and batches of all three streams with
       units of other streams between their units, where host groups run
       ahead (at least one host unit taken ahead of an older unit over the
       four histories)
   * - ``timing``
     - fixed latencies, 100 replayed units, the figures above

``make test-recover`` builds the bench with the simulator and runs
``dv/recover/tests.list``. The same bench builds in Verilator with
``--coverage-line``, where the list covers 99% of the unit's lines.
