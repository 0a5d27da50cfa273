Architecture
============

Thuban-FTL translates 4 KiB logical units (LUs) of a compressed archive SSD to
physical units (PUs) on flash. Every logical block (LB) of m = 1,024 LUs has one
variable-length descriptor in DRAM, found through a directory of 32-bit heap
offsets, and lookups decode it by rank and select. Host writes are batched,
sorted by LPN, packed into open flash blocks and committed into new copies of
the descriptors. Garbage collection, scrubbing and checkpoint recovery run in
hardware. Everything runs on one 533 MHz clock with one active-low asynchronous
reset.

The descriptor format and translation are in :doc:`descriptor`, the ports and
their rules in :doc:`interface`, and the register map in :doc:`registers`. The
README lists which units are built today.

Sizes
-----

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Value
   * - LUs per LB, PUs per physical block (PB)
     - 1,024
   * - LPN
     - 40 bits, LBN in bits 39:10, position in 9:0
   * - PU address (PUA)
     - 40 bits, PB in bits 39:10, unit in 9:0, all ones is NULL
   * - LUs per PU
     - at most 8 (slot, 3 bits)
   * - compressed size
     - 1 to 4,096 bytes, 4,096 meaning stored uncompressed
   * - timestamp
     - 28 bits of prescaler ticks
   * - directory entry
     - 32-bit heap offset in 16-byte granules, 0 for no descriptor
   * - heap size classes
     - 16 B << c for c = 0 to 9, each block aligned to its size
   * - tags
     - 64 host tags, 16 background lookup IDs
   * - descriptor cache
     - 256 KiB, 8 ways, 64-byte lines, 512 sets, 32 MSHRs

Units
-----

.. code-block:: text

           translation  sizes                       APB    irq
                |         |                          |      |
           +----v---------v----+              +------v------+
           |     front end     |              | register    |
           | tags, lock table  |              | unit        |
           +--+-------------+--+              +-------------+
              |             |  host LUs
     lookups  |             +--------------> write packer ----> flash command
              v                              update engine        unit
         lookup engine     GC, scrub  ---->  heap allocator      <---> flash
              |            checkpoint        block table
              v                 |                 |
         +----+-----------------+-----------------+----+
         |        descriptor cache (client arbiter)    |
         +---------------------+-----------------------+
                               |
                          AXI4 master  <---> DRAM

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - Job
   * - front end
     - tag table, lock table, request ordering, responses and releases
   * - lookup engine
     - 16 lookup contexts sharing one rank/select pipeline; plain and
       run-length maps
   * - descriptor cache
     - directory, descriptors, heap free lists and block table all live behind
       it; write-back, SECDED per line, hits under misses
   * - AXI4 master
     - line fills, write-backs, write-back buffer, error responses
   * - update engine
     - applies a sorted LU group to one LB, re-encodes its maps, allocates,
       writes the new copy, commits by CAS, frees the old copy
   * - heap allocator
     - size-class free lists in DRAM with on-chip head caches, splitting and
       buddy merging
   * - write packer
     - batches of up to 64 LUs per stream (host, GC, scrub), sort by LPN,
       packing, OOB records, program commands, open blocks
   * - block table
     - maxpgs, curpgs and state per PB in DRAM, 1,024 bucket lists, free pool,
       GC threshold and reserve
   * - GC engine
     - victim scan, validity lookups, relocation, erase fence, erase
   * - scrub engine
     - token-rate scan for cold fragmented LBs, rewrite in block form, CAS
       commit
   * - checkpoint and recovery
     - quiesce, flush, image to flash, first-unit scan, sort, ordered replay
   * - flash command unit
     - command queue to the channel sequencers, command IDs, completions
   * - register unit
     - APB registers, counters, interrupts, DRAM region configuration

The common library holds the FIFO, skid buffer, round-robin arbiter, SECDED
encoder and decoder, RAM wrappers, clock gate, test mux and reset synchronizer
(:doc:`common`).

Lookup flow
-----------

A lookup enters the front end, which checks the tag and the LBN and queues the
lookup on its LB's lock-table entry. It is granted a shared lock once no
uncommitted write marker and no exclusive request is ahead of it, and is then
handed to a free lookup context. The context reads the directory entry, then
the header line, then all the map lines it needs at once (the am line holding p
and the prefix lines of cm0, or of sm and cm1), then the ppa line. Each map line
passes once through the rank/select pipeline, which accumulates the rank and the
last one at or before p. The context releases the lock after its last descriptor
read and the response returns through the front end. The tag stays in use until
the command engine releases it after its flash read. Details are in
:doc:`lookup` and :doc:`frontend`.

Write and commit flow
---------------------

A write places a marker in its LB's lock queue. When its compressed size
arrives, the LU joins the host batch. A batch closes at 64 LUs, when a lookup
waits on one of its markers, on an idle timeout, or for a checkpoint. The packer
sorts it by LPN and packs LUs of the batch into shared PUs whenever they fit
whole, across runs and LBs. When the programs complete, the update engine
commits the batch one LB group at a time. For each group it takes the exclusive
lock, reads the directory entry and the old descriptor, applies the group,
computes the new maps and their sizes, allocates, writes the new copy, swaps the
directory entry by CAS, frees the old copy, sends curpgs decrements for the
replaced locations, and releases the lock. Lines that the new copy covers whole
are written without a fill. The 16 and 32 byte classes always use masked
writes, because their neighbours share the line. The commit's cost follows the
descriptor's size in lines and the number of runs changed.

Ordering and ownership
----------------------

Each active LB has one lock-table entry with a FIFO of lookups and write
markers, a count of active readers and an exclusive flag. A host lookup is
granted when no uncommitted marker is ahead of it and no exclusive request is
held or waiting ahead of it. An exclusive request is granted when no reader is
active and no other exclusive is held, whatever markers are queued, so markers
gate only the lookups behind them. Sizes that arrive out of order, or a rewrite
of one LPN, therefore cannot wedge the batch order. A second write to an LPN
with an uncommitted write waits until that write commits, so a batch never
holds one LPN twice. GC and scrub lookups skip markers and exclude only the
exclusive holder; their relocation conditions catch the races.

A freed descriptor is never in use, because lookups read the directory only
after their grant and hold the lock until their last descriptor read. The scrub
pin covers the one reader that holds no lock.

Host batches of one stream commit in order, and writes are acknowledged only
after their program and commit, so a lookup never returns a PU that was not
programmed. Host allocation stops at a free-pool reserve. The reserve belongs
to GC and is sized for a victim's survivors, so GC can always finish the
victim it has started. A running scrub that would need a PB from the reserve is
aborted and its copies count as invalid.

As built, the PBs GC holds open or as its spare count against the reserve,
and a PB that replaces one left after a program failure comes from it. The
plan's rule let GC park the last free PB as its spare while the host waited
at the reserve, and left a stream whose program failed at the reserve with no
PB for the retry while GC waited for that stream at its fence. Format refuses
a reserve too small for this. GC skips PBs on the fullest bucket list, which
would free nothing, and a drive with nothing else to collect answers writes
with ``RspErrFull`` rather than leave them waiting (:doc:`interface`).

GC
--

When the free pool falls below the GC threshold, the victim is the head of the
lowest non-empty bucket. The bucket index ``ceil(m * curpgs / maxpgs)`` runs
from 0 to m and comes from a multi-cycle divider, and a PB sits on list
``max(index, 1) - 1``, so a full PB does not wrap to list 0. A PB joins the lists
only when it is closed and none of its programmed units waits for a commit. The
engine reads the OOB of every programmed PU, looks each LU up without waiting
for write markers, and sends LUs that still resolve to the victim into the GC
stream as conditional relocations. The update engine applies a relocation only
if the LU still resolves to its source.

The victim is erased when all its relocations are resolved, every lookup tag
that had been granted its lock at that moment has been released, and every
issued scrub copy that reads the victim has completed. Lookups granted later
read the new mapping, so a lookup waiting behind a stalled host write does not
hold up the erase (which could otherwise deadlock with the write waiting for the
free PB that the erase makes). Scrub copies from the victim that are not yet
issued are cancelled, because a copy read after the erase would program garbage
under a valid OOB record.

Scrub
-----

A token arrives every scrub period. With a token and a free pool at or above
the GC threshold, the engine scans LBs from a cursor (a bounded number per
token) for an LB whose descriptor age and page-mapped count reach their
thresholds. It looks up all 1,024 LUs, reads the source OOBs for the sizes
(the OOB's end offset gives the last LU's size), and writes the LB in LPN order
on the scrub stream, starting on a new PU. Each LU commits through the update
engine as a conditional relocation, like a GC copy, and once the whole LB has
been rewritten the update engine's canonical form gives the block-form
descriptor.

We changed two things from the plan, with reasons given in :doc:`write_path`.
The plan committed a scrubbed LB by one compare-and-swap against the
directory entry recorded at the start, with the old heap block pinned. The
update engine takes groups of at most 64 LUs, so an LB is 16 groups, and the
first group's commit would defeat the next group's compare. Scrub therefore
commits per LU, which keeps a host write's version the same way, and the pin is
not used. And instead of aborting a scrub that would need a PB from the
reserve, the engine starts an LB only when the scrub stream already holds a
spare PB and has nothing left to program, so an LB never needs a further PB.

Heap allocator
--------------

Size classes run from 16 B to 8 KiB, with free lists in DRAM and head caches on
chip. A request takes the head of its class. When that list is empty the
allocator splits the smallest larger free block, and a freed block merges with
its free buddy. The buddy state (one bit per buddy pair) lives in DRAM behind
the cache and is part of the checkpoint. Without splitting and merging, space
freed in one class could never serve another: after large page-mapped
descriptors were scrubbed back to block form, first writes to new LBs failed as
heap exhausted with most of the heap free. Scrub commits each LU as a
conditional relocation, so no reader outside the lock table holds a freed
offset, and the heap needs no pin (:doc:`heap`).

Checkpoint and recovery
-----------------------

A checkpoint holds the write path at a quiet point: no program in flight, no
group in the update engine, no erase in flight and no block-table operation
waiting. Lookups go on, and a host batch stalled on free space does not hold
it up, because it has no program in flight. The checkpoint then spills the
allocator's head caches, flushes the cache, and programs the directory, heap,
allocator metadata and block table from DRAM into PBs it takes from the free
pool, so the image wears like the data. Its commit record goes last, as two
copies appended to a log in four fixed anchor PBs, and names the first image
PB, whose units chain to the rest. The record holds, per stream, the program
sequence number and PB serial of the oldest unit not yet committed, across
every PB of that stream. Writes resume after the record, since the copy reads
DRAM while it programs. Once the record has committed, the previous image's
PBs are erased and go back to the pool. The pool keeps the PBs of one image
and a spare beyond GC's reserve, so a checkpoint that GC asks for always finds
them, and an anchor PB takes 512 records between erases.

Serials of PB grants are counted per stream. Each checkpoint gives every stream
a floor, the serial of its oldest PB still needed for replay. GC sets every
emptied victim aside and erases it only after a checkpoint taken after that
has committed, asking for one per batch of victims. This covers the PBs
programmed since the checkpoint (DR6), a closed PB holding units that were
uncommitted at it (DR5), and a victim that the image still maps when a
relocation group is dropped at the replay.

Recovery finds the newest record in the anchor log, failing rather than
falling back past unreadable units that could hold a newer one, loads the image
from the PBs it names, reads the first unit of every PB, returns the image PBs
of other checkpoints to the pool,
places each PB at or above its stream's floor into a DRAM array indexed by its
serial, and replays units from each stream's recorded start in
program-sequence order, merging the three streams, in the LB groups of the
batches they were written in. Host units replay
unconditionally; GC and scrub units only where the LU still resolves to their
recorded source. The block table rebuilds its free pool and bucket lists from
the loaded entries before the replay, the replay sends the operations the write
path would have sent, and a checkpoint follows. A reset during a checkpoint
leaves the newest record and its image intact. The binding details are in :doc:`write_path`,
and the units in :doc:`checkpoint` and :doc:`recovery`.

Memory system
-------------

The cache keeps the tags of all eight ways in one array read per access and then
reads only the hit way's data bank. Each of the 16 banks is two 256x256 macros
side by side, one 512-bit line per access, and every idle bank has its macro
enables low. SECDED check bits (11 per line) sit outside the data macros. The
cache accepts one request per cycle, serves hits under misses, merges a miss to
a line in flight into its MSHR, and serves a miss to a line in the write-back
buffer from the buffer. See :doc:`cache`.

Budgets
-------

On hits, a block-mapped lookup reads one to four lines and a page-mapped one up
to ten, about five on the mixed trace, against eight line slots per lookup at
the target of one lookup per 8 cycles. A run-length map of 128 entries takes 32
cycles in one decoder of four entries per cycle, so the engine has four lanes.
On misses, a lookup makes about four dependent misses of 80 + 20 cycles. At one
lookup per 32 cycles about 13 lookups and, by Little's law, about 22 line misses
are in flight, within 16 contexts and 32 MSHRs.

Long operations are pipelined for 1.876 ns at the ASAP7 slow corner, where a
32-bit add takes about 1.1 ns. The 1,024-bit popcount takes several stages and
the 40-bit PUA add has one of its own.

Power
-----

Every engine sits behind its own clock gate, enabled only on cycles when it has
work: an input to take, a valid pipeline stage, or a response due next cycle.
Work that only waits holds its state with the clock off. The AXI master raises a
wake to the cache one cycle before a fill returns, and the lookup engine takes
the cache's response valid straight into its enable. The update engine
registers the cache's and the heap's responses and the lock grant on the free
clock and wakes a cycle after they arrive, and its requests wait for their
readies in registers on the free clock, so a request waiting for its ready
costs no enabled cycles. The cache's fill request waits for the AXI master in
the same way. Timers (batch
timeout, scrub tokens, checkpoint period, timestamp), the front end's input
stage and the register unit are always clocked. The register unit counts each
engine's enabled cycles, which is how the 90% target at 5% load is measured.

At low load most of the update engine's enabled cycles are real work, and they
follow the size of the old and new descriptor copies it reads and writes. A
single overwrite of a page-mapped LB moves up to 1,024 ppa entries each way
(about 350 on the mixed trace), eight a cycle as the old copy is decoded and up
to sixteen a cycle as the new one is written.
