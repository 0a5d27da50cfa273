GC relocation engine
====================

The GC relocation engine (``thb_gc``, ``rtl/gc``) frees flash blocks. While the
block table reports the PBs the streams may take (``avail``, :doc:`interface`,
"Free space") below ``GC_THRESHOLD``, GC takes the head of the lowest
non-empty bucket list as its victim, reads the OOB record of every
unit of the victim and looks each LU up through the front end's background
port. An LU whose lookup still resolves to the victim, at the very unit and slot
it was read from, goes to the write packer's GC stream as a conditional
relocation. The update engine applies a relocation only if the LU still
resolves to its source when the group commits, and it takes every location of
the victim that stops being referenced off the victim's ``curpgs``. When
``curpgs`` reaches zero, every host lookup that could still read the old
locations has been released and the scrub engine has let go of the PB, the
victim is done. With checkpoints off GC erases it at once and hands it back
to the block table, free or bad. With checkpoints on GC sets it aside instead,
and the checkpoint unit erases it after a checkpoint whose quiet point came
after that has committed (see `Set-aside victims`_).

A victim is always a closed PB. The packer closes a PB after its last unit,
but recovery closes every PB that was open at the power loss, so a victim can
have erased units behind its last program, and a program cut by the reset can
leave an erased unit before it. GC therefore reads a victim only as far as its
``maxpgs`` LUs reach (see `Scan`_). A PB that a program failure closed early
is marked bad and never becomes a victim. The
block table hands out no PB of bucket list 1,023, because relocating one would
free almost nothing, and it stops handing out victims while the host waits
and the last five erases did not raise the pool (:doc:`blocks`). GC then
retries every 256 cycles as it does with no victim at all.

The engine has three parts:

* ``thb_gc`` holds the victim state machine, the ``curpgs`` polls, both
  erase fences, the block-table operation and the clock gate;
* ``thb_gc_aside`` keeps the set-aside list, releases its entries at a
  checkpoint's end and asks for checkpoints;
* ``thb_gc_reads`` issues the OOB reads and the erase, takes the completions
  and keeps the records in a buffer;
* ``thb_gc_lookup`` sends the lookups, checks the answers and queues the
  relocations for the packer.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Port
     - Use
   * - ``cfg_i``
     - ``enable``: a new victim is taken only while it is 1, and ``ckpt_on``:
       victims are set aside while it is 1
   * - ``gc_needed_i``
     - from the block table, ``avail`` below ``GC_THRESHOLD`` or a host request
       waiting at the reserve
   * - ``lost_i``
     - the block table's ``lost_o``: its counts may miss live LUs, so no
       victim is taken, erased or set aside (see `Errors`_)
   * - ``victim_req_valid_o``, ``victim_req_ready_i``
     - asks the block table for the next victim
   * - ``victim_rsp_valid_i``, ``victim_found_i``, ``victim_i``
     - the answer, no ready; ``pbn``, ``curpgs`` and ``maxpgs`` are used. It may come in
       the cycle the request is taken (the block table answers with its ready)
       or later
   * - ``pgs_req_valid_o``, ``pgs_req_ready_i``, ``pgs_req_pbn_o``
     - asks for the victim's current ``curpgs``
   * - ``pgs_rsp_valid_i``, ``pgs_rsp_curpgs_i``
     - the answer, no ready
   * - ``blk_op_valid_o``, ``blk_op_ready_i``, ``blk_op_o``
     - block-table source ``BlkSrcGc``: ``BlkErased``, ``BlkBad``,
       ``BlkAside`` or ``BlkClose`` (a parked victim), count 0
   * - ``flash_cmd_*``, ``flash_cpl_*``
     - flash client ``FlashClientGc``: ``FlashReadOob`` and ``FlashErase``
   * - ``bg_req_*``, ``bg_rsp_*``
     - background lookups on ids 0 to 7
   * - ``fence_tags_i``
     - host tags holding a granted lookup (the front end's ``fence_tags_o``)
   * - ``rel_fire_i``, ``rel_tag_i``
     - a release transfer on the top's release channel, and its tag
   * - ``gc_lu_valid_o``, ``gc_lu_ready_i``, ``gc_lu_o``
     - relocations to the packer (``thb_reloc_lu_t``, ``lb_last`` and
       ``scrub_dir`` 0)
   * - ``hold_i``
     - the checkpoint's hold: no new erase and no new block-table operation
   * - ``quiet_o``
     - registered: in the cycle before, ``hold_i`` was high, no erase was in
       flight and no block-table operation was on the port. It rises a cycle
       after ``hold_i`` at the earliest, stays high while ``hold_i`` does and
       falls a cycle after it
   * - ``erase_floor_i[3]``
     - the floors of the newest committed checkpoint, one serial per stream
   * - ``ckpt_req_o``
     - one-cycle pulse: GC asks for a checkpoint to get its set-aside PBs
       back
   * - ``ckpt_done_i``, ``ckpt_commit_i``, ``ckpt_fail_i``
     - one-cycle pulses from the checkpoint unit: a checkpoint has ended
       (``end_o``), and it committed (``ckpt_done``) or failed
       (``ckpt_fail``), in the same cycle
   * - ``released_valid_o``, ``released_pbn_o``, ``released_take_i``
     - a released set-aside PB for the checkpoint unit's release (from
       flops), and its take (pulse). Valid only with checkpoints on.
   * - ``clear_i``
     - format or recovery runs: the set-aside list is emptied
   * - ``host_stall_i``
     - the block table's ``host_stall_o``
   * - ``pool_dry_i``
     - the block table's ``pool_dry_o``: checkpoints on, ``avail`` 0 and no
       image release running
   * - ``aside_o``
     - registered: GC holds set-aside PBs and fewer than ``FailLimit``
       checkpoints have failed in a row since the last commit, to the block
       table's ``gc_aside_i``
   * - ``fence_req_o``, ``fence_pbn_o``, ``fence_ack_i``
     - the erase fence with the scrub engine (its ``fence_req_i``,
       ``fence_pbn_i`` and ``fence_ack_o``)
   * - ``close_o``
     - one-cycle pulse to the packer's ``close_i``, at the end of every scan
       and inside the scrub fence
   * - ``drained_i``
     - the packer's ``gc_drained_o``: no LU of the GC stream is in the packer
   * - ``scrub_pending_i``
     - the packer's ``scrub_drain_o``: a closed or closing scrub batch has not
       yet left on the update port
   * - ``busy_o``
     - high from the victim request until the victim is erased, set aside,
       retired or given up, and during the erase of a released PB. Low while
       GC retries after finding no victim. The block table reads it to tell a
       full drive.
   * - ``events_o``
     - ``mem_err`` and ``read_uncorrectable`` once per uncorrectable OOB read,
       ``gc_relocated`` once per LU the packer takes, and ``gc_victim_done``
       when the block table takes ``BlkErased``
   * - ``clk_en_o``
     - the clock enable, registered, for ``ACTIVE_GC``

Without a scrub engine, ``fence_ack_i`` is tied high and ``scrub_pending_i``
low. Without a checkpoint unit, ``hold_i``, ``ckpt_done_i``,
``ckpt_commit_i``, ``ckpt_fail_i`` and ``released_take_i`` are tied low and
``cfg_i.ckpt_on`` must be 0. The parameters ``StallPolls`` (default 65,536) and ``ErrorPolls``
(default 4) are described under `Errors`_.
``flash_cpl_ready_o`` and ``bg_rsp_ready_o`` are high in every cycle after the
first one following reset, so GC never holds up the flash command unit's
completions or the front end's background responses.

Victim life cycle
-----------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - What happens
   * - idle
     - with checkpoints off erases a released PB first (see `Set-aside
       victims`_), otherwise waits for ``gc_needed_i`` with ``ENABLE`` set
   * - victim request
     - ``victim_req_valid_o`` until taken, then waits for the answer. With no
       victim listed, or none that fits (:doc:`blocks`), GC waits 256 cycles
       and asks again. While its set-aside list is full GC asks for no
       victim and waits the same 256 cycles. A victim whose ``curpgs`` is
       already 0 goes straight to the fence.
   * - scan
     - OOB reads, lookups and relocations, until every unit has been read,
       every lookup answered and every relocation taken by the packer. The
       scan ends with a ``close_o`` pulse, so that its last relocations are
       programmed whatever the batch timeout.
   * - poll
     - ``curpgs`` of the victim is read after each poll backoff (see
       `Polls`_). At 0 the relocations are resolved and the fence is taken.
   * - fence
     - waits until every tag of the snapshot has been released
   * - scrub fence
     - ``fence_req_o`` until ``fence_ack_i``, then a ``close_o`` pulse, then
       waits for ``scrub_pending_i`` low
   * - erase
     - with checkpoints off, ``FlashErase`` of ``{pbn, 10'd0}``, then its
       completion, which drops ``fence_req_o``. Waits while ``hold_i`` is
       high. With checkpoints on the victim is not erased here.
   * - block table
     - ``BlkAside`` for a victim set aside, ``BlkErased`` on ``FlashOk``,
       ``BlkBad`` on ``FlashEraseFail`` or for a retired victim, ``BlkClose``
       for a parked one, raised only while ``hold_i`` is low. Then idle, and
       the next victim follows at once while ``gc_needed_i`` is high.

``gc_needed_i`` and ``ENABLE`` are looked at only in the idle state, so a
victim that has been started is always finished.

Scan
~~~~

The reads go out in unit order from unit 0, one per cycle, each on a free
local tag of 64. Every programmed unit holds one to eight LUs, and the block
table's ``maxpgs`` counts the LUs programmed into the victim, so we keep count
of the LUs still to be found: ``maxpgs`` at the start, less the ``count`` of
each record read with ``FlashOk``. A further unit is read only while that
count is above eight times the reads in flight, and the scan ends once it is 0
with no read in flight, or after unit 1,023. No unit behind the last program
is read. For example, a victim that recovery closed after 300 units of four
LUs has ``maxpgs`` 1,200. Up to 64 reads are in flight until 128 units are
left, fewer after that, and unit 299 is the last one read.
Recovery keeps ``maxpgs`` equal to the LUs on flash (:doc:`recovery`,
"Replay"). If it were ever too small, the LUs behind the end of the scan would
hold ``curpgs`` up and the victim would be scanned again, not erased. A read keeps its tag until its record has been passed on, and
the tag also names the record's row in a 64 x 428-bit buffer (seven
``fakeregfile_64x64`` macros). When a completion arrives, its record is
registered, the LU sizes are worked out (the next slot's offset minus the
slot's own, and ``end_offset`` minus the offset for the last LU, so an
uncompressed LU comes out as 4,096) and the row is written. ``FlashErased``
means that the unit's program was cut by a reset, and its tag is freed at once.

Rows are read out one at a time and offered to the lookup stage, which walks
the record's LUs and sends one background lookup per LU and cycle. Each of the
eight ids keeps the LU's LPN, size, unit and slot while its lookup is out. An
answer is registered, and in the next cycle it is a match if its status is
``RspOk`` and its PUA and slot are exactly the unit and slot of the victim the
LU was read from. A match is queued for the packer with ``src_pua`` and
``src_slot`` set to that location. Anything else is stale and dropped:
``RspUnmapped``, another PB, or another unit or slot of the victim, which is
what an older copy of a rewritten LPN looks like.

Lookups are sent only with a credit. The 16 credits cover lookups in flight and
relocations in the queue, so every answer finds room and the response port
never stalls. With a slow packer the credits, not the ids, limit the lookups.

Polls
~~~~~

The relocations of a scan take a while to commit in the update engine, so
``curpgs`` does not reach 0 at once. Instead of asking the block table every
cycle, GC waits a poll backoff of 256 cycles before each ``curpgs`` request.
The backoff starts when the scan ends, which is after the last OOB completion
has been taken, the last background answer has been taken and the packer has
taken the last relocation. It starts again with every answer that is not 0.

Seen from the ports, ``pgs_req_valid_o`` therefore rises no earlier than 256
cycles after the last of those scan events, and no earlier than 256 cycles
after the previous ``pgs_rsp_valid_i``, so successive requests are at least
256 cycles apart. For example, when the last relocation of a scan is taken in
cycle 5,000, the first request comes in cycle 5,256 at the earliest, and when
it is answered with 12 in cycle 5,270, the next request comes in cycle 5,526
at the earliest. A rescan after ``StallPolls`` polls starts the rule over with
its own scan events.

Erase fence
-----------

A host lookup granted before a relocation applied may still read flash at the
victim afterwards. The front end raises bit t of ``fence_tags_i`` while host
tag t holds a granted lookup that has not been released, and GC takes a
snapshot of it in the cycle the poll answers 0 (or the victim arrives with
``curpgs`` 0). A tag leaves the snapshot in the cycle ``rel_fire_i`` names it,
or in any cycle its fence bit is low. The front end keeps the bit low for at
least one cycle before a new lookup on that tag raises it again, and GC's clock
is enabled in that cycle, so a tag is never held for a lookup that was granted
after the snapshot. Such lookups read the new mapping and do not matter. Host
tags still waiting for their grant are not in ``fence_tags_i``, so they do not
hold the fence either.

Once the snapshot is empty, GC turns to the scrub engine, which may still be
copying LUs out of the victim. It raises ``fence_req_o`` with the victim's PBN
on ``fence_pbn_o`` and keeps both until the erase has completed. The scrub
engine then starts no lookup or OOB read, drops the LUs of that PB it has not
yet handed to the packer, and raises ``fence_ack_i`` once nothing of its own is
in flight. GC pulses ``close_o`` in the cycle after it sees the acknowledge,
so that the packer closes its scrub batch, and then waits for a cycle with
``scrub_pending_i`` low. The scrub engine hands no LU of the victim after its
acknowledge, so every scrub copy that could read the victim lies in the batch
the pulse closes or in the one ahead of it in the scrub bank. By then all of
them have been programmed or dropped and taken by the update engine, which
decides them before any group taken later, and the erase goes out. Scrub LUs
handed after the pulse start a new batch, which GC does not wait for, so a
batch timeout of 0 cannot hold the erase. No scrub program waits for a PB
(:doc:`packer`, "Scrub stream"), so the wait lasts at most two batches of
programs and their transfers. A dropped LU stays where it
was, and GC has already relocated it if it was live.

A tag that is never released, or an acknowledge that never comes, holds the
victim forever, which is correct but stops GC.

Races with host writes
----------------------

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Host write (or trim) of an LU of the victim
     - Outcome
   * - committed before GC's lookup
     - the lookup gives the new location (or ``RspUnmapped``), so the LU is
       stale and not relocated. The host's commit has already taken the
       victim location off ``curpgs``.
   * - committed after the lookup, before the relocation's group commits
     - the relocation no longer resolves to its source, so the update engine
       drops it and counts the new copy invalid
   * - committed after the relocation applied
     - an ordinary overwrite of GC's copy. The victim is not involved.
   * - a host lookup granted before the relocation applied
     - it may read the victim, so its tag is in the fence snapshot and the
       erase waits for its release
   * - an LPN with two copies in the victim
     - only the copy the directory points at matches, so it is relocated once

Background lookups never wait for write markers, so GC is not blocked by a host
batch that waits for free space.

Exclusive locks
~~~~~~~~~~~~~~~

GC has at most eight background lookups in flight, on ids 0 to 7. A GC lookup
that reaches an LB with an exclusive request waiting is parked by the front
end, so the only GC lookups an exclusive request can wait for are those that
held the LB's shared lock when it arrived, eight at most. By the front end's
rule the grant then comes at most 16 cycles after the unlock of the last of
these (or of the last host reader, if that is later). GC holds no exclusive
lock and never waits for its own lookups while holding one, so it cannot
deadlock with the update engine.

Set-aside victims
-----------------

Recovery loads the newest committed checkpoint and replays what was
programmed since. Near a full heap a replayed relocation group can be dropped
(:doc:`interface`, "Power loss"), and its LPN then keeps the mapping of the
image, which may name a unit of the victim. So a victim must keep its data
until a checkpoint whose image maps nothing to it has committed. Any
checkpoint whose quiet point comes after the victim's ``curpgs`` reached 0
does, because the relocations had committed by then and the image is copied
after the quiet point. The same holds for a victim opened after the newest
checkpoint, or holding units that were uncommitted at it (DR5, DR6): its
units stay on flash for the replay until such a checkpoint commits, and no
later record needs them. We therefore set every victim aside and have it
erased after the next commit.

With ``CKPT_ON`` 1, a victim that has passed both fences is not erased. GC
sends ``BlkAside``, which makes the PB an aside PB in the block table (off the
pool and every list, :doc:`blocks`), and when the block table takes the
operation GC enters the PBN in its set-aside list of ``AsideDepth`` entries
(default 32, in ``thb_gc_aside``). The entry also records whether the victim
was below its floor when GC took it (see below). Like every block-table
operation, ``BlkAside`` is raised only while ``hold_i`` is low, so no PB joins
the list between a checkpoint's quiet point and its end.

A checkpoint's end releases entries:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - End
     - Released
   * - commit (``ckpt_commit_i``)
     - every entry held in the cycle before. One entered in the commit cycle
       itself waits.
   * - failure (``ckpt_fail_i``)
     - the entries of victims that were below their floor when GC took them
   * - skip
     - nothing

The checkpoint unit erases the released PBs in the release that follows the
end, after the PBs of the image it lets go, and sends ``BlkErased`` or
``BlkBad`` for each (:doc:`checkpoint`, "Commit and release"). GC offers the
lowest released entry on ``released_valid_o`` and ``released_pbn_o``, both
from flops, and drops that entry when ``released_take_i`` pulses. The take
comes from a flop too, a cycle after the release saw the offer, so the offer
stays on its entry until the take even if a lower entry is released in the
meantime, and it is low in the cycle after the take. The offer shows a commit
or failure two cycles after ``ckpt_done_i``, and ``CKPT_ON`` is registered
before it reaches the offer or GC's own release. While an offer is up or being
taken GC does not erase that PB itself, even if ``CKPT_ON`` has just fallen.
So a released PB returns to the pool right after the checkpoint, whatever GC
is doing, and a GC victim that waits for a PB is not held up by it.
``gc_victim_done`` is raised by the checkpoint unit in the cycle after each
such ``BlkErased`` is taken, so ``GC_VICTIMS`` counts a victim when it is
erased.

The release on a failure is a fallback for a pool that gets no PB back any
other way, for example when image programs fail at the last PBs or the record
log has no good anchor left. A victim below its floor holds no unit that the
newest record replays, so erasing it breaks no DR5 or DR6 rule. It can only
bring back the dropped-group case this section closes, and only while
checkpoints fail, which ``CKPT_FAIL`` tells software. GC compares the
victim's serial with ``erase_floor_i`` in the cycle after it takes the
victim, as the erase bar did before: bits 63:62 name the stream, bits 61:0 are
compared, and a serial of the checkpoint stream has no floor.

GC asks for a checkpoint when the pool needs the set-aside PBs back. It pulses
``ckpt_req_o`` while it holds entries that are not released and one of these
holds:

* ``AsideBatch`` of them wait (default 16);
* the list is full;
* ``host_stall_i`` is high and GC's last victim request found no victim, or
  none that fits;
* ``pool_dry_i`` is high: the pool has no PB that a stream may take.

With checkpoints on GC returns no PB to the pool itself, so a dry pool grows
only through a checkpoint's release. The request then comes whatever GC is
doing, also in the middle of a victim whose relocations wait for a PB. An
image release lowers ``avail`` until the old image is erased, and the block
table does not call the pool dry while it runs, to avoid a second checkpoint
right after each commit at the reserve.

After a request GC asks no more until ``ckpt_done_i`` has pulsed, so a failed
checkpoint is asked for again once it has ended, and the retry delay of
:doc:`checkpoint` paces the retries. GC never asks while ``hold_i`` is high,
and the checkpoint unit never skips GC's request, so the checkpoint GC asks
for reaches its quiet point after every entry GC held when it asked. A
checkpoint that commits for any other reason (the timer, ``CMD.CHECKPOINT``)
releases the list too. While the list is full GC takes no new victim.

For example, with checkpoints on and victims of ``curpgs`` 300 in a row, GC
sets each aside once its relocations have committed. At the 16th it asks for
a checkpoint and goes on with the 17th while the checkpoint runs. The 17th
finishes its scan, but its ``BlkAside`` waits for the hold to fall. The
commit releases the first 16, whose entries came before the quiet point, and
the checkpoint's release erases them while GC scans the 18th. The 17th waits
for the next batch.

``aside_o`` tells the block table that GC holds set-aside PBs, which keeps
the drive from being declared full while they can still come back
(:doc:`blocks`, "Drive full"). A failed checkpoint is retried and will
return them, so ``aside_o`` stays high through failures. A fault that fails
``FailLimit`` checkpoints in a row (default 8) is taken as lasting, for
example a DRAM that fails every flush or a record log with no anchor left.
``aside_o`` then falls until the next commit, and the drive-full rule applies
as if GC held none. Eight failures in a row wait out about ``2^18`` steps of
retry delay, 0.26 s at a ``TS_PRESCALE`` of 532.

With ``CKPT_ON`` 0 GC erases every victim at once, as recovery has no image
to be stale against, and a drive with checkpoints off cannot be recovered
(:doc:`write_path`). When ``ckpt_on`` falls, every entry is released and GC
erases them itself from the idle state, ahead of any new victim, without the
fences, which they passed before they were set aside. An outstanding request
is forgotten. When it rises, the next victim is set aside. ``clear_i`` (format
or recovery running) empties the list and forgets the request, because those
PBNs mean nothing to the table that format or recovery builds.

The list is lost at reset. The image of the newest record shows every PB that
was set aside before its quiet point as an aside PB, and the block table's
rebuild lists it on list 0, so GC takes it again with ``curpgs`` 0 once the
block is enabled, sets it aside again, and a later checkpoint releases it. A
PB set aside after that quiet point shows its older state, and the replay's
invalidations bring its ``curpgs`` back to 0 unless a group is dropped, in
which case its data is still on flash for the LPNs that kept it.

The checkpoint itself needs a quiet point. While ``hold_i`` is high GC issues
no erase and raises no block-table operation, but it finishes an erase or an
operation already on its port. Reads, lookups and relocations carry on.
``quiet_o`` rises in the cycle after one with no erase in flight and nothing
waiting on the block-table port. A PB whose erase has completed but whose
``BlkErased`` has not been sent is quiet, so the checkpoint's image shows it
as a victim or an aside PB. After recovery it is listed again, chosen again
with ``curpgs`` 0 and erased a second time, which costs an erase and nothing
else.

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - From
     - To
   * - victim answer in cycle n
     - first ``flash_cmd_valid_o`` in cycle n + 3
   * - OOB completion taken in cycle n
     - first lookup of its record on ``bg_req_valid_o`` in n + 5 at the
       earliest
   * - background answer taken in cycle n
     - ``gc_lu_valid_o`` in n + 2
   * - poll answer of 0, empty snapshot, acknowledge already high,
       ``scrub_pending_i`` low, in cycle n
     - ``FlashErase`` on ``flash_cmd_valid_o`` in n + 6
   * - erase completion taken in cycle n
     - ``blk_op_valid_o`` in n + 2

Up to 64 OOB reads and eight lookups are in flight. A record is read out of
the buffer while the previous one is being looked up, so records of two or more
LUs follow each other without a gap. In an always-ready environment with OOB
reads of 30 to 60 cycles and lookups of 10 to 20 cycles, GC relocated 460 LUs
per 1,000 cycles, with 6.8 of the 8 ids busy on average (``perf``). With reads
of 2,000 to 4,000 cycles, all 64 tags were in flight (``slow_flash``). The
lookups set the rate, which comes to about 8 / (lookup latency + 3) LUs per
cycle.

Completions, background answers and the record buffer's output are
registered before any decision is taken on them, and the record handover
does not depend on ``bg_req_ready_i``. The longest remaining paths run from
the ports' readies to the clock gate's enable and from the completion register
through the size subtractors into the buffer.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Synthesis, ASAP7 slow corner, 1,876 ps (``make synth-gc``)
     - Result
   * - cells, of them registers
     - 21,756, 5,404
   * - macros
     - 7 ``fakeregfile_64x64``
   * - worst slack, netlist timing (ideal clocks, before repair)
     - -27 ps, from ``pgs_rsp_curpgs_i`` into ``last_curpgs_q``
   * - worst slack, with the estimate of wires and clock tree
     - +8 ps, from ``bg_req_ready_i`` into the lookup's ``cur_left_q``

Synthesis recovers area from spare time, so the small slack is not a sign of a
long path: built for speed, the same logic had about 510 ps to spare.

Clock gate
----------

The engine runs behind its own clock gate. The enable is high in a cycle in
which a read, an erase, a lookup, a relocation or a block-table operation can
move, a completion or answer arrives, the scan ends, a poll or victim retry is
due, a fence tag may leave the snapshot or any release arrives in the fence,
``fence_ack_i`` or a low ``scrub_pending_i`` arrives in the state that waits
for it, ``hold_i`` falls with an operation to raise, a checkpoint request is
due, or an event or ``ckpt_req_o`` is to be cleared, and in the first cycle
after reset. A checkpoint's end, a take of a released PB and a checkpoint
request that is due open the gate in every state, so an end that comes while
GC waits on a fence or a poll is not missed.
The clock therefore stays off while GC waits for the scrub engine or for a
checkpoint to release its PBs. The 256-cycle backoff is counted by a 9-bit timer on the free-running
clock, so GC's clock stays off between polls and retries.
With no victim listed and ``gc_needed_i`` high, the enable was high on 1.5% of
cycles (``not_found``); with ``gc_needed_i`` low it stays low.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Outcome
   * - ``FlashErased`` on an OOB read
     - the unit is skipped
   * - ``FlashUncorrectable`` on an OOB read (or any status but ``FlashOk``
       and ``FlashErased``)
     - ``mem_err`` and ``read_uncorrectable`` pulse, no further reads are sent
       and records not yet looked up are dropped. Once the reads and lookups
       in flight are done, GC retires the victim with ``BlkBad`` (raised only
       while ``hold_i`` is low) and does not erase it. The scan of the next
       victim starts from unit 0 as usual, and one whose ``curpgs`` is 0 is
       erased without a read.
   * - background answer other than ``RspOk`` or ``RspUnmapped``
     - the LU is skipped and the scan goes on (see `Failed lookups`_). The
       front end and lookup engine count the error themselves, so GC raises
       no event.
   * - ``FlashEraseFail``
     - ``BlkBad`` for the victim; the block table raises ``bad_block``
   * - ``hold_i`` high when a victim is retired
     - ``BlkBad`` waits for ``hold_i`` to fall, as after an erase
   * - ``lost_i`` high
     - no new victim, and a victim in hand is held before its erase or
       ``BlkAside``, with both fences up, until ``lost_i`` falls
   * - ``curpgs`` unchanged for ``StallPolls`` polls
     - GC scans the victim again. This covers relocation groups that failed
       in the update engine and left their LUs in the victim. The default is
       about 31 ms, far longer than a QLC program, so a scan is not repeated
       while the last GC batch is still being programmed.
   * - OOB ``count`` 0, or above 8
     - no LUs, or taken as 8

Once the block table has lost its counts, a ``curpgs`` of 0 no longer shows
that a victim is empty, because a dropped ``BlkProgrammed`` or
``BlkCommitted`` of a relocation can leave it low. So GC still scans, polls
and relocates, but holds the victim in the scrub fence's last step and takes
no new one. Only a format or a recovery clears ``lost_i``, and both start
from a table that GC's next victim can trust. Released set-aside PBs are
still erased, because they were set aside before the counts were lost.
A victim held this way keeps ``busy_o`` high, so ``STATUS.GC_BUSY`` stays 1
and a format or recovery without a reset is refused. Software must reset the
block first.

A victim with an uncorrectable unit keeps LUs that nothing else holds, so it
must not be erased. We retire it as bad, which counts it in ``BAD_BLOCKS`` and
raises ``FLASH_ERR``, so software sees the lost PB. LUs relocated before the
error have moved, and the rest stay readable in place. A PB whose OOB record
cannot be read cannot be told apart from one that is wearing out, and leaving
it as a victim would hide it until the next format.

Failed lookups
~~~~~~~~~~~~~~

A failed lookup is a DRAM fault, not a flash one, and GC cannot tell whether
its LU is live. GC skips the LU, relocates the rest and polls as usual. At a
``curpgs`` of 0 the skipped LUs were dead, and the victim goes through the
fences and is erased. Otherwise the scan is judged by a short stall rule of
its own, which counts only polls answered while ``drained_i`` is high, so that
every relocation of the scan has been programmed and handed to the update
engine. Once ``ErrorPolls`` such answers in a row (default 4) have repeated
the nonzero ``curpgs`` of the answer before them, GC scans the victim once
more, which sends those lookups again. If that second scan also has a failed lookup
and ``curpgs`` again stops moving the same way, GC parks the victim with
``BlkClose`` (raised only while ``hold_i`` is low) and goes idle. The block
table lists a parked victim on list 1,023, where no victim request finds it,
and the next count operation on it (the commit of a relocation still in
flight, or a host write of one of its LUs) moves it to the list its counts
give, so GC takes it again later. A parked PB is never erased while it may
hold a live LU that cannot be looked up, and it is not lost: it is listed,
counted in the block table's image and erased once its LUs are dead or can be
looked up. Parking raises no event.

Because the second scan starts only after the first one's relocations have
left the packer, it relocates only LUs that still resolve to the victim, which
the victim's ``curpgs`` already counted when it was handed out.

A reset abandons the victim in hand along with the block table's state, which
is also lost. Reads and lookups in flight are forgotten on both sides.

Assertions
----------

Each module checks its handshakes and known values, and these invariants:

* no local tag is sent while it is outstanding, and every completion names an
  outstanding tag (a shadow bitmap kept apart from the free list);
* background requests and answers use ids 0 to 7 only, and an answer names a
  busy id;
* a victim's erase goes out only with checkpoints off, after ``curpgs`` was
  0, with an empty snapshot, for a victim that was not retired, inside the
  scrub fence, and exactly once per victim, and a parked victim is not
  erased;
* ``BlkAside`` goes out only with checkpoints on, for a victim that would
  otherwise have been erased;
* an entry joins the list only when the block table takes its ``BlkAside``,
  never into a full list, and only a released entry is offered or dropped;
* no erase starts and no block-table operation rises while ``hold_i`` is high;
* ``close_o`` only at the end of a scan or inside the fence, ``fence_pbn_o``
  steady while the fence is up, and ``ckpt_req_o`` one cycle long;
* the credits equal the lookups in flight plus the queued relocations, and
  the queue always has room for an answer;
* the scan ends with nothing left for the packer or the front end.

Testbench
---------

``make test-gc`` runs ``dv/gc`` (tests listed in ``dv/gc/tests.list``). The
bench drives ``thb_gc`` with C++ models of the block table, the flash (random
latency, completions out of order, erased and uncorrectable units, erase
failures), the front end (answers from a directory that host writes and trims
change while GC runs), the fence tags (held for random times, released as the
front end does) and the packer with the update engine, which applies a
relocation only where the LU still resolves to its source. It checks that
every LU that resolved to the victim at its lookup is relocated exactly once
with the right source and size, that the scan reads every unit up to the
victim's last program and none after it, that stale LUs are not relocated, that the
erase comes only after ``curpgs`` reached 0 and every tag held at that moment
was released, that every ``curpgs`` request keeps the poll backoff, that a
victim with a failed read is never erased, that a victim with a failed lookup
is erased only once every LU that resolved to it was relocated and is
otherwise parked after two such scans, and that the block-table operation
matches the erase status. A checkpoint model answers ``ckpt_req_o``
after a delay, raises ``hold_i`` until ``quiet_o`` has been seen, and ends the
checkpoint with ``ckpt_done_i``, together with ``ckpt_commit_i`` unless the
test makes it fail, and then takes the released PBs as the checkpoint unit's
release does. It also starts checkpoints of its own at random. A scrub
model acknowledges the fence after a random delay and keeps
``scrub_pending_i`` high for a random time after ``close_o``. With checkpoints
on, the bench checks that every victim that would have been erased is set
aside instead and never erased by GC, that a PB is offered for release only
after an end that released it (any commit, or a failure for a victim below
its floor), held until its take one cycle later and dropped after it, and is
taken exactly once, that no PB is set aside after a quiet
point, that GC asks for a checkpoint only while it holds entries that are not
released and a batch waits, the list is full, the host waits or the pool is
dry, never in hold and never twice before an end, that ``aside_o`` follows
the list and falls only after eight failures in a row, and that no erase or
block-table operation starts in hold. It also checks that ``quiet_o``
is never high with an erase in flight or an operation on the port or without
``hold_i`` in the cycle before, and that the fence is raised once per victim
after the host tags were released, closed once after the acknowledge, and
dropped only after the erase completed or the ``BlkAside`` was taken. At the
end the event counts must equal the relocations, the uncorrectable reads and
the erased PBs the bench saw. The bench builds with ``StallPolls`` 64.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Case
   * - ``basic``
     - one victim, ports always ready
   * - ``random``
     - three victims, backpressure on every port, host races, held tags
   * - ``races``
     - host writes and trims at a high rate, slow relocation commits
   * - ``fence``
     - tags held for up to 20,000 cycles
   * - ``empty``
     - a victim with ``curpgs`` 0 is erased without a read
   * - ``uncorrectable``
     - a victim with uncorrectable units is retired with ``BlkBad`` and not
       erased, the next one erased
   * - ``erase_fail``
     - ``BlkBad`` after a failed erase
   * - ``lookup_err``
     - a failed lookup (at random, and always on the 2,000th answer): the LU
       is skipped, a victim whose ``curpgs`` reaches 0 is erased, and one
       whose failed LUs are live is scanned a second time and parked with
       ``BlkClose``
   * - ``lookup_err_once``
     - a failed lookup of a live LU that succeeds when repeated: the second
       scan relocates it and the victim is erased
   * - ``update_fail``
     - relocations lost in the update engine, the victim is scanned again
   * - ``not_found``
     - no victim listed: retries with the clock mostly off
   * - ``reset``
     - reset in the middle of a victim, the victim is taken again after it
   * - ``poll_backoff``
     - slow relocation commits and lost groups, so every victim is polled
       many times and scanned again
   * - ``perf``, ``slow_flash``
     - rate and parallelism with always-ready ports
   * - ``disabled``
     - ``ENABLE`` low and ``gc_needed_i`` low keep GC idle
   * - ``aside``
     - checkpoints on, 40 victims: each is set aside, GC asks at every 16th,
       goes on meanwhile, and erases each batch after its commit
   * - ``aside_fail``
     - checkpoints on, checkpoints that fail: victims at or above their
       floors are not released, GC asks again after each end, ``aside_o``
       stays high until eight failures in a row and falls then, victims below
       their floors are released by a failure, and a commit releases the
       rest
   * - ``aside_stall``
     - checkpoints on, ``host_stall_i`` high: GC asks with one PB set aside
   * - ``aside_dry``
     - checkpoints on, no host waiting: no request for three set-aside PBs
       until ``pool_dry_i`` rises, then one, and one more for the next victim
   * - ``aside_full``
     - checkpoints on, no checkpoint ends for a long time: GC fills its list
       of 32, asks for no further victim, and erases all 32 after the commit
   * - ``aside_off``
     - ``ckpt_on`` falls with PBs on the list: GC erases them itself without
       the fences, and later victims without setting them aside
   * - ``hold``
     - over 100 checkpoints that GC did not ask for, at random points of
       five victims, with slow erases and checkpoints on
   * - ``scrub_fence``
     - acknowledges after up to 3,000 cycles, ``scrub_pending_i`` high for
       200 to 6,000 cycles after the close and at random otherwise
   * - ``ckpt_random``
     - checkpoints on, random checkpoints that commit or fail, a slow fence
       and host races together
   * - ``short_victim``
     - four victims programmed up to a random unit, as recovery leaves the
       PBs that were open, with erased units before the last program. The
       scan must read every unit up to the last program and none after it
