Heap allocator
==============

The heap allocator hands out the DRAM blocks that hold descriptors. A block has
one of ten power-of-two size classes, class ``c`` being ``16 << c`` bytes (16 B
to 8 KiB), and is aligned to its size. Offsets count 16-byte granules from
``HEAP_BASE``, so the 32-bit offset reaches a 64 GiB heap. The update engine
allocates one block and frees one per LB group, and both must complete in a
few cycles.

The allocator is a buddy system split in two. On chip, each class has a head
cache of up to eight free offsets, and allocations and frees are served from
it and nothing else. In DRAM, behind the descriptor cache, each class has a
doubly linked free list, and every pair of buddies has one bit that tells
whether exactly one of them is on its list. A background sequencer keeps each
head cache between its refill and spill marks by moving blocks between the
two, splitting and merging as it goes.

Chunks and the bump region
--------------------------

The heap is cut into 8 KiB chunks. Chunk ``k`` covers offsets ``512 * k`` to
``512 * k + 511``, so every block lies inside one chunk. Chunk 0 is never used,
which is how offset 0, the directory's "no descriptor", is never handed out.
The heap uses ``min(HEAP_SIZE / 8 KiB, 2^23)`` chunks, and a tail shorter than
a chunk is left unused.

The bump pointer names the first chunk never handed out. Below it every chunk
has valid buddy bits, above it nothing in DRAM is read. When class 9 needs a
block and its list is empty, the sequencer takes the chunk at the bump pointer,
writes the chunk's line of buddy bits as zeros and pushes the chunk into the
class-9 head cache. Smaller blocks come from splitting, so a fresh heap serves
its first 64-byte block by taking chunk 1 and splitting it seven times, each
split leaving both halves in the head cache of the class below.

Head caches
-----------

Each head cache is a stack of offsets. An allocation pops the top of its class
and a free pushes onto its class. A block in a head cache counts as allocated
as far as DRAM is concerned, so its buddy never merges with it there.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Mark
     - Action of the sequencer
   * - fewer than 4 entries, class warm
     - refill: pop the head of the class's list, or split the top block of
       the class above, or (class 9) take a chunk from the bump region
   * - more than 6 entries
     - spill the top entry to the list, merging with its buddy
   * - spill for a checkpoint
     - spill every entry of every class
   * - reclaim before an exhausted answer
     - spill every entry of the classes below the request

A class becomes warm when an allocation of it arrives, or when a warm class
below it must split and finds this class's head cache empty. Init and a
checkpoint spill clear every warm bit, and a reclaim clears those below the
request. Refills therefore follow the classes in use, and a class that was
never asked for holds no blocks out of the buddy system.

DRAM layout
-----------

The allocator's state lives in the region at ``HEAP_META_BASE`` (64-byte
aligned), one 64-byte line per chunk, and in the first 8 bytes of every free
block. The region takes ``64 * min(HEAP_SIZE / 8 KiB, 2^23)`` bytes, about
``HEAP_SIZE / 128``, and at least one line.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Line of the region
     - Contents
   * - 0
     - state line, below
   * - ``k`` (1 and up)
     - buddy bits of chunk ``k``: bit ``512 - (512 >> c) + p`` is the bit of
       pair ``p`` of class ``c`` (``c`` = 0 to 8, ``p`` = 0 to ``(256 >> c) - 1``),
       the pair of blocks at offsets ``512 * k + p * 2^(c+1)`` and
       ``512 * k + p * 2^(c+1) + 2^c``. Bit 511 is not used.

.. list-table:: State line, 32-bit words, word ``i`` at bytes ``4 * i``
   :header-rows: 1
   :widths: 22 78

   * - Word
     - Contents
   * - 0 to 9
     - head of the free list of class 0 to 9, 0 for an empty list
   * - 10
     - bump pointer (chunk number)
   * - 11 to 14
     - 0
   * - 15
     - ``0x48454150`` for a state line written by a checkpoint spill, or
       ``0x48454142`` when the lists had been given up (see `Errors`_)

A free block on a list holds its next offset in its first word and its
previous offset in its second (0 ends the list). The previous link of the
list's head is not kept up to date, because an unlink of the head uses the
on-chip head instead.

A buddy bit is the exclusive-or of "block on its list" for the two blocks of
the pair. Because a block in a head cache counts as allocated, every bit is
exact at every moment the sequencer is idle, and a bit of 1 seen while one
block of the pair is off the lists means the other is on one.

Operation
---------

Allocation and free
~~~~~~~~~~~~~~~~~~~

An accepted allocation waits in one register. In the next cycle it pops its
class if the head cache holds a block, and the response follows a cycle later,
so a warm class answers two cycles after the request and takes one request per
cycle. Responses leave in request order because only one request is served at
a time and it is never overtaken. A free also waits in one register and is
pushed in the next cycle, when its class has room.

Each port has a skid register behind its request register, so its ready comes
from flops: it is high while the heap is loaded, no init or spill is under way
and the skid register is empty. A request that arrives while the one in front
of it waits goes into the skid register and moves up when the first is served. Room counts a slot held for
a refill in flight, so a refill always has somewhere to put its block.

Refill
~~~~~~

A refill from the list reads the line of the head block, whose first word is
the new head, and the chunk's line of buddy bits unless the sequencer already
holds it. It then flips the pair's bit, writes that byte back and pushes the
block. A split needs no DRAM at all: the top block of class ``c + 1`` becomes
two blocks of class ``c``, both pushed. The buddy bits of both halves stay 0,
since neither is on a list.

Spill and merge
~~~~~~~~~~~~~~~

A spilled block ``X`` of class ``c`` below 9 looks at its pair's bit. If the
bit is 0 the buddy is not on a list, so the bit is set and ``X`` is pushed on
the front of list ``c``, which writes ``X``'s next link and the old head's
previous link. If the bit is 1 the buddy ``B`` is on list ``c``: the sequencer
reads ``B``'s links, clears the bit, unlinks ``B`` (two word writes, or a move
of the on-chip head when ``B`` is the head) and goes on with the parent block
at class ``c + 1``. A class-9 block has no buddy and is pushed at once.

For example, freeing the 16-byte block at offset 0x205 of a chunk whose
neighbour 0x204 is on list 0 and whose 32-byte neighbour 0x206 is on list 1:
bit 2 (class 0, pair 2) is 1, so 0x204 is unlinked and the 32-byte block 0x204
goes on to class 1. Bit 257 (class 1, pair 1) is also 1, so 0x206 is unlinked
and the 64-byte block 0x204 goes on to class 2, where bit 384 is 0. The bit is
set and 0x204 is pushed on list 2.

The sequencer keeps the buddy line of one chunk in a register. Only the
allocator writes those lines, so the copy is exact, and a merge chain reads the
line once. Every write is posted: the sequencer goes on without waiting for
its response. Up to 15 requests can be in flight, and the reads of a refill
(link line and buddy line) go out together.

The cache port also keeps every write in a log of 8 entries until all the
requests in flight have been answered without error, and then drops the log.
While the log is full the sequencer issues no write. A read waits while a
logged write may be for its line, which the port tells from the low six bits
of the line index (64 flags, set by each logged write and cleared with the
log). A read therefore never overtakes a write of its line that may still
fail, and the log lets a failed write be sent again (see `Errors`_). For
example, a refill that pops the block just pushed on its list waits until
the push's link write has been answered before it reads the block's line.

Exhaustion
~~~~~~~~~~

When the waiting request's class has no block on chip, nothing at or above it
is in a head cache or on a list, the bump region is used up and the sequencer
is idle, the allocator does not answer at once. It first spills every head
cache below the class (the reclaim), so that blocks held there can merge, and
looks again. If there is still nothing, the response has ``ok`` 0 and offset 0,
and ``heap_exhausted`` pulses with it. No block changes hands, and the next
request starts afresh.

Without errors, a heap of ``LB_COUNT + 1`` chunks in use or more never
answers exhausted to the update engine. The answer is decided only with both
free registers empty, after the reclaim has spilled the head caches below the
class, and the update engine frees nothing while it waits for the answer. A
spill merges a block with a listed buddy, so a chunk whose free blocks are
all on the lists is one class-9 block. Every chunk that is not free whole
therefore holds a live descriptor, one per LB at most (the old copy of the
group in progress is that LB's), and one of the ``LB_COUNT + 1`` chunks is
free whole and serves any class. A block that a client frees while its own
request waits may stay in a head cache until the answer, which the update
engine never does. The bound holds at a replay too. For example, with
``LB_COUNT`` 4 a heap of 48 KiB has 5 chunks in use and never runs out, while
one of 16 KiB has one chunk in use, which two copies of a 4 KiB descriptor
fill.

Errors break the bound. A spill whose buddy-line read or buddy link read
fails leaks one block (the parent after a merge step, up to 4 KiB) until the
next format, and every later image carries the leak, so each leak needs one
more chunk. A failed write or refill read costs nothing once a retry gets
through (below). A lasting error that gives the lists up makes allocations
fail sooner. Once the bump region is used up and a checkpoint spill has
dropped the head caches, every allocation fails until a format, whatever the
heap's size, because a failed group frees nothing. GC's relocation groups
then fail too, so its victim never empties, no PB is freed, and the write
streams wait for PBs for good once the pool has run down. Errors that only the cache sees,
such as an uncorrectable line shared with a listed block or a dirty line
lost, can cut or corrupt a list in the same way. The heap testbench's ``per_lb`` test runs groups of one
allocation and one free per LB at ``LB_COUNT + 1`` chunks, and ``per_lb_leak``
shows one leaked block ending in an exhausted answer there.

Init
~~~~

The ``init_i`` pulse empties the heap. From the next cycle allocations and
frees are refused and the sequencer issues no new cache request. A request taken in the cycle of the pulse counts as taken before it,
because the readies do not look at ``init_i``. Once
every request it has in flight has answered (at once, if none is), every list
head is cleared, the bump pointer goes back to chunk 1, the head caches, warm
bits and any free still in its register are dropped, and the state counts as
loaded. Nothing in DRAM is read or written: the buddy bits of a chunk are
written when the bump region hands it out again. Init therefore takes two
cycles plus the answer time of at most 15 outstanding cache requests,
whatever the heap size. An allocation accepted before init and not yet
answered is served from the empty heap. An init that arrives during a
checkpoint spill waits until the spill is done.

Checkpoint spill and reload
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A ``spill_req_i`` pulse closes both request ports and clears the warm bits.
The sequencer spills every head cache to the lists, merging as usual, writes
the state line and pulses ``spill_done_o`` once every write it made has been
answered by the cache without error, replays included. The lists and buddy bits in DRAM then describe every
free block, with no two free buddies left unmerged, and the state line holds
the heads and the bump pointer. The lines are still in the
cache: the checkpoint's cache flush writes them to DRAM.

After reset the state is not loaded and both request ports are not ready. The
first allocation, free or spill request reads the state line. With the marker
word ``0x48454150``, the heads and bump pointer are taken from it. With
``0x48454142`` the lists had been given up before the checkpoint, so the
allocator goes on as it did then: every list is empty, the bump pointer is
taken from the line and the lists stay given up. Without either marker, or on
a read error, every list is taken as empty and the bump region as used up, so
every allocation fails until an init and nothing is handed out twice. Format
pulses ``init_i`` instead, which needs no read.

A recovery without a reset finds the allocator loaded, with head caches and
list heads that belong to DRAM as it was before the image was read back. It
pulses ``reload_i`` with its start, which works like an init but leaves the
state unloaded: once the requests in flight have answered, the head caches,
warm bits, list heads and a free still in its register are dropped, and the
first request after that reads the state line as after a reset. An
allocation taken in the cycle of the pulse waits in its register and starts
that read itself, so its client need not present anything more. Nothing is
written. Recovery's first allocation comes only after it has loaded the
image and invalidated the cache, so the line read is the image's. An init
that meets a pending reload wins.

The bump pointer from the line is compared with the chunk limit in the cycle
after the response, and the state counts as loaded from that cycle on. The
extra cycle keeps the cache response off the path into the bump check, and it
is spent once per reload.

Reuse of a freed block
----------------------

A freed descriptor is not reused while a lookup holds the old copy, and
lookups need nothing from the allocator for that. A lookup reads the
directory entry only after the front end has granted it the LB's shared lock,
and releases the lock after its last descriptor read. The update engine frees
the old copy only while it holds the LB's exclusive lock, which is granted only
when no reader of that LB is active. Every lookup that read the old entry has
therefore finished its reads before the free, and every lookup granted later
reads the new entry.

The scrub engine's scan reads descriptor headers without a lock, and the
allocator needs no pin for it. Every LU that scrub rewrites commits on its own
as a conditional relocation, which applies only where the LPN still maps to the
source that scrub looked up, so no commit depends on a descriptor the scan
read. A header read from a block that was freed and reused is caught by its
LBN and skipped.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - allocation and free of one class in one cycle
     - both go ahead; the free replaces the popped top
   * - sequencer and a request on one class in one cycle
     - the request goes ahead, the sequencer waits a cycle
   * - ``init_i`` with an allocation waiting or taken in that cycle
     - the allocation is answered from the empty heap
   * - ``init_i`` with a free waiting or taken in that cycle
     - the free is dropped
   * - ``init_i`` during a spill
     - applied after ``spill_done_o``
   * - ``reload_i`` with a request waiting or taken in that cycle
     - the allocation is answered from the reloaded state, the free is dropped
   * - requests during a spill
     - not accepted until ``spill_done_o``
   * - two frees of one block
     - not detected in hardware; the properties module reports it in
       simulation

Errors
------

A cache response with ``CacheErrEcc`` or ``CacheErrAxi`` pulses ``mem_err``.
A masked write fails when the fill of its line fails, and any request can
fail in the cache's write-back stall. In the cache a failed request changes
nothing, so the allocator can send it again:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Failed access
     - Outcome
   * - any write
     - sent again with the rest of the log, up to ``WriteRetryLimit`` (4)
       times, then the lists are given up (below)
   * - buddy line read or link read of a refill
     - the refill is dropped and tried again, and after ``RefillErrLimit``
       (4) such refills in a row the lists are given up (below)
   * - buddy line read of a spill, or link read of a buddy
     - the spilled block is leaked, nothing is written
   * - state line read after reset
     - the heap loads as used up (see Checkpoint spill and reload)

Once a write has failed, the port takes no new request. When everything in
flight has been answered, it sends the whole log again in its order, which
counts as one replay, and judges the log afresh once those are answered. Each
write carries the whole value of its bytes (a link word or a buddy byte), so
writes that had gone through are simply repeated, and where two writes of
the log touch the same bytes the later one still lands last. A replay never
reaches a block that has been handed out meanwhile, because a block leaves
its list only through a read of its own line, and that read waits for the
logged writes of the line. For example, a spill that pushes B in front of A
writes A's previous link into A's line. If the fill of that line fails,
``mem_err`` pulses, the log (buddy byte, B's next link, A's previous link and
the state line, if the spill has got that far) goes out again, and the lists
stay as they were meant to be (test ``write_err``).

A read that fails in a refill is dropped without a change, because the block
stays on its list until the refill has both lines. A line that fails on every
read would make the refill of a waiting request retry for good, so the
sequencer counts refills whose reads failed and gives the lists up at the
fourth in a row. A refill that gets its lines starts the count again, and
other operations leave it alone. For example, a request whose class list
starts in a chunk with a bad buddy line sees four failed reads (four
``mem_err`` pulses) and is then answered from a split, the bump region or
exhausted, while three failed reads and a good fourth hand out the listed
block with the lists kept (test ``refill_err``).

The lists are given up only for a lasting error: a write that failed five
times, or four refills in a row whose reads failed. From then on the lists cannot be trusted,
so every list head is cleared and the allocator lives on its head caches,
splits and the bump region. A spilled block is dropped, a list step in
progress stops, and a checkpoint spill writes the state line with every head
0, the bump pointer and the marker ``0x48454142``. A give-up during a spill
writes the state line again with that marker before ``spill_done_o``. A
reload after a power loss then goes on from the bump region in the same way,
so recovery's replay finds blocks for the writes answered since that
checkpoint. The blocks below the bump pointer that were free are lost until
an init. Allocations fail sooner, but nothing is handed out twice. Only an
init brings the lists back.

The log and its replays cost a little time. A refill or merge step that
reads a line just written waits for that write's answer instead of queueing
behind it in the cache, and an idle allocator clocks once more after the
last answer of a burst to drop its log. An init drops the log and any replay
still to come, since the heap it empties needs neither.

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Value
     - Measured by
   * - allocation on a warm class, request to response
     - 2 cycles
     - ``perf``
   * - allocation and free every cycle, one class
     - 1.00 per cycle
     - ``perf``
   * - allocations only, one class, refilled by splits
     - 0.67 per cycle
     - ``perf``
   * - clock enable at one allocation and free per 100 cycles
     - 8.3% of cycles
     - ``perf``

The figures come from ``make test-heap`` (test ``perf``, see the heap
testbench's README) with an 80-cycle DRAM.

Synthesis at the ASAP7 slow corner (``make synth-heap``, 24,838 cells of which
5,046 are registers) meets the 1,876 ps clock with 7 ps to spare by the
synthesis estimate of the layout, with the port budgets between units. The
latest path runs from the cache port's issued request (``issue_q``) through
the line address add into its request register (``line_q``), and the next
from ``cache_req_ready_i`` into the head caches with 13 ps. The line address add is split into
three carry-select sections, and the configuration, the bump check, the two
readies, the write log's flags and ``clk_en_o`` come from registers, to keep
the ports and the adders off these paths.

Power
-----

The whole allocator runs on its own clock gate. The enable is high in a cycle
with a request to take or answer, a head cache to push or pop, a cache request
waiting in the port, a sequencer step that is not waiting for the cache, a
cache response, an init or spill pulse, or a change of the warm bits. It is also high in reset. A refill or spill waiting for DRAM holds with
the clock off. ``clk_en_o`` is the enable delayed by a flop on the free clock,
for the activity counter.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Port
     - Dir
     - Use
   * - ``cfg_i``
     - in
     - ``heap_base``, ``heap_size`` and ``heap_meta_base``; registered on
       every active cycle, and written only while the block is offline
   * - ``init_i``
     - in
     - one-cycle pulse from format: the heap becomes empty
   * - ``reload_i``
     - in
     - one-cycle pulse from ``CMD.RECOVER``: the state is read again from
       DRAM by the next request
   * - ``alloc_req_valid_i``, ``alloc_req_ready_o``, ``alloc_class_i``
     - in/out
     - allocate one block of the class
   * - ``alloc_rsp_valid_o``, ``alloc_rsp_o``
     - out
     - ``thb_heap_alloc_rsp_t`` (``ok``, ``offset``), no ready; one per
       request, in request order
   * - ``free_valid_i``, ``free_ready_o``, ``free_i``
     - in/out
     - ``thb_heap_free_t``: return a block
   * - ``spill_req_i``, ``spill_done_o``
     - in/out
     - checkpoint spill, one-cycle pulses
   * - ``cache_req_*``, ``cache_rsp_*``
     - out/in
     - cache client ``ClientHeap``
   * - ``events_o``
     - out
     - ``heap_exhausted`` and ``mem_err`` pulses
   * - ``clk_en_o``
     - out
     - clock enable, a cycle late

``alloc_req_ready_o`` and ``free_ready_o`` come from flops. They are low in
reset and until the state is loaded or an init has been taken, and from the
cycle after an init until it is done. Neither depends on its own valid.

Checks
------

``thb_heap_props`` is bound inside the allocator in simulation. It tracks two
chunks of the heap (chunks 1 and 2 by default, parameters ``WindowChunk`` and
``WindowChunks``), one used bit per granule and the class of each live block
start, and asserts that a block handed out there touches no used granule and
that a free names a live block by its offset and class. For every block it
also asserts alignment and a nonzero offset. The window checks start at the
first init, because state loaded after a reset brings live blocks the module
never saw. Each property is written once as an immediate
assertion of one expression, the form the formal tools take at small sizes,
and once as a concurrent assertion.

The heap testbench also binds ``thb_heap_alloc_props`` from ``formal/``, which
states the same non-overlap rule at the allocator's ports. Its bounded proof
on a one-chunk heap is described in ``formal/README.rst``.
