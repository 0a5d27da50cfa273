Update engine
=============

The update engine (``thb_update``) commits the write path's LB groups. It takes
one group at a time from the packer, takes the LB's exclusive lock through the
front end, reads the directory entry and the old descriptor through the
descriptor cache, and builds the new descriptor in the canonical form of
:doc:`descriptor` ("Updates and canonical form"). It then allocates a heap block
for the copy, writes it, swaps it into the directory with a CAS, frees the old
copy, reports the block-table counts, commits each host LU to the front end and
releases the lock.

The engine never steps through the 1,024 positions of an LB one by one. It
translates only the positions a group touches (each LU's own position and the
ones just before and after every stretch of consecutive LUs) through a
pipelined copy of the lookup's rank and select, patches the maps at those
positions, and writes the new ppa as a short list of operations on the old one.
The old descriptor is read and the new one written one field per cycle, where
a field is up to four entries of a run-length map, 512 bits of a plain map or
sixteen ppa entries. Both sides keep up with the cache port on plain maps and
the ppa, so the cost of a group follows the number of lines of the two copies,
their number of runs and the number of LUs. The walk starts as soon as the old
maps are decoded, while the ppa lines are still arriving.

Ports
-----

All ports are synchronous to ``clk_i``. Valid and payload hold until the
transfer on every valid/ready channel, and no channel transfers while
``rst_ni`` is low.

.. list-table::
   :header-rows: 1
   :widths: 34 7 19 40

   * - Port
     - Dir
     - Type
     - Description
   * - ``cfg_i``
     - in
     - ``thb_cfg_t``
     - ``dir_base``, ``heap_base`` and ``heap_size`` are used; ``heap_base``
       must be a multiple of 16 bytes
   * - ``timestamp_i``
     - in
     - 28 bits
     - sampled when a group's first LU is taken
   * - ``upd_lu_valid_i``, ``upd_lu_ready_o``, ``upd_lu_i``
     - in
     - ``thb_upd_lu_t``
     - LB groups in LPN order, ``last`` on the final LU of each group
   * - ``excl_req_valid_o``, ``excl_req_ready_i``, ``excl_req_lbn_o``
     - out
     - LBN
     - exclusive lock request, one per group
   * - ``excl_gnt_i``
     - in
     - pulse
     - grant, one per request, in request order
   * - ``excl_rel_valid_o``, ``excl_rel_lbn_o``
     - out
     - LBN
     - release, a one-cycle pulse with no ready
   * - ``commit_valid_o``, ``commit_ready_i``, ``commit_o``
     - out
     - ``thb_commit_t``
     - one per host LU, in group order
   * - ``alloc_req_valid_o``, ``alloc_req_ready_i``, ``alloc_class_o``
     - out
     - size class
     - one allocation per group that gets as far as its copy
   * - ``alloc_rsp_valid_i``, ``alloc_rsp_i``
     - in
     - ``thb_heap_alloc_rsp_t``
     - no ready; ``ok`` 0 means the heap is exhausted
   * - ``free_valid_o``, ``free_ready_i``, ``free_o``
     - out
     - ``thb_heap_free_t``
     - the old copy after a commit, or the new copy after a failure
   * - ``blk_op_valid_o``, ``blk_op_ready_i``, ``blk_op_o``
     - out
     - ``thb_blk_op_t``
     - ``BlkInvalidate`` and ``BlkCommitted`` only, source ``BlkSrcUpdate``
   * - ``cache_req_valid_o``, ``cache_req_ready_i``, ``cache_req_o``
     - out
     - ``thb_cache_req_t``
     - client ``ClientUpdate``: line reads, masked and full-line writes, CAS
   * - ``cache_rsp_valid_i``, ``cache_rsp_i``
     - in
     - ``thb_cache_rsp_t``
     - responses, in any order, no ready
   * - ``idle_o``
     - out
     - 1 bit
     - high while no group is inside the engine (taken and not finished) and
       no free waits for the heap
   * - ``events_o``
     - out
     - ``thb_event_t``
     - ``write_done``, ``desc_err`` and ``mem_err`` pulses; every other field
       is 0
   * - ``clk_en_o``
     - out
     - 1 bit
     - the engine's clock enable one cycle late, for the activity counter

``upd_lu_ready_o`` is high while the engine has no group or is taking one, so
the next group waits on the port until the current one has released its lock.
It also needs an LU on the port in the cycle before, or an LU taken in the cycle
before that was not its group's last (see `Clock gating`_). An LU that arrives
at an idle engine is therefore taken one cycle later, and the LUs of a group
that arrive back to back are taken one per cycle.

Operation
---------

A group goes through these steps. The cache request id tells the responses
apart: 0 for the directory read, 1 for a write, 2 for the CAS, and bit 7 set
with the line number for a line of the old copy.

#. Take. LUs are stored in a 64-entry group buffer as they arrive. The first
   LU sets the LBN, the stream and the timestamp and raises ``excl_req``.
#. Lock. The engine waits for ``excl_gnt_i`` and for the group's last LU.
   The directory entry's address is formed from the stored LBN, which keeps
   ``upd_lu_i`` off the address adder.
#. Directory. One ``CacheRead`` of the line holding ``DIR_BASE + 4 * LBN``,
   queued in the cycle the engine sees the grant. A scrub group with a nonzero ``scrub_dir`` stops here when the entry
   differs from it (below). A scrub group with ``scrub_dir`` 0 skips the
   check and goes on like a GC group.
#. Fetch and decode. The entry is checked and the old copy's address formed
   in the cycle the engine takes the directory response, and the first line of
   the old copy is read in the next cycle. When the header comes in, the lines it can
   cover are read (every stored map taken at its plain size, at most the
   class), and the map-header word then gives exactly the lines the copy
   covers. Lines are decoded in order as soon as each one is there (see
   `Run-length entries`_), and a line that arrives while the decoder waits for
   it goes straight into its window. An entry of 0 is decoded as am all zeros
   and one NULL run.
#. Walk. Once the four old maps are final, every touched position is
   translated against the old copy, and am, sm and cm1 are patched there (see
   `Walk`_). The ppa is still being decoded. A translation whose entry is not
   in the old ppa RAM yet holds the walk until it is.
#. Canonical form and size, side by side. The block part is dropped when am
   has no one left, and the block form is taken when its conditions hold.
   Meanwhile each map is sized in all eight forms at once, 256 positions a
   cycle, and the smallest is chosen. cm0 is sized as the old copy has it, and
   again when the canonical form changes it. The header, the size and the class
   follow.
#. Allocate. One request of the class, raised in the cycle the sizes are
   done. The engine waits for the response, while the request itself waits
   for the heap's ready on the free clock.
#. Write. The copy goes out line by line: ``CacheWriteFull`` for every line of
   a block of 64 bytes or more (such blocks cover whole lines), and
   ``CacheWriteMask`` with the block's own bytes for the 16 and 32 byte classes,
   whose lines are shared with neighbours. Bytes of the block past the end of
   the descriptor in its last line are written as zero, and lines of the
   block past that line are not written. Reads of the old copy that are still
   due go ahead of the writer's lines on the cache port, and the writer reads
   an old row only once the decoder has written it. The engine waits for every
   write's response, and for every line of the old copy.
#. CAS. ``CacheCas`` on the directory entry, expecting the entry read in step 3
   (``scrub_dir`` for a scrub group with a nonzero ``scrub_dir``), with the
   new offset. It is queued in the cycle the engine finds every write
   answered.
#. Free. The old copy (offset and class from its header) after a commit; the
   new copy when the group failed after its allocation. The request is raised
   in the cycle the CAS answer is taken and waits for the heap's ready on the
   free clock while the finish goes on. The next group's free waits until it
   has gone.
#. Finish. The block-table counts and the host commits, one LU per cycle (see
   `Block-table counts and commits`_).
#. Release. ``excl_rel`` for the LB, in the last cycle of the finish. The
   release comes after the transfer of the group's last commit and last
   block-table operation.

Walk
----

The walk sees the group as a sorted list of positions. For each LU ``k`` at
position ``p`` it sends three kinds of translation down a six-stage pipeline:

* ``p - 1`` when it is not an LU position and not just after the previous LU
  (it gives the state before a stretch of LUs);
* ``p`` itself (the old location, for the source check of GC and scrub and for
  the invalidation of the old PB);
* ``p + 1`` when the next LU is not at ``p + 1`` (it gives the state after the
  stretch).

The pipeline is the lookup's translation applied to the old maps held in flops:
masked popcounts and last-one searches over 64-bit groups, the ppa entry read,
and the 40-bit add in a stage of its own. It issues one position per cycle,
and the walk side takes one translated position per cycle in position order.
The ppa entry is read in the fourth stage. While the decoder has not written
that entry yet, the first three stages and the issue side hold, and the later
stages run on with a gap, so a group waits only for the entries it needs.

For every position that the group changes it decides, as the specification's
rules say, whether the position starts a run (``sm``), whether it starts a new
PU (``cm1``), and which ppa entry it owns:

* an applied LU: am becomes 0, and the run start comes from its predecessor,
  which is either the LU before it or the translated position ``p - 1``;
* the first unwritten page-mapped position after an applied LU: it starts a
  run again, with its old location and slot as the entry, unless it follows the
  LU, in which case it joins the LU's run and its old entry (if it had one) is
  dropped.

Between two unwritten neighbours the old sm and cm1 bits are kept, which is
the specification's rule whenever the old copy is in canonical form. A
relocation that does not apply leaves its position unchanged.

The new ppa is written as a list of operations, one for each changed position
that starts a run or covers an old run start: copy old entries up to an index,
append an entry, and go on from a later old index. A final operation copies the
rest. The list has at most ``2 * 64 + 1`` entries, and neither the walk nor the
canonical-form step ever copies the ppa itself. The writer reads the old
entries as it goes.

Run-length entries
------------------

Both sides handle up to four entries of a run-length map per cycle, and a
long run costs no more than a short one.

The decoder takes four entries at once when all four lie in the first line of
its window, and one entry otherwise. The lanes add their lengths in
turn, and no lane after the one that reaches position 1,024 is taken, so the
next map's bits are never read as entries. The runs found in a cycle
are ORed into their map one cycle later, to keep the adds and the 1,024-bit
masks apart. Every map is read at least two cycles after its last entry.

The writer looks at the aligned block of 16 positions that holds its position.
Up to four entries that end inside the block go out in a cycle, and a run that
leaves the block ends the cycle at the first change past the block. The
changes of the map are worked out per block from the held map (whether a block
holds one, and its first and last), so the position only selects. The changes
of its own block past its offset are counted, which gives the ends of all four
lanes at once, and the first change past the block comes from a search over
the 64 block flags. For example, with a map of 300 ones, one zero and 723 ones
at k = 7, the first cycle writes the entry of 256 ones, the second the 44 ones
up to position 300, the third the zero at 300 and the 256 ones from 301, and
two more cycles the last 467 ones.

Several lanes are used only when the width k is 3 or more, so an entry inside
a block is never cut at ``2^(k+1)``. At k = 1 and 2 the writer takes one entry
per cycle. For a run-length map the writer also holds the current map in
flops, loaded one cycle after it moves to the next map. Plain maps are taken
from the new maps directly.

The ppa moves a pair of RAM rows at a time. The decoder takes sixteen entries
(688 bits) from its window and writes the even and odd row in the same cycle,
and the writer copies up to the end of the two rows it has read. A pair is
more than a line, so both keep up with the cache port.

Block-table counts and commits
------------------------------

After the CAS (or the failure) the group buffer is read back one LU per cycle
with its walk outcome:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - LU
     - Operations
   * - every LU of the group
     - ``BlkCommitted`` on the PB of its new location
   * - applied, group committed, old location mapped
     - ``BlkInvalidate`` on the PB of the old location (block part or run)
   * - not applied, or the group failed or was aborted
     - ``BlkInvalidate`` on the PB of its new location
   * - host LU
     - ``commit`` with the tag, ``RspOk`` with the new PUA and slot, or the
       group's error status with PUA and slot 0

Counts are merged while consecutive LUs name the same PB, so a group of 64 LUs
in one PB sends one ``BlkCommitted`` of count 64. When both counts must be sent
for one LU, the invalidation goes first.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - Array
     - Shape
     - Built from
   * - group buffer
     - 64 x 102 bits (tag, position, new and source location)
     - ``thb_ram_1r1w``, two fakeregfile_64x64
   * - positions
     - 64 x 10 bits
     - flops, read by the walk's issue side every cycle
   * - old line buffer
     - 128 lines of 512 bits
     - ``thb_ram_1r1w``, eight fakeregfile_128x64
   * - old maps am, cm0, sm, cm1
     - 4 x 1,024 bits
     - flops
   * - decoded runs, one cycle late
     - 1,024 bits
     - flops
   * - new maps am, sm, cm1
     - 3 x 1,024 bits
     - flops
   * - writer's current map
     - 1,024 bits
     - flops
   * - decoder's window, writer's packer
     - 2 x 4 lines of 512 bits
     - flops
   * - old ppa
     - 128 rows of eight 43-bit entries, even and odd rows in two banks
     - ``thb_update_ppa``, two ``thb_ram_1r1w`` of six fakeregfile_64x64 each
   * - ppa operations
     - 130 x 66 bits
     - ``thb_ram_1r1w``, four fakeregfile_128x64
   * - walk outcomes
     - 64 x 32 bits
     - ``thb_ram_1r1w`` (flops at this size)
   * - cache request queue
     - 2 x 689 bits
     - flops
   * - block-table and commit queues
     - 2 x 112 and 2 x 53 bits
     - flops
   * - cache response register
     - 523 bits
     - flops on the free clock

The maps sit in flops because the translation pipeline reads all 1,024 bits of
three of them every cycle for its masked popcounts, the canonical-form step
counts over whole maps, and the sizers and the writer read up to 512 bits of
any map at any offset. The old line buffer is needed because lines of the old
copy can come back from the cache in any order, while the decode reads them in
order. It has a read and a write port, so the decoder's window refills while
the fetched lines are still arriving. The decoder's window holds four lines. A
field starts in the first, a pair of ppa rows can reach into the third, and
the fourth is read ahead, so a page-mapped copy is decoded at the rate its lines
arrive. The window gives up one or two lines in a cycle. The writer's packer
holds four lines for the same reason. With three, a pair of rows would fit
only four cycles in five.

The descriptor cache's word order is kept throughout: a field taken by the bit
reader or appended by the bit packer starts at the current bit of its window,
so a descriptor can start at any 16-byte granule of a line.

Timing and cost per group
-------------------------

The figures are measured with the unit testbench (``make test-update``, run
``perf``, printed in ``$(BUILD)/vupdate/logs/perf.1.log``), with the descriptor
cached and no backpressure, from the first LU's transfer to the release or the
last commit, whichever is later.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Case
     - Cycles per group
     - Enabled
   * - one LU into a cached block-form descriptor
     - 86
     -
   * - 64 sequential LUs into a cached block-form descriptor
     - 279
     -
   * - one random LU into a cached page-mapped descriptor (8 KiB class)
     - 334
     - 305
   * - one random LU into a cached LB of the mixed trace, 35% of its LUs
       overwritten (about 18,500 bits, 36 lines)
     - 142
     - 112
   * - back-to-back single-LU groups
     - 103
     -

The run also prints where the cycles of the last two page-mapped cases go,
per state of the sequencer, the decoder and the writer, with the engine's and
the cache's enable. For the mixed-trace case the lock and the directory take
3 enabled cycles, the first line and the header 2, the maps and the rest of the
lines until the walk starts 19, the walk 21 (most of it waiting for the entry
it needs), the canonical form, the sizes and the allocation 9, the writer 51
and the CAS, the finish and the release 7. Almost every one of these cycles
takes or sends a line, a request or a response, or moves the decoder, the walk
or the writer. What is left of the waits (the lock, four cache round trips and
the allocation, about 29 cycles) already runs with the clock off.

The cost of a group is about the sum of:

* one cycle per LU for the take (the port's rate);
* four round trips to the cache for the directory, the first line, the CAS and
  the last write (seven or eight cycles each on a hit, six for the last
  write);
* one cycle per line of the old copy, or more where the decoder needs longer:
  one cycle per field, a field being the header, bp1, the map-header word, 512
  bits of a plain map, up to four run-length entries or sixteen ppa entries;
* for the walk, one cycle per translated position (at most three per LU) plus
  six of pipeline depth, counted from the later of the old maps and the ppa
  entries it needs;
* seven cycles for the sizes (256 positions a cycle), beside the five of the
  canonical form;
* one cycle per line of the new copy, or more where the writer needs longer:
  one cycle per field, as for the old one, where the run-length entries of a
  cycle end in one block of 16 positions or leave it (see `Run-length
  entries`_), a copy of old ppa entries moves up to sixteen a cycle (the rest
  of two RAM rows), and each op of the list costs one cycle more for its entry;
* one cycle per LU for the counts and commits.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - a GC or scrub LU whose position no longer resolves to its source
     - not applied, its new copy is invalidated, its position keeps its old
       state
   * - a GC group none of whose LUs applies
     - the descriptor is rewritten with the same content and a new timestamp
   * - a scrub group whose directory entry differs from its nonzero
       ``scrub_dir``
     - aborted before the fetch: no allocation, every copy invalidated, no
       event
   * - a scrub CAS that fails (nonzero ``scrub_dir``)
     - aborted: the new copy is freed and every copy invalidated
   * - a host, GC or ``scrub_dir`` 0 scrub CAS that fails
     - cannot happen while the lock is held; an assertion checks it
   * - the next group's LUs while a group is inside
     - wait on ``upd_lu``

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - error status on the directory read or a line of the old copy
     - ``RspErrMem``, ``mem_err``
   * - corrupt old copy (below) or its start plus 16 bytes beyond the heap
     - ``RspErrDesc``, ``desc_err``
   * - ``alloc_rsp_i.ok`` = 0
     - ``RspErrHeap`` (the heap raises ``heap_exhausted``)
   * - error status on a write or on the CAS
     - ``RspErrMem``, ``mem_err``, the new copy is freed

A failed group keeps the old mapping (no CAS), sends its error status to every
host tag, and invalidates every new copy. The engine waits for every response
it is owed before it moves on, so no late response reaches the next group.

Lines of the old copy are still arriving while the walk, the canonical form,
the sizing, the allocation and the writer run, so an error on one of them can
come during any of these steps. The group then stops the step (an allocation
request already made is completed first), waits for every response it is owed,
frees the new copy if it has one and fails with ``RspErrMem``, as it would
have in the fetch.

The old copy is corrupt when its lbn differs from the group's LB, its size
class is above 9, SM is set without AM, num_ppa is not 0 without AM, a stored
map's header byte has width 0 with a length or a width with length 0, its size
from the header exceeds its class, a run-length map passes position 1,023
inside an entry or ends its stored words before position 1,023, or a
translated position fails a check of "Corrupt descriptors" (no one in cm0 or sm
at or before it, an offset sum of m without BP1, a NULL pointer in the block
part, ``r > num_ppa``, a slot above 7).

Clock gating
------------

The clock gate sits next to the root of the clock tree, about 70 ps in at the
slow corner, while the ports are timed from a leaf about 500 ps in, so the gate
needs its enable about 430 ps before a flop would need the same signal. We therefore build the enable from
flops only, and no port reaches it through logic. Every input that ends a wait
is registered first, and every request waits for its ready in a register on the
free clock:

.. list-table::
   :header-rows: 1
   :widths: 34 42 24

   * - Port
     - Register
     - Added to the wait
   * - ``cache_rsp_valid_i``, ``cache_rsp_i``
     - response register on the free clock, taken by the engine a cycle later
     - one cycle per round trip
   * - ``alloc_rsp_valid_i``, ``alloc_rsp_i``
     - response register on the free clock
     - one cycle
   * - ``excl_gnt_i``
     - one flop on the free clock
     - one cycle
   * - ``upd_lu_valid_i``
     - one flop on the free clock that enables the cycle of the take
     - one cycle for a group that arrives at an idle engine
   * - ``cache_req_ready_i``, ``blk_op_ready_i``, ``commit_ready_i``
     - two-entry queues, written on the gated clock, with their pointers on the
       free clock
     - none
   * - ``alloc_req_ready_i``, ``free_ready_i``, ``excl_req_ready_i``
     - the request's valid on the free clock
     - none
   * - ``cfg_i``
     - ``dir_base``, ``heap_base`` and ``heap_size`` on the free clock
     - none

The enable is high on a cycle when a state has work, when one of the registered
inputs holds a cache response other than a write's, an allocation response or a
grant, and when ``upd_lu_ready_o`` is high. From the fetch to the writer, a line
read to issue with room in the request queue and a decoder that can move count
as work in every state, and in the fetch so do maps that are decoded. In the
writer a field that still fits into the window counts as work while the request
queue is full. The finish counts as work while it can step or drain, which
needs only room in its queues. Waiting for the lock, a cache response, a line,
the heap or room in a queue holds with the clock off.

The registers add a cycle to each wait that a port ends: the first LU of a
group that finds the engine idle, the grant, the directory read, the first line
of the old copy, the allocation and the CAS. A registered response can go
through an adder in the cycle it is taken, which the port's budget did not
allow, so we take most of these cycles back in the steps around them:

* the directory read is queued in the cycle the grant is seen, with the
  address straight from the adder;
* the old copy's address, its bounds and the scrub check are formed in the
  cycle the directory response is taken;
* the new block's place is formed and the writer starts in the cycle the
  allocation response is taken, and the allocation itself is raised in the
  cycle the sizes are done;
* the CAS is queued in the cycle the last write is found answered, and the
  free is raised and the finish started in the cycle its answer is taken;
* the lock is released in the last cycle of the finish.

Counted from the first LU's transfer, a group of the perf run takes no more
cycles for the registers than it would with the ports in the enable (see
`Timing and cost per group`_). A group that finds the engine idle waits one
cycle more on the port for its first LU. Write answers only count down the
outstanding requests and record an error, both on the free clock, so they are
taken straight from the port and the last write costs nothing extra. A
registered response that is not a write's keeps the engine from counting as
quiet until it has been taken.

The queues keep a stream of requests at one per cycle. While the cache takes a
request, the next one is already in the queue, and the engine sees the freed
entry a cycle later and fills it. After an LU that is not its group's last, the
engine enables the next cycle for the next LU, so LUs that come back to back
are taken one per cycle, and a gap inside a group costs one enabled cycle with
nothing to take.

A few other registers run on the free clock: the configuration, the lock
request, the count of outstanding cache requests, the write error and the
write-done event, which follows the commit's transfer. Entries of a queue and
the free request are written only in an enabled cycle, and an assertion in
each queue checks that no push is due while the clock is off. Everything else,
the clock gate aside, runs on the gated clock. The configuration register could run on the gated clock as well,
because the configuration is locked while the block is enabled, but its value
would then depend on when the engine last ran, which the bounded CAS proof
(``formal/README.rst``) could not get through within its time limit.

Synthesis
---------

``make synth-update`` synthesizes the unit alone at the ASAP7 slow corner. The
estimate meets the 1,876 ps clock with 72 ps to spare, with about 276,000
cells (31,300 of them flops), 43,200 um2 of area with the macros and 26 macros
(twelve fakeregfile_128x64 and fourteen fakeregfile_64x64). The clock gate's
enable has 366 ps at ideal clocks, on a path from the decoder's flops. The
latest path runs in the writer, from its run-length position into the field
register, and the next ones in the decoder and the translation step.

Limits
------

A group holds at most 64 LUs (one batch); an assertion checks it, along with
LPN order, one LB and one stream per group.

Groups do not overlap. The next group's LUs wait on ``upd_lu`` until the
current group has released its lock, so its lock request, directory read and
fetch start only then.

A run-length map of many short runs still costs up to about 90 cycles on each
side, and up to about 330 to write at k = 1 or 2, where the writer takes one
entry per cycle.
