Front end
=========

The front end (``thb_fe``) owns the 64 host tags and the lock table. It takes
translation requests, releases and compressed sizes from the host side, checks
each request, orders it against the other work on its LB and hands lookups to
the lookup engine. For writes it places write markers, feeds LUs to the write
packer and answers each write when the update engine commits it. All responses
leave through one port, one per cycle.

Inside, we have five parts:

* an input stage with a skid buffer on every input channel; those of the
  request, release and size channels are always clocked;
* the tag table, which checks every request, release and size against the tag
  state and holds each tag's LPN, size and same-LPN order;
* the lock table, one entry per active LB, which runs one lock operation per
  cycle through a two-stage pipeline (arbitrate and search, then execute);
* the lookup issue stage, which sends granted lookups to the lookup engine;
* the response merge, which picks among lookup, error and write responses and
  forwards background responses.

Everything but the host-channel skid buffers and a few registers runs on a
gated clock (see `Power`_).

Ports
-----

All ports are synchronous to ``clk_i``. Every valid/ready channel follows the
rules in :doc:`interface`: valid and payload hold until the transfer, and
nothing is accepted while ``rst_ni`` is low.

.. list-table::
   :header-rows: 1
   :widths: 26 7 20 47

   * - Port
     - Dir
     - Type
     - Description
   * - ``cfg_i``
     - in
     - ``thb_cfg_t``
     - ``enable`` puts the host channels online, ``lb_count`` bounds the LBN
   * - ``xlt_req_valid_i``, ``xlt_req_ready_o``, ``xlt_req_i``
     - in
     - ``thb_xlt_req_t``
     - host requests (op, tag, LPN)
   * - ``xlt_rsp_valid_o``, ``xlt_rsp_ready_i``, ``xlt_rsp_o``
     - out
     - ``thb_xlt_rsp_t``
     - host responses (tag, status, slot, PUA)
   * - ``rel_valid_i``, ``rel_ready_o``, ``rel_tag_i``
     - in
     - 6 bits
     - tag releases
   * - ``csz_valid_i``, ``csz_ready_o``, ``csz_i``
     - in
     - ``thb_comp_size_t``
     - compressed size of a write (tag, size)
   * - ``lookup_req_valid_o``, ``lookup_req_ready_i``, ``lookup_req_o``
     - out
     - ``thb_lookup_req_t``
     - granted lookups to the lookup engine (class, id, LPN)
   * - ``lookup_rsp_valid_i``, ``lookup_rsp_ready_o``, ``lookup_rsp_i``
     - in
     - ``thb_lookup_rsp_t``
     - lookup results (class, id, status, slot, PUA)
   * - ``unlock_valid_i``, ``unlock_ready_o``, ``unlock_i``
     - in
     - ``thb_unlock_t``
     - release of a lookup's shared lock (class, id)
   * - ``bg_req_valid_i``, ``bg_req_ready_o``, ``bg_req_i``
     - in
     - ``thb_bg_req_t``
     - background lookups from GC and scrub (id, LPN)
   * - ``bg_rsp_valid_o``, ``bg_rsp_ready_i``, ``bg_rsp_o``
     - out
     - ``thb_lookup_rsp_t``
     - background lookup results, as received from the lookup engine
   * - ``fence_tags_o``
     - out
     - 64 bits
     - host tags whose granted lookup is not yet released (see `Erase fence`_)
   * - ``host_lu_valid_o``, ``host_lu_ready_i``, ``host_lu_o``
     - out
     - ``thb_host_lu_t``
     - host LUs to the write packer (tag, LPN, size)
   * - ``flush_o``
     - out
     - 1 bit
     - level, asks the packer to close its host batch
   * - ``commit_valid_i``, ``commit_ready_o``, ``commit_i``
     - in
     - ``thb_commit_t``
     - one host LU committed or failed (tag, status, slot, PUA)
   * - ``excl_req_valid_i``, ``excl_req_ready_o``, ``excl_req_lbn_i``
     - in
     - 30 bits
     - exclusive lock request from the update engine
   * - ``excl_gnt_o``
     - out
     - 1 bit
     - one-cycle pulse per exclusive grant
   * - ``excl_rel_valid_i``, ``excl_rel_lbn_i``
     - in
     - 30 bits
     - exclusive lock release, no ready (always taken)
   * - ``events_o``
     - out
     - ``thb_event_t``
     - one-cycle event pulses (see `Events`_)
   * - ``clk_en_o``
     - out
     - 1 bit
     - the unit's clock enable, one cycle late, for the activity counter

Tag life cycle
--------------

A tag is in use from the request that takes it until its release. The tag
table keeps one state per tag:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Meaning
   * - free
     - not in use
   * - lookup queued
     - accepted lookup, waiting for its shared lock
   * - lookup granted
     - holds its shared lock, sent or about to be sent to the lookup engine
   * - lookup unlocked
     - the lookup engine has given the lock back, result not yet forwarded
   * - write waiting for size
     - write with its marker placed, size not arrived
   * - write ready
     - size arrived, waiting to go to the packer (or held by an earlier write
       to the same LPN)
   * - write packed
     - LU handed to the packer, waiting for its commit
   * - response pending
     - response made and queued towards ``xlt_rsp``
   * - done
     - response sent, waiting for the release

A lookup goes free, queued, granted, unlocked, response pending, done, free. A
write goes free, waiting for size, ready, packed, response pending, done,
free. A request refused for its LBN goes straight from free to response
pending, and its tag stays in use until it is released like any other.

The response is sent when it is transferred on ``xlt_rsp``; backpressure there
keeps the tag in response pending. A release is valid only in the done state,
so a release accepted in the same cycle as the response transfer, or later, is
valid, and one accepted earlier is dropped. A valid release frees the tag.

The three host channels are checked in the cycle after their transfer, against
the tag state left by all earlier cycles. So transfers accepted in one cycle do
not see each other. A request and a release of the same tag in one cycle give
``RspErrTag`` for the request (the release still frees the tag if it was done).
A write and its own size in one cycle drop the size as unexpected.

Lookups and the lock table
--------------------------

Each LB with any lock activity has one lock-table entry. It holds the LBN, a
FIFO of waiting host lookups and write markers, a count of active readers (host
and background lookups holding a shared lock), a count of parked background
lookups and an exclusive-held flag. One exclusive request may be waiting in the
whole table, and it remembers its entry. An entry is freed as soon as all of
these are empty. There are 82 entries (64 tags, 16 background ids and 2
exclusive locks), so the table never fills.

The FIFO is a linked list through the tags, so a marker can leave from any
position. Granted lookups leave it at the head.

The lock table (``thb_fe_lock_table``) takes its sizes as parameters:
``HostIds`` (64 host tags), ``BgIds`` (16 background ids) and ``KeyW`` (30 LBN
bits compared). The front end builds it with these values only. The formal
proofs use smaller ones.

The rules, exactly as built:

#. A host lookup arriving at an entry whose FIFO is empty, with no exclusive
   held or waiting on it, is granted at once. Otherwise it is appended to the
   FIFO. If the entry had an exclusive held or waiting at that time, the lookup
   is marked as blocked by the exclusive.
#. A waiting host lookup is granted when it is at the head of its FIFO and is
   not blocked by an exclusive. A granted lookup becomes an active reader.
#. A write marker is appended to the FIFO of its LB when the write is accepted.
   It leaves the FIFO when the write's commit arrives, wherever it stands. A
   marker is never granted and blocks only what is behind it.
#. An exclusive request is granted when the entry has no active reader and no
   exclusive held, whatever the FIFO holds. Otherwise it waits. When it is
   granted, every lookup waiting in that FIFO is marked as blocked by the
   exclusive.
#. An exclusive release clears the flag. If the waiting exclusive is on the same
   LB, it is granted in the same operation (handover) and nothing else changes.
   Otherwise the blocked marks of the entry's waiting lookups are cleared and
   its parked background lookups are woken.
#. A background lookup is granted when no exclusive is held or waiting on its
   LB, whether or not markers are there. Otherwise it is parked and tried again
   after the exclusive release. A parked lookup woken by the release is granted
   unless an exclusive is held on its LB again by then.
#. An unlock makes one reader inactive. When the last reader goes and the
   waiting exclusive is on that entry, it is granted.

So a host lookup that arrived before an exclusive request is not blocked by it
while the request waits, but cannot be granted while it is held. A lookup that
arrived after it, host or background, waits until it has been granted and
released. Background lookups never wait for markers, and an exclusive request
waits only for readers, so they never wait for a marker through it either.

Once an exclusive request waits on an LB, the only lookups that can still take
the LB's shared lock ahead of it are the readers of that moment and the host
lookups already in its FIFO, so no stream of lookups can hold it off. Its
``excl_gnt_o`` pulse comes at most 16 cycles after the latest of these events:

* its transfer on ``excl_req``, or, if later, the first cycle in which no other
  exclusive request waits and fewer than two are held;
* the last unlock of a lookup on its LB;
* the release of an earlier exclusive on its LB.

A unit that waits for or holds the exclusive lock of an LB must not wait for
the result of its own background lookup to that LB, because the lookup stays
parked until the release.

A granted lookup (host or background) is queued for the lookup engine and sent
as ``lookup_req`` with class ``LookupHost`` and id = tag, or class
``LookupBg`` and the background id. Granted lookups are sent in round-robin
order over their ids, not in grant order.

At most two exclusive locks may be held or waiting at once, and at most one
waiting. A request beyond that limit stays in the input skid buffer of
``excl_req``, and ``excl_req_ready_o`` drops once that is full. Exclusive
requests are granted in the order they were accepted, one ``excl_gnt_o`` pulse
each. ``excl_rel_valid_i`` must only name an LB whose exclusive is held.

The lookup engine must send a lookup's unlock before or with its response. A
response waits in the input skid buffer of ``lookup_rsp`` until the unlock for
its tag (or background id) has been executed, and while it waits,
``lookup_rsp_ready_o`` drops once the skid buffer is full.

Example. Tags 1 (lookup), 2 (write, LPN X), 3 (lookup) and 4 (write, LPN X)
arrive for one idle LB in that order. Tag 1 is granted at once. The FIFO then
holds M2, L3, M4. L3 waits for M2's commit. When the update engine asks for the
exclusive, it waits for tag 1's unlock, is granted, and L3 is marked blocked.
The commit of tag 2 removes M2, so L3 is at the head. At the exclusive release
L3 is unblocked and granted. Tag 4's LU was held back from the packer until tag
2 committed (see `Writes`_). M4 is behind L3, so it does not delay it.

Writes
------

An accepted write places its marker and waits for its size. A size for a tag
that is not waiting for one is dropped with ``bad_size``. Once the size is in,
the LU is sent on ``host_lu`` when all of these hold:

* its marker is in the lock table (this matters only when the queue in front of
  the lock table is backed up);
* no earlier write to the same LPN is still uncommitted (neither committed nor
  failed), so the packer never gets one LPN twice before its commit;
* no earlier lookup to the same LPN is still waiting for its lock.

The last rule keeps a lookup from seeing a write that arrived after it. Without
it, a lookup waiting behind the marker of an earlier write could be passed by a
later write to its own LPN whose batch commits first. Writes that are ready are
sent in round-robin order over tags.

The commit for a tag removes its marker and queues the write response with the
commit's status, slot and PUA. A commit must only name a tag whose LU has been
sent on ``host_lu``. Every write is carried out, so the front end never sends
``RspErrWrite``. The status stays defined in ``thb_pkg``.

``flush_o`` is high while a request waits for an LU that has been transferred
to the packer and not yet committed. That is a host lookup behind the LU's
marker, or a later write to the LU's LPN, which is held from the packer until
the commit. Without the flush, a batch that never times out could wait for
that LU for good, for example when every tag is taken by writes and one of
them rewrites an LPN of the open batch. A write held that way also keeps
``flush_o`` high from its own transfer to its commit. It was held out of a
batch it would have helped to fill, so no other LU may come to close the
batch it joins.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - request with a tag in use
     - answered ``RspErrTag``, nothing else changes; the tag's own request
       completes normally
   * - request and release of one tag in one cycle
     - the request gets ``RspErrTag``
   * - lookup after a write to the same LPN, or to the same LB
     - waits until the write commits (rule 2)
   * - lookup before a write to the same LB
     - not delayed by it
   * - lookup before a write to the same LPN
     - returns the old location, because the write is held from the packer
       until the lookup holds its lock
   * - two writes to one LPN
     - the second goes to the packer only after the first commits
   * - writes to different LPNs of one LB
     - go to the packer as their sizes arrive, in any order; markers leave at
       their own commits
   * - lookups to one LB with no marker or exclusive
     - all granted, answered in any order
   * - exclusive request and readers on one LB
     - the exclusive waits for the last unlock; lookups arriving after it wait
       for its release
   * - background lookup and markers
     - the background lookup is granted
   * - background lookup and a waiting or held exclusive
     - parked until the release
   * - different LBs
     - independent

Responses
---------

``xlt_rsp`` carries one response per cycle, chosen round-robin among three
sources: host lookup results, error responses made by the front end, and write
responses. Each source is served within three responses, so none starves. A
response is held in the output register while ``xlt_rsp_ready_i`` is low.
Background results go to ``bg_rsp`` through their own register.

Slot and PUA are forwarded as given for status ``RspOk`` and set to zero for
every other status.

Erase fence
-----------

GC must not erase a block while the host may still read flash at a location
it got from the old mapping. ``fence_tags_o`` gives GC those tags. Bit t is
high while host tag t holds a lookup that has been granted its lock and the
tag has not been released, which covers the lookup granted, lookup unlocked,
response pending and done states of a lookup. Writes, refused requests and
background lookups never set it.

The bit rises in the cycle after the grant, at least one cycle before the
lookup goes out on ``lookup_req``. It falls two cycles after the transfer of a
valid release, and it stays low for at least one cycle before a new lookup on
the same tag can set it again.

The GC erase fence snapshots ``fence_tags_o`` when the relocations of a victim
block have resolved, drops each tag from the snapshot in the first cycle its
bit is low, and erases the block once the snapshot is empty. Lookups granted
after the snapshot read the new mapping, so they are not waited for.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Outcome
   * - request with a tag in use
     - ``RspErrTag`` with that tag, tag state unchanged, ``fe_err_rsp``
   * - LBN (LPN bits 39:10) at or above ``cfg_i.lb_count``
     - ``RspErrRange``, tag in use until released, ``fe_err_rsp``
   * - write taken in the cycle after ``drive_full_i`` was high
     - ``RspErrFull``, tag in use until released, ``fe_err_rsp``
   * - release of a tag not in the done state
     - dropped, ``bad_release``
   * - size for a tag not waiting for its size
     - dropped, ``bad_size``

A tag error is checked first, then the range, then the drive-full state.
``drive_full_i`` passes through a flop before the check, so a write sees the
value of the cycle before its transfer, which is the value ``STATUS.DRIVE_FULL``
shows in that cycle.

Events
------

``events_o`` pulses for one cycle. Fields not listed stay 0.

.. list-table::
   :header-rows: 1
   :widths: 25 55 20

   * - Field
     - Event
     - Pulse
   * - ``lookup_done``
     - a response from the lookup engine to a host lookup was transferred on
       ``xlt_rsp``, whatever its status (a lookup request refused by the front
       end counts as ``fe_err_rsp`` only)
     - 1 cycle after the transfer
   * - ``fe_err_rsp``
     - a ``RspErrTag``, ``RspErrRange`` or ``RspErrFull`` response was
       transferred on
       ``xlt_rsp``
     - 1 cycle after the transfer
   * - ``bad_size``
     - a size was dropped
     - 2 cycles after the size transfer
   * - ``bad_release``
     - a release was dropped
     - 2 cycles after the release transfer

``excl_gnt_o`` also leaves from a register, one cycle after the grant is
decided.

Timing
------

Cycle counts below are for an idle unit with every ready high, counting from
the cycle of the input transfer as cycle 0. They were measured with the unit's
smoke test (the smallest delay seen over a random run).

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - From, to
     - Cycles
   * - lookup request on an idle LB, to ``lookup_req_valid_o``
     - 5
   * - refused request, to ``xlt_rsp_valid_o``
     - 3
   * - ``lookup_rsp`` transfer, to ``xlt_rsp_valid_o``
     - 2
   * - ``unlock`` transfer, to ``xlt_rsp_valid_o`` of a response already
       transferred
     - 4
   * - ``excl_req`` transfer with no reader, to ``excl_gnt_o``
     - 3
   * - last ``unlock`` with an exclusive waiting, to ``excl_gnt_o``
     - 3
   * - ``commit`` transfer, to ``xlt_rsp_valid_o``
     - 3
   * - size transfer of a write with its marker placed, to ``host_lu_valid_o``
     - 3

``xlt_req_ready_o`` is low in the cycle after one with ``cfg_i.enable`` low,
and also for a few cycles when the queues behind the tag check are near full.
The lock table does one operation per cycle. A lookup takes two (its arrival
and its unlock), or three when it has to wait, so the table allows about one
lookup every two to three cycles, well above the lookup engine's one per eight. Lock operations are
chosen round-robin among unlocks, commits, exclusive requests, new requests,
background requests and grants of waiting lookups. An exclusive release always
goes first, because it has no ready.

Power
-----

The skid buffers of the host channels and the ready, enable, event and LB
count registers run on ``clk_i``, and so does the flop of ``clk_en_o``. The
rest runs on a clock from ``thb_clock_gate``. Its enable, which ``clk_en_o``
repeats one cycle late so that no port drives it straight, is high in a cycle
when a valid is high on an engine-side input (lookup, unlock, background,
commit and exclusive channels), an input skid buffer holds a transfer, a queue
or the lock pipeline holds an operation, a waiting lookup can be granted, a lookup or LU waits to be sent, or
a response waits in an output register. It is also high while ``rst_ni`` is low
and at the first edge after it, so that the assertions on the gated clock see
the reset. Lookups waiting behind markers, tags waiting for a
release and LUs in the packer hold their state with the clock off.

Reset
-----

While ``rst_ni`` is low every ready and valid output is low and nothing is
taken, and ``clk_en_o`` is low. The first transfer can happen at the second
rising edge of ``clk_i`` after ``rst_ni`` rises, on the host channels only if
``cfg_i.enable`` was high in the first cycle. After reset every tag is free
and the lock table is empty. ``cfg_i.enable`` is registered, so the host
channels start and stop accepting one cycle after it changes, and work already
accepted runs to the end. ``cfg_i.lb_count`` is registered, so it must be
stable for a cycle before ``cfg_i.enable`` rises and must not change while it
is high.

Assertions
----------

Each module checks the handshakes of its ports (valid and payload held until
the transfer), the queue levels, that no entry has an exclusive holder together
with an active reader, that at most one entry matches an LBN, the links of the
waiting lists, and that every tag-table transition starts from the state it
expects. Other assertions check that the neighbours keep their side: an unlock
only for a lock that is held, a lookup response only for a lookup that was
sent, a commit only for a write sent to the packer, a background request only
for an idle id below 16, and an exclusive release only for a held exclusive.
The erase fence is checked against the tag states and must cover every held
host lock.

The port properties of the lock table (exclusivity, markers and exclusives
ahead of a lookup, prompt grants) are proved by induction at 4 host tags, 2
background ids and two LBs, and those of the whole front end are checked to a
bounded depth. The formal proofs' README lists them with their depths.
