Descriptor cache and AXI4 master
================================

The descriptor cache holds 256 KiB of DRAM in 64-byte lines, 8 ways by 512
sets, write-back and write-allocate with tree pseudo-LRU replacement. Six
clients share it through one round-robin arbiter. Behind it the AXI4 master
turns line fills and write-backs into 2-beat bursts on the 256-bit DRAM port.

A line address is the byte address shifted right by 6 (34 bits). The low 9 bits
of the line address pick the set and the upper 25 bits are the tag. Bit ``b`` of
a 512-bit line is bit ``b mod 8`` of byte ``b / 8``, and the first AXI beat
carries bytes 0 to 31.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Array
     - Shape
     - Built from
   * - tags
     - 512 rows of 8 x 25 bits, all ways read at once
     - ``thb_ram_1r1w`` (register-file macros)
   * - valid, dirty, pending
     - one bit per line each
     - flops
   * - pseudo-LRU
     - 7 bits per set
     - flops
   * - data
     - 16 banks of 256 x 512 bits
     - ``thb_ram_sp``, two fakeram7_256x256 per bank
   * - check bits
     - 16 banks of 256 x 11 bits, beside the data banks
     - ``thb_ram_sp``, one fakeram7_256x32 per bank, 11 columns used
   * - parked requests
     - 32 entries of 692 bits (client and whole request)
     - ``thb_ram_1r1w`` (register-file macros)

Way ``w`` of set ``s`` lives in bank ``2 * w + s[8]`` at row ``s[7:0]``. A bank
is enabled only on a cycle when a pipeline stage reads or writes that line, so
every other bank keeps its macro enables low. Each line carries the 11-bit
SECDED code of the common library over its 512 data bits. The check bits sit in
a small macro beside each data bank and share its enable, because 45,056 bits
of flops would cost more area and clock power than 16 macros.

Pipeline
--------

One operation enters the pipeline per cycle. Client requests, replays of parked
requests, fill installs and the internal retry and flush steps all use the same
stages.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S0
     - Pick one source by fixed priority: fill install, flush step, retry,
       replay, then the client arbiter. The winner goes straight on to S2 if
       S1 is empty and S2 takes it, and reads the tag row of its set on the
       way. Otherwise it enters S1.
   * - S1
     - Two-entry queue, used only behind a stall. The head reads the
       tag row of its set.
   * - S2
     - Compare the eight tags, look up the MSHRs and the write-back buffer,
       choose the victim, update valid, dirty, pending and pseudo-LRU, allocate
       MSHRs, park entries and write-back slots, and write the tag row.
   * - S3
     - Read the addressed data bank and its check bits.
   * - S4
     - Select the bank output, decode SECDED and merge the write data into
       the corrected line.
   * - S5
     - Compare and swap, encode SECDED, write the bank, push an evicted line
       into the write-back buffer and register the response.

S2 is the only stage that can stall, and only S0 and S1 wait behind it. S3 to S5
never stop, so a stall lasts at most three cycles (see Stalls below). Once S1
holds an operation, the operations behind it pass through S1 until a cycle in
which S0 hands on nothing lets it drain, so a stream keeps one cycle of
latency more after a stall but loses no throughput.

Latency
~~~~~~~

A request accepted in cycle ``n`` (``req_valid_i`` and ``req_ready_o`` both
high) that hits answers with ``rsp_valid_o`` in cycle ``n + 5`` when nothing
stalls it and S1 is empty. The same holds for every operation that hits, writes
included. A full-line write that misses also answers in ``n + 5``, because it
needs no fill. An isolated read miss answers in ``n + 96`` with the fixed
80-cycle read latency of the unit testbench (``make test-cache``, perf). The
longest path in synthesis at the ASAP7 slow corner runs from the head of the
S1 queue through the S2 decision into the retry flags of the MSHRs, and meets
the 1,876 ps clock with 56 ps to spare by the synthesis estimate of the layout
(``make synth-dcache``). After layout the cache meets it with 62.7 ps at the
slow corner (``make layout-dcache``, ``syn/README.rst``).

Acceptance
~~~~~~~~~~

The grant of the client arbiter is a register, and ``req_ready_o`` is
decoded from flops only, so it depends neither on ``req_valid_i`` nor on the
request. ``req_ready_o`` can be high for the granted client while it has no
request, and is high when all of these hold:

* the queue in S1 has room and no higher-priority source wants S0,
* enough MSHRs, park entries and write-back slots are free for every client
  request already in S1 and S2 plus this one (each may need one of each), with
  retries and flush steps in S1 and S2 also counted against the slots. During
  a write-back stall (below) the slots are counted only for block-table
  requests, and only while one of them waits for a slot,
* no flush-all or invalidate-all has been accepted and not yet answered,
* the cache is out of reset. ``req_ready_o`` stays low during reset and in the
  first cycle after it.

A barrier is taken under the same rules, because the ready cannot tell it from
other requests. A barrier that has waited one cycle is known from a flop, and
from then on only the last two rules apply to it, so that it is never held up
by a resource that it does not use.

The grant stays with a client while its request waits. After each acceptance,
and whenever the granted client has no request, the grant moves round-robin to
the next client with a request, which takes effect the next cycle. When no other
client has a request the grant stays, so one busy client can issue every cycle.
A client that holds its request is therefore served within six acceptances. A
barrier (below) keeps the grant until it is accepted. During a write-back
stall the block table does not keep the grant while it waits for a slot, so
that the other clients and barriers behind it are still served.

Hits, misses and MSHRs
----------------------

A request that hits in S2 goes straight on to S3. A request that misses is
*parked*: its whole payload goes into a 32-entry park buffer, tied to the MSHR
of its line. There are 32 MSHRs. A miss to a line with no MSHR takes a free
MSHR, picks a victim way and marks that way pending, writes the new tag at once,
and sends a fill request with ``mshr`` as the AXI read ID. A miss to a line that
already has an MSHR is merged: it parks behind the requests already on that MSHR
and sends nothing.

When the fill arrives it is installed in the reserved way through the pipeline.
The install sets the line valid and turns the MSHR to replay in S2, and writes
the bank in S5. Its parked requests re-enter S0, oldest first, and execute as
hits, so the first of them can reach S2 while the install is still in S3 or S4
and waits there (see Stalls). While an MSHR exists, new requests to its line
park behind it even when the line is already installed. The MSHR is freed, and
the pending mark cleared, when its last parked request passes S2 as a replay.
Requests to other lines keep hitting and missing meanwhile.

An MSHR goes through these states:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - State
     - Meaning
   * - free
     - not in use
   * - no way
     - every way of the set is pending or held (below), so no victim could be
       chosen and no fill has been sent. Whenever an MSHR is freed or a
       write-back slot is released, each such MSHR is retried through the
       pipeline. A retry enters S0 only when a write-back slot is free for it,
       as for a client request.
   * - wait
     - the way is reserved and pending (not valid), the fill is in flight
   * - replay
     - the line is valid and still pending, parked requests are being replayed

The victim is the first way that is invalid and not pending, otherwise the
pseudo-LRU way if it is not pending or held, otherwise the first way that is
neither. A pending way is never chosen, so a line with a fill in flight or with
requests still to replay stays where it is.

Write-back buffer
-----------------

A dirty victim is read in S3 and put into one of 8 write-back slots in S5. The
slot is reserved in S2 with the victim's line address, so a later miss to that
line sees it at once. A slot is released when the AXI write response for it
arrives, unless the write failed (see Failed write-backs below).

A miss to a line held in the write-back buffer takes the data from the slot
instead of DRAM. It still takes an MSHR and parks, but the line is installed in
a new way in the same pass, marked dirty, and the request replays at once. The
slot records that way as *held*. The install reads the slot's data in S2, so the
write response may release the slot while the install is still in S3 to S5. A
no-way MSHR whose line is in the buffer when it is retried is installed from the
slot in the same way. No fill is ever sent for a line in the buffer, because
DRAM could serve the read before it takes the write. A held way is not chosen as
a victim and is not written back by a flush until the slot is released, so the
buffer never holds two copies of one line and two writes of one line are never
in flight together. If the miss meets a slot whose data has not arrived yet (its
eviction is still in S3 to S5), it waits in S2 until the data is there.

A full-line write needs no fill. If it misses, it allocates a way, writes the
line and answers without an MSHR, unless the line has an MSHR, in which case it
parks like any other request. If the line is in the buffer, the new way is
held as above. If every way of the set is pending or held, the write takes an
MSHR in the no-way state and parks, and its retry fetches the line like a read
miss before the write replays.

Stalls
------

Reads happen in S3 and writes in S5, so two operations can meet on one bank or
one line. These are the only stalls in S2:

* The S2 operation reads a line in S3 next cycle while the S3 operation will
  change that line (full-line write, masked write, CAS, fill or install). The
  S2 operation waits, so that it reads the line after the write.
* The S2 operation reads a bank in S3 next cycle while the S4 operation will
  change a line in that bank in S5. The S2 operation waits a cycle, because the
  bank has one port.
* The S2 operation overwrites a line without reading it (full-line write hit)
  or takes it as a victim, while an operation in S3 or S4 reads that same line
  in place. It waits until that read has passed S4, because an uncorrectable
  error found there invalidates the line.
* A miss meets a write-back slot whose data is not yet in (above).

Together the first two make every S3 read of a line come after the S5 write of
any earlier change to it, so S3 to S5 need no bypass. Reads never wait for
reads, so a stream of hits runs at one per cycle even on one line. A read that
corrects a single-bit error writes the line back in S5 only if S3 is not
reading the same bank in that cycle. Otherwise the write-back is skipped, and
the next read of the line, which sees the same bits, corrects it again.

The tag row is read in S0 or S1, one cycle before S2 uses it, so a tag written
by the operation just ahead is taken from that operation rather than the
array. The
valid, dirty, pending and pseudo-LRU bits that S2 changes are registered and
written into their flops one cycle later, to keep the late S2 decision away
from the 4,096 flops of each flag, so S2 takes the bits of the set it reads
from that register while the write is pending. An invalidation from S4 is
registered in the same way and written a cycle later, over a change decided
in the cycle it was found, and S2 clears the valid and dirty bits of that
line in what it reads while the write is pending. These are the only bypasses
in the cache.

The operations that S2 passed on before it could see the invalidation are
killed in S3 and S4 from the same register: an operation in S3 whose line was
invalidated while it was in S2, and one in S4 whose line was invalidated while
it was in S3. A killed operation that reads its line in place is handled as
if it had found the double-bit error itself, without invalidating the line
again.

Operations
----------

.. list-table::
   :header-rows: 1
   :widths: 18 52 18 12

   * - ``op``
     - Effect
     - ``data``
     - ``cas_ok``
   * - ``CacheRead``
     - returns the line
     - the line
     - 0
   * - ``CacheWriteMask``
     - reads the line and replaces byte ``i`` with ``data`` byte ``i`` where
       ``byte_en[i]`` is set, then marks it dirty
     - 0
     - 0
   * - ``CacheWriteFull``
     - replaces the whole line with ``data`` and marks it dirty, with no fill
       on a miss
     - 0
     - 0
   * - ``CacheCas``
     - compares word ``cas_word`` (bits ``32 * cas_word`` up) with
       ``cas_expect``. If equal it writes ``cas_new`` there. The line is marked
       dirty either way.
     - the line before the CAS
     - 1 if written
   * - ``CacheFlushAll``
     - writes back every dirty line and failed slot and answers when every
       write-back has been answered. Lines stay valid and become clean, except
       those whose write-back failed.
     - 0
     - 0
   * - ``CacheInvalAll``
     - drops every line without writing anything back
     - 0
     - 0

Fields an operation does not use are ignored. Each read-modify-write (masked
write, CAS) is atomic, because nothing can reach the line between its read and
its write.

Every request gets exactly one response, on ``rsp_o`` with its ``id``, in a
cycle where ``rsp_valid_o`` has exactly the requesting client's bit set. There
is no response ready. An error response has ``data`` 0 and ``cas_ok`` 0.

Flush-all and invalidate-all
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both are barriers. Once one is accepted, no request of any client is accepted
until it has answered. The barrier starts when the cache is empty: nothing in
the pipeline, no MSHR, nothing parked and no fill queued. That is in the cycle
after acceptance if the cache was already empty, and otherwise once the
requests accepted before it have drained. Invalidate-all clears every valid,
dirty and pending bit and the pseudo-LRU state in one cycle and answers two
cycles after it starts, so two cycles after acceptance on an empty cache.
Write-backs already in the buffer still complete.

When it starts, flush-all first sends every failed slot (below) to DRAM again.
It then sends one step at a time through the 512 sets, and a step enters S0 only
when a write-back slot is free for it. In S2 the step takes a dirty way of its
set that is not held, clears its dirty bit and sends the line to a slot. The
line stays valid in its way, which the slot records as held. The set is visited
again while it still has a dirty way that is not held. If only held ways are
left dirty there, the flush waits for a slot to be released and then tries the
set again. After the last set it waits until no write-back is in flight. It
answers ``CacheErrEcc`` if it dropped a dirty line for an uncorrectable error,
otherwise ``CacheErrAxi`` if any write-back was answered with an error while it
ran, otherwise ``CacheOk``. A flush that answers ``CacheErrAxi`` leaves every
line it could not write dirty, in the cache or in a failed slot, so the next
flush tries them again. A write-back stall ends a flush early (see Write-back
stall).

Failed write-backs
~~~~~~~~~~~~~~~~~~

A write-back answered with SLVERR or DECERR never loses its line. What happens
depends on where the line is when the response arrives:

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Where the line is
     - Outcome
   * - in its way, clean, because a flush wrote it (the slot is held)
     - the way is marked dirty again and the slot is released (below)
   * - in a way again, dirty, because a miss installed it from the slot
       while the write was in flight (the slot is held)
     - the slot is released. The cache copy is newer than the failed data and
       is already dirty.
   * - only in the slot (an evicted line)
     - the slot becomes *failed*. It keeps the line and stays visible to
       lookups, and it is not free.

A flushed way is marked dirty again through the state update port of S2, in a
cycle when S2 holds no operation, so it never competes with one. The slot stays
in flight until then, which keeps the flush from answering early. Such slots
are served lowest first, one every two cycles. No MSHR exists while a flush
runs, so the way is written valid, dirty and not pending.

A failed slot behaves like a dirty line that lives in the buffer. A miss to its
line installs the line from the slot, as for a slot still in flight, and the
slot is released in the same pass because the new way is now the only copy.
The new way is dirty, so a later eviction or flush writes it again. A full-line
write that misses on it allocates a way, writes its data and releases the slot.
No fill is ever sent for the line while the slot exists.

A flushed line whose write fails while the flush is still working on its set
is dirty and not held again, so the same flush writes it a second time.

A failed slot is sent again in two cases: when a flush-all starts, and when no
slot is free. The second rule keeps the cache running when every slot has
failed, at the price of resending the same lines for as long as DRAM refuses
them. Invalidate-all releases every failed slot without writing it, like the
lines it drops. A slot still in flight at invalidate-all finishes, and if its
write fails it is released instead of becoming failed.

For example, take a dirty line A of set 90 whose flush write-back gets SLVERR.
The flush answers ``CacheErrAxi``, and A stays valid and dirty in its way. When
later misses fill set 90, A is a dirty victim and is written back again. If
that write also fails, A becomes a failed slot, and a read of A before the next
flush takes it from the slot with no DRAM read.

Write-back stall
~~~~~~~~~~~~~~~~

When DRAM refuses every write, the eight slots end up holding evicted lines
that cannot leave. Every client request is counted as needing a slot, so
without a further rule the cache would stop taking requests for good. We call
a slot *refused* from the error response that makes it failed until the slot
is released. Resending it does not clear the mark. The cache is in the
*write-back stall* while all eight slots are refused. ``wb_stall_o`` is a flop
that rises in the cycle after the eighth slot is marked and falls in the
cycle after a slot is released.

During the stall a request that needs a slot is answered ``CacheErrAxi`` at
once, as if DRAM had failed it, and each client handles it as it handles any
failed DRAM access:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Client
     - A request answered ``CacheErrAxi``
   * - ``ClientLookup``
     - the lookup answers ``RspErrMem`` and the mapping is kept. A GC lookup
       skips its LU, and GC scans the victim again.
   * - ``ClientUpdate``
     - the group fails and keeps the old mapping, its new copy is freed, and
       each of its host writes is answered ``RspErrMem``
   * - ``ClientHeap``
     - the heap sends a failed write again and tries a failed refill again.
       A write refused five times, or four failed refills in a row, make it
       give up its free lists until the next format (:doc:`heap`, "Errors").
   * - ``ClientScrub``
     - the scan skips the LB
   * - ``ClientCkpt``
     - a checkpoint fails and is retried after its delay, a format ends with
       ``mem_err`` and must be run again, and a recovery fails
   * - ``ClientBlock``
     - waits for a slot, and is answered ``CacheErrAxi`` only once the block
       table has given up waiting (``blk_lossy_i``)

The block table is the exception because it drops an operation whose access
fails, and a dropped count would let GC erase a PB whose live LUs it no longer
counts. So a block-table request that needs a slot waits until one is free,
but only for a bounded time. The cache shows the wait on ``blk_wait_o``, which is
high while the stall lasts and an MSHR holds a block-table request with no
way. When the wait runs out, the block table declares its counts lost (see
:doc:`blocks`, "Errors") and raises ``blk_lossy_i``, after which the cache
treats it like every other client until the next format or recovery. While
the stall lasts and ``blk_lossy_i`` is low:

* Requests are accepted without counting slots (MSHRs and park entries are
  still counted). Once a block-table request waits for a slot (below), the
  block table's later requests wait at the port, counted as before, and the
  block table gives up the grant meanwhile. This keeps it to one MSHR
  instead of one per request. Block-table requests also wait while an MSHR
  answers errors, so that none of them parks on it.
* A request that reaches S2 and would evict a dirty line while no slot is
  free answers ``CacheErrAxi``, and nothing in the cache changes. A
  block-table request parks on a new MSHR in the no-way state instead, which
  is retried like any other. Hits, requests that park behind an MSHR, and
  misses whose victim is clean or invalid go on as usual, the block table's
  included.
* Each MSHR records whether a block-table request is parked on it. A no-way
  MSHR is retried during the stall without waiting for a slot. If the retry
  would evict a dirty line while no slot is free, an MSHR without a
  block-table request answers ``CacheErrAxi`` to each request parked on it,
  in order, through the replays, and is freed with no line changed. An MSHR
  with one stays in the no-way state until the next retry.
* A barrier does not wait for a block-table request that waits for a slot.
  Once the pipeline is empty and every MSHR left holds such a request, a
  flush-all waiting to start answers ``CacheErrAxi``, and an invalidate-all
  runs. Both answer ahead of that request, which otherwise would keep every
  client waiting behind the barrier for as long as the stall lasts. This is
  the one exception to the fourth ordering rule below. The request goes on
  once a slot is released, after an invalidate-all from DRAM's copy.
* A running flush-all stops sending steps and answers as soon as the stall
  is seen, with ``CacheErrEcc`` if it dropped a dirty line and
  ``CacheErrAxi`` otherwise. Every line it did not write stays dirty. It has
  no write of its own in flight then, because a flushed line whose write
  fails is released rather than refused. The checkpoint takes this as a
  failed flush.

Failed slots still go out again whenever no slot is free, so the stall ends
by itself as soon as DRAM takes one write. It also ends when a request takes a
failed line back into a way (which needs a clean or invalid victim), at
invalidate-all and at reset. A request accepted during the stall without a slot
can reach S2 after it has ended. The rules above then still apply to it when
no slot is free for it. Apart from the retries above, this is the only case
in which a request meets S2 without a slot. The block-table request that
waits, and those behind it, go on once a slot is released.

If DRAM takes no write for the whole wait, the rise of ``blk_lossy_i``
counts as a released slot for the retries. A block-table MSHR that is retried
with ``blk_lossy_i`` high and still finds no slot answers ``CacheErrAxi`` to
its parked requests like any other, and from then on block-table requests
that need a slot are answered ``CacheErrAxi`` at once. It takes a
block-table access that misses on a set whose ways are all dirty to start the
wait, which becomes likely once writes have gone on for a while in the stall.

The top level shows the stall as ``STATUS.WB_STALL`` and sets
``IRQ_STATUS.WB_STALL`` when it starts. Software is expected to look at DRAM
and then run a flush-all or an invalidate-all. Note that a stalled cache loses
no data: every refused line stays in its slot and is served from there.

For example, with every AXI write answered SLVERR, eight misses that evict
dirty lines fill the eight slots, each is refused and resent in turn, and
``wb_stall_o`` rises after the eighth refusal. A lookup that hits answers
``CacheOk``, and so do a heap write and a block-table read that hit. A
lookup or an update-engine write that misses onto a set whose victim is
dirty answers ``CacheErrAxi``, a block-table read that does the same waits
on an MSHR with no way, and a flush-all answers ``CacheErrAxi``. Once DRAM
answers OKAY again, the next resend releases its slot, ``wb_stall_o`` falls,
and the retry of that MSHR takes the slot and fetches the block-table
line.

Ordering
--------

These rules hold across all six clients:

#. Requests to one line take effect in the order they were accepted, whatever
   client they come from. Their responses also come back in that order.
#. A read or CAS returns the line with every write accepted before it applied,
   and no write accepted after it.
#. Responses to requests for different lines can come back in any order. A hit
   accepted after a miss usually answers first. Two responses to one client can
   therefore come back in the opposite order to the requests.
#. Flush-all and invalidate-all answer after every request accepted before
   them has answered, and nothing is accepted between their acceptance and
   their response. In the write-back stall they can answer ahead of a
   block-table request that waits for a slot (see Write-back stall).

Rule 1 comes from the MSHRs. A request that parks takes its place behind the
requests already parked on its line, replays run oldest first, and a new request
to the line parks as long as the MSHR exists.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - single-bit error on a line read in place
     - data corrected, ``ecc_corrected``, and the corrected line written back
       in S5 when the bank is free (see Stalls). A masked write or CAS writes
       its merged result instead.
   * - double-bit error on a line read in place (read, masked write, CAS,
       replay, flush)
     - ``CacheErrEcc`` response with nothing written, ``ecc_uncorrected``, and
       the line invalidated in S4. If it was dirty the data is lost and
       ``dirty_loss`` is raised. The next access fetches the line from DRAM.
   * - double-bit error on a dirty victim
     - the write-back is dropped and its slot released, ``ecc_uncorrected``
       and ``dirty_loss``
   * - fill answered SLVERR or DECERR
     - every request parked on the MSHR answers ``CacheErrAxi``. The way stays
       invalid.
   * - line invalidated while requests are still parked on its MSHR
     - the remaining replays answer ``CacheErrEcc``
   * - write-back answered SLVERR or DECERR
     - the line stays dirty, in its way or in a failed slot (see Failed
       write-backs). ``axi_err`` is raised by the AXI master, and a flush-all
       running at the time answers ``CacheErrAxi``.
   * - all eight slots refused (write-back stall)
     - ``wb_stall_o``. Requests that would need a slot answer ``CacheErrAxi``,
       except those of the block table, which wait until ``blk_lossy_i``
       (see Write-back stall).

A request that reads a line which another request has just found uncorrectable
(the two were less than three cycles apart) gets ``CacheErrEcc`` too, and each
such detection raises ``ecc_uncorrected``. ``dirty_loss`` is raised once per
lost line, and only for lines lost to an uncorrectable error. ``mem_err`` is
raised with every error response.

Events
~~~~~~

Each event is a one-cycle pulse on ``events_o``. The other fields of the
structure are 0.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Raised
   * - ``cache_hit``
     - a client request hits when it first reaches S2
   * - ``cache_miss``
     - a client request misses, or parks behind an MSHR, when it first reaches
       S2 (replays are not counted again)
   * - ``ecc_corrected``
     - a single-bit error is corrected
   * - ``ecc_uncorrected``
     - a double-bit error is found
   * - ``dirty_loss``
     - a dirty line is lost
   * - ``mem_err``
     - a response carries ``CacheErrEcc`` or ``CacheErrAxi``

Injecting errors
~~~~~~~~~~~~~~~~

A testbench injects errors by flipping bits in the macro models through
hierarchical references, with no switch in the design. Find the way first: the
tag of way ``w`` in set ``s`` is bits ``25 * w`` up of tag row ``s``, and the
line is present when ``valid_q[s][w]`` is set. Below the cache instance (for
example ``thb_top.u_dcache``):

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - What
     - Path
   * - tag row ``s``, ways 0 to 7
     - ``u_tags.g_macros.g_row[s / 128].g_col[c].g_128x64.u_macro.mem[s % 128]``,
       bits ``64 * c`` up of the 200-bit row
   * - valid, dirty, pending
     - ``u_state.valid_q[s][w]``, ``u_state.dirty_q[s][w]``,
       ``u_state.pending_q[s][w]``
   * - line bits 0 to 255 of way ``w``, set ``s``
     - ``u_data.g_bank[2 * w + s[8]].u_line.g_macros.g_row[0].g_col[0].g_256x256.u_macro.mem[s[7:0]]``
   * - line bits 256 to 511
     - the same with ``g_col[1]``
   * - check bits 0 to 10
     - ``u_data.g_bank[2 * w + s[8]].u_check.g_macros.g_row[0].g_col[0].g_256x32.u_macro.mem[s[7:0]]``

Flip bits only while no request to that line is in flight. Two flips anywhere in
the 523 stored bits of a line make a double-bit error.

Power
-----

The cache runs on its own clock gate, and the enable is high only in cycles
where something moves: a request being accepted, an operation in S1 to S5, a
fill queued or announced by ``fill_wake_i`` the cycle before, a write-back
response, a parked request turning into a replay candidate, a replay, retry or
flush step entering S0, a barrier starting, stepping or answering, a fill or
write-back request being handed to the AXI master (or a slot being selected
for it), and a failed slot to send again because no slot is free.

A few small registers run on the free clock instead, because keeping them
there is cheaper than a cycle of the whole gated tree: the response valids and
event pulses, which fall in the cycle after S5 with the gate already shut, the
client grant and arbiter, so that moving the grant to a client that starts
asking costs no enabled cycle, the flags that tell a waiting barrier, the
wake flop, the write-back stall copy and ``clk_en_o``.

So an isolated hit keeps the enable high for five cycles, from its acceptance
to its S5, whatever its operation and client, and a stream of ``n`` hits back
to back for ``n + 4`` cycles. MSHRs that wait for DRAM, parked requests, a retry or
flush waiting for a write-back slot, a request waiting for the AXI master's
ready, failed slots and a barrier waiting for DRAM all hold with the clock off.
``clk_en_o`` is the enable registered on the free clock, one cycle late, for
the activity counter. It counts the same number of cycles and keeps the ports
out of the enable path. The ``enable`` test of the unit testbench measures
these figures (``make test-cache``).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Use
   * - ``req_valid_i[6]``, ``req_ready_o[6]``, ``req_i[6]``
     - in/out
     - one ``thb_cache_req_t`` request port per client (``thb_cache_client_e``)
   * - ``rsp_valid_o[6]``, ``rsp_o``
     - out
     - response, one-hot valid per client, shared ``thb_cache_rsp_t``
   * - ``fill_req_valid_o``, ``fill_req_ready_i``, ``fill_req_o``
     - out/in
     - line fill request (MSHR number and line)
   * - ``fill_wake_i``
     - in
     - a fill arrives next cycle
   * - ``fill_rsp_valid_i``, ``fill_rsp_i``
     - in
     - line fill data, always accepted
   * - ``wb_req_valid_o``, ``wb_req_ready_i``, ``wb_req_o``
     - out/in
     - write-back (slot, line, data)
   * - ``wb_rsp_valid_i``, ``wb_rsp_i``
     - in
     - write-back done, always accepted
   * - ``events_o``
     - out
     - event pulses
   * - ``wb_stall_o``
     - out
     - level, the write-back stall
   * - ``blk_wait_o``
     - out
     - level, a block-table request waits for a slot in the stall
   * - ``blk_lossy_i``
     - in
     - level, the block table has given up its counts. Registered, and its
       requests are then answered with errors like any other client's.
   * - ``clk_en_o``
     - out
     - clock enable of the cache

Every output comes from flops. ``req_ready_o`` is decoded from flops (the
grant, the barrier flags, the resource counts, the stage valids and the
registered ``blk_lossy_i``), with no path from an input.

AXI4 master
-----------

The master is a set of channel registers. A fill request becomes an AR burst
with ``ARID`` equal to the MSHR number, ``ARLEN`` 1, ``ARSIZE`` 5 and
``ARBURST`` INCR at ``line * 64``. A write-back becomes an AW burst with
``AWID`` equal to the write-back slot and two W beats with every strobe set.
``AxLOCK``, ``AxCACHE`` and ``AxPROT`` are 0. Every valid output comes from a
flop and holds with its payload until the handshake. ``RREADY`` and ``BREADY``
are flops that are low in reset and high from the first clock after it, and
``fill_req_ready_o`` and ``wb_req_ready_o`` are low in reset.

Read data of different IDs may come back in any order, and the master expects
the two beats of one burst to arrive together, interleaving only between bursts.
Every R beat is taken into a register first, so nothing from the DRAM
controller's side reaches the cache in the cycle it arrives. The cycle after
the last beat of a burst is taken, the master raises ``fill_wake_o``, and the
cycle after that drives ``fill_rsp_valid_o`` with the 512-bit line and ``err``
set if either beat was SLVERR or DECERR. A write response becomes
``wb_rsp`` the cycle after it is taken, with ``err`` set for SLVERR or DECERR.
``events_o.axi_err`` pulses once for every fill and every write-back that
carries an error. Errors can arrive faster than one pulse per cycle, for example
when all eight write-backs fail in back-to-back B responses while failed fills
finish every other cycle, so the master counts the pulses it owes and sends them
one per cycle. That burst owes at most five pulses at once, and the count has
5 bits.

The master has its own clock gate. Its enable is high when a request from the
cache is taken, when an AR, AW or W transfer completes, when ``RVALID`` or
``BVALID`` is high, when a registered R beat moves on, while error pulses are
owed, and on the first cycle after reset. Outstanding reads and writes, and a
channel waiting for its ready, wait with the clock off. The ``fill_rsp`` and
``wb_rsp`` valids run on the free clock, so that they fall with the gate
shut. As in the cache, ``clk_en_o`` is the enable one cycle late.
``cfg_i`` is not used yet.
