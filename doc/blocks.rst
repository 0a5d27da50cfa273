Block table and victim selector
===============================

The block table keeps one 32-byte entry per PB in DRAM, behind the descriptor
cache, and threads the same entries into 1,024 bucket lists and a free pool.
The unit counts LUs per PB, hands free PBs to the three write streams and to
the checkpoint unit, and gives GC the head of the lowest non-empty bucket list as its next victim and
the current ``curpgs`` of that victim while GC collects it. After recovery it
rebuilds the lists and the pool from the entries that the checkpoint image
left in DRAM.

Entry in DRAM
-------------

The entry of PB ``n`` is the 32 bytes at ``BLOCK_BASE + 32 * n``, so two
entries share a 64-byte line. ``BLOCK_BASE`` must be a multiple of 32. Words
are little-endian 32-bit words, word ``w`` at byte offset ``4 * w``. Bits not
listed are written 0.

.. list-table::
   :header-rows: 1
   :widths: 10 14 20 56

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 13:0
     - ``curpgs``
     - LUs of the PB still referenced
   * - 0
     - 29:16
     - ``maxpgs``
     - LUs programmed into the PB, 0 to 8,192
   * - 1
     - 13:0
     - ``pending``
     - programmed LUs whose commit has not been reported
   * - 1
     - 18:16
     - ``state``
     - 0 free, 1 open, 2 closed, 3 listed, 4 victim, 5 bad, 6 image, 7 aside
   * - 1
     - 29:20
     - ``bucket``
     - bucket list of a listed PB (also kept by a victim)
   * - 2
     - 31:0
     - ``serial``
     - bits 31:0 of the block-open serial given when the PB was last granted
   * - 5
     - 31:0
     - ``serial``
     - bits 63:32 of that serial
   * - 3
     - 29:0
     - ``prev``
     - previous PB in the bucket list or the free pool, all ones for none
   * - 4
     - 29:0
     - ``next``
     - next PB in the bucket list or the free pool, all ones for none
   * - 6 to 7
     -
     -
     - 0

For example, with ``BLOCK_BASE`` at ``0x1000_0000`` the entry of PB 5 starts at
byte ``0x1000_00A0``, in the upper half of line ``0x0040_0002``. Its ``curpgs``
is ``mem32[0x1000_00A0] & 0x3FFF`` and its ``maxpgs`` is
``(mem32[0x1000_00A0] >> 16) & 0x3FFF``.

The entries are written through the cache, so DRAM holds the current values
only after a flush-all. ``prev`` and ``next`` are meaningful only in the
listed and free states, and the ``prev`` of the pool's head may still name a
PB that has since been granted.

PB states
---------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - State
     - Meaning
   * - free
     - in the free pool, waiting to be granted
   * - open
     - granted to a stream, which programs it
   * - closed
     - no further programs, but some programmed LUs wait for their commit
   * - listed
     - closed with nothing pending, on bucket list ``bucket``
   * - victim
     - handed to GC, off every list, waiting for ``BlkErased`` or ``BlkBad``
   * - bad
     - out of allocation for good, with counts that still follow its LUs
   * - image
     - granted to the checkpoint unit and holding, or about to hold, part of
       a checkpoint image, off every list, waiting for ``BlkErased`` or
       ``BlkBad``
   * - aside
     - a victim that GC has emptied and set aside until a checkpoint commits,
       off every list and the pool, waiting for ``BlkErased`` or ``BlkBad``

Operations
----------

Each operation (``thb_blk_op_t``) changes one entry. The counts are 14-bit
and wrap, so a commit that overtakes its program from another source leaves
the same result once both are applied. The sources keep them in range.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Operation
     - Effect
   * - ``BlkProgrammed``
     - ``maxpgs``, ``curpgs`` and ``pending`` grow by ``count``
   * - ``BlkCommitted``
     - ``pending`` shrinks by ``count``. A closed PB whose ``pending`` reaches
       0 joins its bucket list.
   * - ``BlkInvalidate``
     - ``curpgs`` shrinks by ``count``. A listed PB moves to its new list.
   * - ``BlkClose``
     - an open PB becomes listed if nothing is pending, otherwise closed. A
       victim (parked by GC) becomes listed on list 1,023.
   * - ``BlkBad``
     - the PB becomes bad and leaves its list
   * - ``BlkErased``
     - counts cleared, state free, and the PB is appended to the free pool
   * - ``BlkFormat``
     - the entry is written whole (state free, counts and serial 0) without
       reading it, and the PB is appended to the free pool
   * - ``BlkFormatBad``
     - the entry is written whole as bad
   * - ``BlkAside``
     - a victim becomes an aside PB, with its bucket set to list 0
   * - ``BlkRecover``
     - the PB leaves its bucket list or the free pool and becomes open with
       counts 0 and the operation's ``serial``. The serial counter of the
       serial's stream becomes at least ``serial + 1``. A PB that is already
       open with that same serial keeps its counts, because the image counted
       its units programmed before the checkpoint.

The three count operations apply to open, closed, listed, victim and bad PBs.
``BlkClose`` applies to open and victim PBs, ``BlkAside`` to victim PBs,
``BlkBad`` to every state but bad, ``BlkErased`` to open, closed, listed,
victim, image and aside PBs, and ``BlkRecover`` to every state but bad and
aside (an image PB simply becomes open). Recovery never meets an aside PB,
because the rebuild lists every one of them first. An operation on a PB in any other
state changes nothing, and so does an operation whose PBN is not below
``PB_COUNT``, which is dropped at the intake, or whose code is above
``BlkAside``. The serial
counter still moves for a ``BlkRecover`` of a bad PB, because the serial was
handed out and must not be handed out again. For example, the packer
sends ``BlkClose`` for a PB after its ``BlkBad`` when a program fails, and the
PB stays bad. A ``BlkBad`` of a free PB marks its entry bad and takes it out
of the free count, but the PB stays linked in the pool until it reaches the
head, where the grant path drops it (a singly linked pool cannot unlink from
the middle).

A bad PB still holds LUs, and its counts go on following them. When a program
fails, the later programs of that PB already in flight complete after the
``BlkBad`` and send ``BlkProgrammed``, their commits follow, and writes and
GC's relocations invalidate the LUs left in it. A victim that GC retires after
an uncorrectable read sees the same invalidations. A count operation on a bad
PB writes only its counts. The PB stays off the bucket lists and the pool
whatever ``pending`` and ``curpgs`` reach, and is never granted or handed to
GC. For example, take a host PB with 20 LUs programmed and none committed yet,
whose next program fails while programs of 12 more LUs are in flight. It reads
``curpgs`` 32, ``maxpgs`` 32 and ``pending`` 32 once those programs complete,
``pending`` 0 once all 32 LUs are committed, and ``curpgs`` 0 once every one
of them has been overwritten.

The ``bad_block`` event counts PBs, not operations, and no other unit raises
it. It pulses once for a
``BlkBad`` that finds the PB in any state but bad, and once for every
``BlkFormatBad`` below ``PB_COUNT``. A ``BlkBad`` of a PB that is already bad
gives no pulse. When the two kinds meet in one cycle, the second pulse comes
in the next cycle.

Format must send ``BlkFormat`` or ``BlkFormatBad`` for PB 0 to
``PB_COUNT - 1`` strictly in PB order, one operation per PB, and the block
table relies on this in two places. The operation for PB 0 starts a new table:
the free pool, every bucket list and the serial counters are cleared, so any
PB formatted before it is lost from the pool. The entry in the lower half of
a line is written with a full-line write that zeros the upper half, which the
next PB then fills, so format needs no line fills. An operation for PB
``2k + 1`` taken before the one for PB ``2k`` would be wiped by it. Format
keeps this order itself although erases complete out of order (see
``doc/flash.rst``).

Bucket lists
------------

A listed PB sits on list ``max(ceil(1024 * curpgs / maxpgs), 1) - 1``. The
index runs from 0 to 1,024, so a full PB (index 1,024) goes to list 1,023 and
never wraps to list 0. A PB with ``curpgs`` 0 goes to list 0, and so does one
with ``maxpgs`` 0. Some values at ``maxpgs`` 8,000:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - ``curpgs``
     - index
     - list
   * - 0
     - 0
     - 0
   * - 1
     - 1
     - 0
   * - 4,000
     - 512
     - 511
   * - 7,999
     - 1,024
     - 1,023
   * - 8,000
     - 1,024
     - 1,023

The list comes from a radix-4 divider of five pipelined stages, each trying
one, two and three divisors at once, with a sixth stage that rounds up. It takes one operand pair per cycle.
``curpgs >= maxpgs`` is caught before the division and gives list 1,023, so
only quotients below 1,024 are divided.

The lists are doubly linked through ``prev`` and ``next`` of the entries. Their
heads are kept on chip in a 1,024 x 30 RAM (``thb_ram_1r1w``, eight
``fakeregfile_128x64`` macros). A PB joins a list at its head, so a list needs
no tail, and a move or removal changes at most the two neighbours' link words
and the head. Beside the heads sits an occupancy bitmap of 32 words of 32
bits with one summary bit per word. A list is non-empty exactly when its bit is
set, and the head RAM is read only then.

Free pool
---------

The free pool is a list through ``next`` and ``prev``, with its head, tail and
count in flops. Erased and formatted PBs are appended at the tail and PBs are
granted from the head, so a PB rests in the pool for as long as possible.
``free_count_o`` is the number of free PBs that can be granted. The streams
see fewer, because the pool keeps the PBs of the next checkpoint image:

.. code-block:: text

   need  = ckpt_need_i + 1 + gc_aside_i    (ckpt_need_i with cfg_i.ckpt_pbs 0)
   avail = max(free_count_o - need, 0)

The first PB beyond the image is the spare, the only kept PB that can be lent
(see `Image PBs`_). The second, kept only while GC holds set-aside PBs, is the
retry PB: GC uses up ``avail`` before it asks for the checkpoint that returns
them, and the spare and the retry PB then cover two image PBs lost to failed
programs before that checkpoint commits. ``ckpt_need_i`` and ``gc_aside_i``
are taken from the cycle before, because the count is registered: it feeds
the pool's rules, the victim fit and the drive-full rule, all of them deep. The checkpoint unit raises the count a
cycle early at the end of an attempt, so the table never keeps fewer PBs than
the next image needs, while a grant to the checkpoint lowers it a cycle late.

Only the checkpoint unit's grant draws on those kept PBs, apart from the one
PB that can be lent when nothing else is left (see `Image PBs`_). Every rule below
that counts the pool, or says "the pool holds N PBs", counts ``avail``.

A grant only follows ``next`` and leaves the new head's ``prev`` as it was.
The ``prev`` links are there for ``BlkRecover`` of a free PB, which unlinks
the PB at once like a move between bucket lists, comparing the PB with the
pool's head and tail flops rather than trusting its own ``prev``. Leaving the
PB linked in the pool until the grant path reaches it, as with ``BlkBad``,
would break the pool, because the reopened PB is soon closed and listed, and
the list's link write would cut the pool short behind it.

A stream asks for a PB by holding ``pb_req_valid_i[t]``. The reserve counts the
PBs that the GC stream holds, which the packer gives on ``gc_held_i`` (0 to
2), so a host or scrub request is served only while ``avail + gc_held_i >
RESERVE``, the pool holds two PBs and the pool holds more than GC's claim
(see `Victim selection`_). A GC request is served while the pool
holds two PBs, or any PB when GC holds none, so the last PB is kept for a
replacement unless GC has nothing to program into. GC holds none when
``gc_held_i`` is 0 and no GC grant was made in the previous cycle, because
``gc_held_i`` counts a grant one cycle late. These are served while the pool holds any
PB and, apart from GC's own, more than GC's claim:

* a request with ``pb_req_repl_i[t]`` high, which the packer raises for the
  first request after a program failure in the host or GC stream's open PB;
* one host request while ``full_o`` is high (see `Drive full`_).

GC's requests, its replacement included, are never held back by the claim.
A GC request while GC holds none, and the host request of a full period, may
also take a lent image PB (see `Image PBs`_).

While a host request waits, ``host_stall_o`` is high, and ``reserve_stall``
pulses once when such a wait begins. ``gc_needed_o`` is high while
``avail < GC_THRESHOLD`` or ``host_stall_o`` is high. ``gc_held_i`` is
one cycle late after a grant to GC, so a GC grant in the previous cycle counts
as one more PB held. For example, with ``RESERVE`` 4, a pool of 3 and GC holding its open PB
only, a host request waits (3 + 1 is not above 4), while a GC request or a
scrub replacement is served. At a pool of 1, GC's spare request waits while a
replacement is served.

While ``pb_hold_i`` is high (format or recovery runs) the streams' requests
are held off as during a rebuild. They stay valid and are served from the new
table once it falls, so nothing built before the format or the image load can
be handed to a stream that the packer has just cleared.

A grant reads the head's entry for its ``next`` link, writes the entry
as open with the new block-open serial, and then raises ``pb_req_ready_o[t]``
and ``pb_gnt_valid_o[t]`` together for one cycle with the PBN and serial on
``pb_gnt_o``. When several streams wait, GC goes first, then host, then scrub.

Serials are counted per stream. A grant to stream t carries ``{t, n}``, where
n is a 62-bit count of that stream's grants since format, so recovery can
place a stream's PBs in a dense array. ``serial_next_o[t]`` is the serial the
next grant to stream t will carry. For example, after format and two host
grants, ``serial_next_o`` reads ``0x0000_0000_0000_0002`` for the host,
``0x4000_0000_0000_0000`` for GC and ``0x8000_0000_0000_0000`` for scrub. The
count never wraps within the drive's life (:doc:`write_path`).

Image PBs
---------

The checkpoint unit is a fourth requester with a grant port of its own
(``ckpt_req_valid_i``, ``ckpt_req_ready_o``, ``ckpt_gnt_valid_o``, the PBN on
``pb_gnt_o``). Its request is served while the pool holds any PB, and ahead
of the three streams. The grant reads the head's entry for its ``next`` link
like any grant, writes the entry as an image PB (state 6, counts 0, the
serial left as it was), and moves no serial counter. An image PB stays off the
pool and the bucket lists until ``BlkErased`` returns it to the pool or
``BlkBad`` retires it. It is never a victim, and the count operations and
``BlkClose`` change nothing on it.

The pool also keeps the PBs of the next image, and ``ckpt_need_i`` (from the
checkpoint unit's ``pb_need_o``) gives how many. The checkpoint unit asks only
while ``ckpt_need_i`` is at least 1, so its grant lowers the pool and, a cycle
later, the kept PBs, and then leaves ``avail`` and GC's claim as they were. In
the cycle between, the streams see one PB fewer. Every other
rule counts ``avail`` (see `Free pool`_), while ``free_count_o`` itself still
counts every PB of the pool. For example, with
``RESERVE`` 4, ``ckpt_need_i`` 1, a pool of 5 and GC holding its open PB only,
``need`` is 2, ``avail`` is 3 and a host request waits (3 + 1 is not above
4), while the checkpoint unit's request is served down to an empty pool.

PBs that go bad can leave the pool at exactly the kept PBs with GC holding
none, for example after two program failures inside one victim, or after a
power loss that turns the PBs the streams held into data. No stream could
take a PB then. To keep GC going, the block table lends the spare while

.. code-block:: text

   free_count_o = ckpt_need_i + 1 = I + 1

and no PB was lent since a PB last joined the pool. ``I`` is
``cfg_i.ckpt_pbs``, so ``ckpt_need_i = I`` means that no checkpoint holds
grants, and with checkpoints off (``I`` 0) nothing is lent. Nothing is lent
while ``gc_aside_i`` is high either, because GC then asks for a checkpoint
that returns PBs, and the spare must stay for a retry of its image. A lend
never takes one of the ``I`` PBs of the next image. A victim collected into a
lent PB is set aside, and only a checkpoint that finds its ``I`` PBs brings it
back (:doc:`gc`, "Set-aside victims"). Only two requests may take the spare,
GC first:

* a GC request while GC holds no PB, which then has survivors of its victim
  and nothing to program them into;
* the host request of a full period (see `Drive full`_) while ``gc_busy_i``
  is low, so that the writes already taken are programmed when no victim
  fits. A victim in hand may be counting on the lent PB.

The lent grant is an ordinary stream grant. It lowers ``free_count_o`` to
``I`` and leaves ``avail`` at 0, so the next checkpoint still finds its
image. Every PB that joins the pool (``BlkErased``, ``BlkFormat``, the
rebuild) allows one more lend, so a lent PB that is lost, because a program in
it fails, the erase of its victim fails or a power loss turns it into data, is
replaced once the pool holds the spare again. Below the spare nothing is
lent. For example, with ``I`` 1, a pool of 2 and GC holding nothing, GC's
request takes the spare and GC relocates its victim's survivors into it and
sets the victim aside. The pool now keeps the retry PB too and has none left
for the streams, so GC asks for a checkpoint, which takes the pool's last PB,
commits and erases the previous image and the released victim, so the pool is
back at 2.

Victim selection
----------------

GC holds ``victim_req_valid_i``. Only lists 0 to 1,022 are searched, because a
PB on list 1,023 would free almost nothing (see `Drive full`_). The sequencer
finds the lowest set summary bit,
then the lowest set bit of that word, reads the list's head from the RAM, reads
the head's entry, makes its ``next`` the new head, clears that PB's ``prev``,
and writes the victim's state. It then raises ``victim_req_ready_o`` and
``victim_rsp_valid_o`` together for one cycle with the PB's ``curpgs``,
``maxpgs`` and serial on ``victim_o``. When every list is empty the answer
comes two cycles after the request with ``victim_found_o`` low, and so does
the answer when only list 1,023 holds PBs or the counts are lost (see
`Errors`_).

The victim must fit what GC can program into. The packer gives on
``gc_units_i`` the units left in the GC stream's open PB and spare, or 0 while
the stream holds an LU (0 to 2,048). The port is registered, and GC asks for
a victim only once the packer has taken its relocations, so the count holds
still while a victim is handed out. When the head's entry comes in, the
sequencer checks ``curpgs <= gc_units_i + 1024 * room``, where ``room`` is
``avail``, or 1 while a PB can be lent (see `Image PBs`_). A head that fails
the check is left on its list, untouched, and the request is answered with
``victim_found_o`` low in the cycle after the entry arrived. This refusal is
remembered for the drive-full rule until a victim is handed out or
``host_stall_o`` falls, unless ``ckpt_release_i`` was high with it. The
checkpoint unit raises ``ckpt_release_i`` while it erases the image it
replaced, and ``ckpt_need_i`` is back at the image size then, so ``avail`` is
low only for that release.

A victim that is handed out sets GC's claim, the PBs the pool keeps for it:
``need = ceil((curpgs - gc_units_i) / 1024)`` (0 when ``gc_units_i`` covers
``curpgs``), plus one when ``avail`` is above ``need``. The extra
PB covers a program failure in the GC stream. Each grant to GC lowers the claim by one down to 0, and the
claim is cleared while ``gc_busy_i`` is low. For example, with ``gc_units_i``
300 and ``avail`` 4, a victim with ``curpgs`` 1,500 needs 2 PBs and claims 3.
A host or scrub request is served once more, at ``avail`` 4, and then waits
with a host replacement until GC's grants lower the claim or its victim ends.
A victim with ``curpgs`` 4,500 would need 5 and is refused, and one with
``curpgs`` 4,300 needs all 4 and claims 4.

A victim is answered 16 cycles after the request when its entry is in the
cache, and 49 cycles after it with a 20-cycle DRAM on a miss (``make
test-blocks``, test ``perf``). Only closed PBs with nothing pending are ever on
a list, so a PB with programmed LUs waiting for their commit cannot become a
victim.

Drive full
----------

The host stream says on ``host_low_i`` that it holds fewer than 128 units to
program into. ``full_o`` rises one cycle after a cycle in which
``host_stall_o`` and ``host_low_i`` are high, GC's set-aside PBs do not hold
the rule off (below), and either GC is stuck, or ``gc_busy_i`` is low and
lists 0 to 1,022 are empty, GC is without gain, or a victim was refused
because it did not fit since ``host_stall_o`` rose. The ``drive_full`` event
pulses with it. While the counts are lost GC frees nothing and no checkpoint
can return set-aside PBs, so ``full_o`` then rises once ``host_stall_o`` and
``host_low_i`` are high, whatever GC holds. It falls one cycle after a host
request could be served by the usual rule or the hold applies, and it is
cleared by a format and by a rebuild. While it is high the host may take one
PB whatever the reserve, or a lent PB, so that the at
most 64 writes already taken can be programmed. A second host request in the
same full period waits as usual. The front end refuses new writes while ``full_o`` and
``host_low_i`` are both high.

Set-aside PBs are not free, so they count in neither ``free_count_o`` nor
``avail``. But a drive whose GC holds them is not full while a checkpoint can
still take its image, because the checkpoint that GC asks for returns them
(:doc:`gc`, "Set-aside victims"). The hold applies while ``gc_aside_i`` is
high and either ``free_count_o`` is at least ``ckpt_need_i`` or
``ckpt_release_i`` is high, since a release is returning PBs. The host then
waits for that checkpoint, also through a failed attempt and its retry delay,
instead of being answered ``RspErrFull``. Once failed image programs have
taken the pool below the image, the set-aside PBs cannot come back and the
rule applies as if GC held none. The hold does not apply while the counts are lost
either, because every checkpoint then fails.

GC is stuck when ``gc_busy_i`` is high, the pool is dry and no PB can be
lent. With checkpoints on GC erases nothing itself, so its victim then waits
for a PB that only a release could bring, and without the hold none is
coming. ``pool_dry_o`` is registered and high while checkpoints are on,
``avail`` is 0 and ``ckpt_release_i`` is low. GC reads it too and asks for a
checkpoint then.

GC is without gain after five steps in a row, taken while ``host_stall_o``
is high, none of which finds ``avail + gc_held_i`` risen above a reference
since the one before (or since the wait began). A step is a ``BlkErased``
from ``BlkSrcGc``, or the fall of ``ckpt_release_i``. With checkpoints on
GC's victims return in batches through the checkpoint's release, and each
erase of a batch would find the sum still below the level of the wait's
start, so the whole release counts as one step. The reference is the sum when ``host_stall_o`` rose, and it follows
the sum up whenever the sum rises. The count and the mark clear when
``host_stall_o`` falls. While the mark is set a victim request is answered
with ``victim_found_o`` low.

For example, with ``RESERVE`` 4, GC holding nothing and every listed PB on
list 1,023, the host fills its open PB to unit 896 while its spare request
waits at a pool of 4. ``full_o`` rises, the host takes one PB (pool 3) and its
next request waits. Writes overwrite LPNs of a listed PB, which drops to list
900. GC takes two PBs (pool 1), collects that PB and erases it (pool 2). Two
more such victims leave the pool at 4 with GC holding two PBs, 4 + 2 is above
4, and ``full_o`` falls. These counts are those of a drive with checkpoints
off. With checkpoints on the pool also keeps the image and the spare, and
each victim comes back only with the release of the checkpoint GC asks for
while the host waits.

curpgs polls
------------

While GC collects a victim it asks for the victim's ``curpgs`` now and then
(``doc/gc.rst``). It holds ``pgs_req_valid_i`` with the PBN on
``pgs_req_pbn_i``. The block table takes the request at once and raises
``pgs_req_ready_o`` in the next cycle. From that cycle the operation ports
stay not ready, and the unit waits until its source FIFOs are empty and every
slot has handed its last write to the cache port. It then reads the PB's
entry through the same port, releases the operation ports, and raises
``pgs_rsp_valid_o`` for one cycle with ``curpgs`` on ``pgs_rsp_curpgs_o``.
There is no ready on the response.

Because the cache applies the requests of one line in the order it accepts
them, the answer holds every operation the block table took up to and
including the cycle of ``pgs_req_ready_o``. It comes at least two cycles after
that cycle. Later operations may or may not be in it. A failed read pulses
``mem_err`` and is sent again after another drain, except while the counts are
lost, when it is answered with ``curpgs`` 16,383, more than any PB holds. The
PBN must be below ``PB_COUNT``.

The operation ports stay closed only for the drain and the read's trip
through the port register, and GC polls at most once every 256 cycles, so the
polls cost the other sources little.

Pipeline
--------

Operations arrive through one two-entry FIFO per source, and a round-robin
pick admits one per cycle into a table of 16 slots, each holding one PB in
flight:

#. Admit: the head of a source is compared with every slot. A count operation
   on a PB whose slot still waits for its read merges into that slot, which
   keeps separate sums of the programmed, committed and invalidated LUs. Any
   other operation on a PB in flight waits at the head of its source while the
   other sources go on. The admitted operation, with its entry address already
   formed, is written into its slot in the next cycle, and until then it
   counts as a slot of its own PB for the intake and the claims.
#. Read: the slot's entry line is read through the cache. Format skips this.
#. Compute: two cycles after the response, the new counts are formed from the
   entry and the slot's sums. A merge admitted up to the cycle of the response
   has landed in the sums by then, and later ones wait.
#. Divide: six stages give the bucket list of the new counts.
#. Decide: the next state sends the slot either to the write queue, which
   writes words 0 and 1 with one masked write, or to the list queue, or frees
   it when the operation changes nothing.
#. List sequencer: moves the PB between lists and the pool and writes its
   entry, one action at a time.

A slot is freed when its last write has been handed to the cache, so the next
operation on the same PB reads an entry that already holds it (the cache
applies requests to one line in the order it accepts them). One request per
cycle leaves for the cache from a register, with the list sequencer first,
then a curpgs read, then the write queue, then the read queue. Responses are
matched by ID: bits 7:6 are 0 for an operation's read, 1 for a write, 2 for a
list read and 3 for a curpgs read, and bits 3:0 hold the slot.

Count operations spread over many PBs in the cache run at 0.40 per cycle, and
0.50 per cycle on one PB thanks to merging (``make test-blocks``, test
``perf``). Each operation needs a read and a write, so the cache port limits
the rate to 0.5, and a masked write delays the next access to its cache bank by
a cycle, so entries crowded into few banks run slower. Format runs at 0.29 PBs
per cycle (test ``format``).

Rebuild
-------

Recovery loads the checkpoint's image into DRAM, which leaves every entry as
it was at the checkpoint, but the heads, the bitmap, the pool flops and the
serial counters are on chip and lost. A ``rebuild_i`` pulse clears them,
loads the counters from bits 61:0 of ``serial_next_i``, and starts a walk of
PB 0 to ``PB_COUNT - 1``. The walk feeds one internal operation per PB into
the format source's FIFO, and each goes through the slot pipeline like any
other, reading its entry through the cache:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Entry in the image
     - After the walk
   * - free
     - free, appended to the pool
   * - open, ``maxpgs`` 0
     - free, counts cleared, appended to the pool
   * - open, ``maxpgs`` above 0
     - unchanged
   * - closed
     - unchanged
   * - listed
     - listed on its ``bucket`` list, with fresh links
   * - victim
     - listed (state 3) on the list of its counts, with fresh links. Its
       counts went on following its LUs after GC took it from ``bucket``.
   * - aside
     - listed (state 3) on list 0, with fresh links, so GC takes it again and
       ``BlkRecover`` unlinks it like any listed PB
   * - bad
     - unchanged
   * - image
     - unchanged

The links in the image are stale, and the walk never reads them. While the
walk runs the operation ports are not ready, grant and victim requests wait,
and ``idle_o`` is low. The walk ends once its last entry has been written and
answered, and the ports open one cycle before ``idle_o`` rises. The free count,
``gc_needed_o`` and ``host_stall_o`` then follow from the new pool as usual.
The cache must hold no stale copy of the table's lines, which recovery
ensures by invalidating it first. A walk of 2,048 PBs took 10,541 cycles with
a DRAM of 10 to 60 cycles (test ``rebuild``), about five cycles per PB.

Where operations meet
---------------------

Only the list sequencer changes links, one action at a time, and it never
waits for a write's response, only for its acceptance. So every list read it
issues sees every link write it issued before. A slot, however, reads its entry
when it is admitted, and a neighbour's move may change that entry's ``prev``
or ``next`` before the slot's own move is taken. When the sequencer hands a
link write for PB ``n`` to the cache, every slot holding ``n`` whose read has
already left is marked stale, and the sequencer reads a stale entry again
before it unlinks it.

The grant and victim paths claim their PB before they read it. A claim is
refused while a slot holds that PB, and the path then gives up for now and lets
the list queue go first, because the slot's own action may be waiting there.
While a claim stands, the intake holds every operation on that PB, so an
operation that arrives together with a PB or victim request may be applied
before or after it. The
sequencer alternates between the list queue and the grant and victim requests
when both wait.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - an operation's entry read fails (``CacheErrEcc`` or ``CacheErrAxi``)
     - ``mem_err``, the operation is dropped and the entry keeps its old
       value. The counts are lost.
   * - a write fails
     - ``mem_err``, and the counts are lost
   * - a request waits ``SlotWaitCycles`` for a write-back slot
       (``slot_wait_i``)
     - the counts are lost, and the cache answers the request with an error
   * - a list read fails
     - ``mem_err``, and the read is issued again. With the counts lost, an
       action or a victim gives up instead, and a grant takes the pool's
       head unread and gives up the rest of the pool.
   * - PBN not below ``PB_COUNT``
     - the operation is dropped
   * - operation that does not apply to the PB's state
     - nothing changes (see Operations)

Once an operation has been dropped, or an entry write has failed, some PB's
counts may miss LUs it still holds, and GC could erase live data on their
word. So the table declares its counts *lost*. ``lost_o`` is a flop that
rises in the cycle after the failed response or the end of the wait, and
stays high until the format operation for PB 0 is admitted or a rebuild
starts. While it is high:

* the intake drops every operation except ``BlkFormat`` and ``BlkFormatBad``,
  with no DRAM access, so the sources never wait on the table;
* every victim request is answered with ``victim_found_o`` low, and GC's
  claim is cleared as if ``gc_busy_i`` were low;
* ``full_o`` follows the host alone (see `Drive full`_);
* grants go on as usual, so the writes already taken can be programmed.
  A grant whose read of the pool's head fails cannot learn the next link,
  which may stay unreadable for as long as DRAM refuses writes. It grants
  the head anyway and empties the pool (``free_count_o`` 0), so the host
  gets that PB, and once it runs low the drive is full.

A bad mark dropped this way is lost too, and the ``bad_block`` event does not
pulse for it. GC holds any victim it has scanned, and the checkpoint unit
fails every checkpoint while ``lost_o`` is high, so no image carries the
lost counts. Recovery from the newest image then rebuilds them from that
image and the replay. For example, with DRAM refusing every write, a
``BlkCommitted`` whose entry line misses on a cache set of eight dirty lines
waits ``SlotWaitCycles`` cycles (about 31 us with the default), is answered
``CacheErrAxi`` and dropped, and ``lost_o`` rises in the next cycle.

Power
-----

Everything but the reset-release flop, the registered configuration and kept
PBs, the status outputs, ``idle_o``, the event register and the flops that
watch the pool's inputs runs on the unit's own clock gate. The enable is high
in reset and in the first cycle after it, during a rebuild, and otherwise on a
cycle with an operation at a port or in a FIFO, a slot waiting in the read,
write or list queue, an entry in the compute or divider stages, a cache
request waiting or a response arriving, a list action, grant or victim in
progress, a victim request, a checkpoint request while the pool holds a PB, a
change of ``gc_busy_i``, or a curpgs poll that is not waiting for its read.
Whether a PB request can be served is too deep for the enable, so a waiting
PB request turns the enable on only in a cycle in which something that rule
reads may have changed since the cycle before: a new request, the replacement
flags, ``gc_held_i``, the pool's count, the kept PBs, the full-period grant,
the configuration, or a step of the list sequencer. A slot whose read is out
needs no clock, because the response turns the enable on in its own cycle. A
host request waiting at the reserve also keeps the clock off. ``clk_en_o`` is
the enable one cycle late.

At one operation every 200 cycles on cached entries the enable is high on
9.0% of cycles (test ``perf``), about 18 cycles per operation: the admission,
the read issue, the two compute stages, six divider stages, the decision and
the write. These are pipeline stages, so little more can be saved at this rate
without a shorter divider.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Use
   * - ``cfg_i``
     - in
     - ``block_base``, ``pb_count``, ``gc_threshold``, ``reserve`` and
       ``ckpt_pbs``, registered on the free clock
   * - ``op_valid_i[4]``, ``op_ready_o[4]``, ``op_i[4]``
     - in/out
     - operations, one channel per ``thb_blk_src_e``. Ready comes from the
       FIFO level, low in reset and in the first cycle after it.
   * - ``pb_req_valid_i[3]``, ``pb_req_ready_o[3]``
     - in/out
     - PB requests per ``thb_stream_e``. Ready pulses with the grant.
   * - ``pb_gnt_valid_o[3]``, ``pb_gnt_o``
     - out
     - granted PBN and block-open serial, no ready
   * - ``pb_hold_i``
     - in
     - level, format or recovery runs: no stream request is served
   * - ``ckpt_req_valid_i``, ``ckpt_req_ready_o``, ``ckpt_gnt_valid_o``
     - in/out
     - image PB requests of the checkpoint unit, PBN on ``pb_gnt_o``. Ready
       pulses with the grant.
   * - ``ckpt_need_i``
     - in
     - PBs the pool keeps for the next image, registered, so it takes effect
       a cycle later
   * - ``ckpt_release_i``
     - in
     - the checkpoint unit erases the image it replaced
   * - ``victim_req_valid_i``, ``victim_req_ready_o``
     - in/out
     - victim request. Ready pulses with the response.
   * - ``victim_rsp_valid_o``, ``victim_found_o``, ``victim_o``
     - out
     - victim PBN, ``curpgs``, ``maxpgs`` and serial, no ready
   * - ``pgs_req_valid_i``, ``pgs_req_ready_o``, ``pgs_req_pbn_i``
     - in/out
     - curpgs poll of one PB. Ready pulses one cycle after the request is
       seen.
   * - ``pgs_rsp_valid_o``, ``pgs_rsp_curpgs_o``
     - out
     - the PB's ``curpgs``, no ready
   * - ``free_count_o``, ``gc_needed_o``, ``host_stall_o``
     - out
     - free pool size, GC wanted, host request waiting at the reserve
   * - ``gc_held_i``, ``pb_req_repl_i[3]``
     - in
     - PBs the GC stream holds, and replacement requests, from the packer
   * - ``gc_units_i``
     - in
     - units GC can still program into without a grant, 0 while the GC stream
       holds an LU, from the packer's ``gc_units_o``, registered, so it takes
       effect a cycle later
   * - ``gc_busy_i``, ``host_low_i``, ``full_o``
     - in/out
     - GC holds a victim, the host holds fewer than 128 units, and the drive is
       full
   * - ``gc_aside_i``
     - in
     - GC holds set-aside PBs that a checkpoint is expected to return (GC's
       ``aside_o``)
   * - ``pool_dry_o``
     - out
     - registered: checkpoints on, ``avail`` 0 and no image release running
   * - ``serial_next_o[3]``
     - out
     - the serial of each stream's next grant
   * - ``rebuild_i``, ``serial_next_i[3]``
     - in
     - one-cycle pulse that starts the rebuild walk, and the serials the
       counters take with it. Must come with the unit idle.
   * - ``cache_req_valid_o``, ``cache_req_ready_i``, ``cache_req_o``
     - out/in
     - requests of cache client ``ClientBlock``: line reads and masked or
       full-line writes, from a register
   * - ``cache_rsp_valid_i``, ``cache_rsp_i``
     - in
     - responses of that client
   * - ``events_o``
     - out
     - ``bad_block``, ``reserve_stall``, ``drive_full`` and ``mem_err``
       pulses, other fields 0
   * - ``slot_wait_i``
     - in
     - a request of the table waits for a write-back slot in the cache's
       stall (the cache's ``blk_wait_o``)
   * - ``lost_o``
     - out
     - the counts are lost (see `Errors`_), to the cache, GC, the checkpoint
       unit and ``STATUS.COUNTS_LOST``
   * - ``idle_o``
     - out
     - no operation queued or in flight, no list action, grant, victim, poll
       or rebuild in progress, and every cache request answered. Registered,
       so it is low from the second cycle after an operation is taken.
   * - ``clk_en_o``
     - out
     - clock enable of the unit, one cycle late

The parameter ``SlotWaitCycles`` (default 16,384) is the longest wait for a
write-back slot before the counts are given up.

Verification
------------

The testbench in ``dv/blocks`` runs the unit with the descriptor cache, the
AXI4 master and the C++ DRAM model. Its model of the table, the lists and the
free pool applies every operation when it is queued. At quiet points it checks
the free count, the GC flag, every grant (a free PB, the stream's next serial,
the reserve rule) and every victim (a PB of the lowest non-empty list, with its
counts and serial). After a flush-all through a harness client it compares
every entry in DRAM with the model, walks each bucket list and the free pool
through their links, and compares ``serial_next_o`` with the model's counters.
A quiet point needs ``idle_o`` high, and ``idle_o`` must be low two cycles
after any operation is taken. ``make test-blocks`` runs the list in
``dv/blocks/tests.list``:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Test
     - What it checks
   * - ``format``
     - format of 4,096 PBs with some bad, then grants
   * - ``random``
     - random programs, commits, invalidations and closes from three sources,
       victims on the fly and at quiet points, erases, bad blocks, grants
   * - ``moves``
     - 400 PBs on a few dense lists moving at once, so that links go stale
   * - ``miss``
     - a table of 16,384 PBs, far larger than the cache, with variable DRAM
       latency and backpressure
   * - ``dr7``
     - ``curpgs = maxpgs`` and ``maxpgs - 1`` at ``maxpgs`` 8,000 land on
       list 1,023
   * - ``dr4``
     - a closed PB with 32 LUs pending never becomes a victim while the host
       waits at the reserve, and does once they are committed
   * - ``reserve``
     - host and scrub wait at the reserve while GC is served, and are
       released as erased PBs return
   * - ``held``
     - the reserve rule with ``gc_held_i`` at 0, 1 and 2, and replacement
       requests of every stream served from the reserve
   * - ``full``
     - every listed PB on list 1,023: no victim, ``full_o`` and its event, the
       one host grant from the reserve, and ``full_o`` falling once erased PBs
       return
   * - ``gainless``
     - five erases with no rise of the pool while the host waits: no
       further victim, ``full_o``, and a victim again once the host is served
   * - ``fit``
     - a victim just outside ``curpgs <= gc_units_i + 1024 * avail``
       is refused and stays listed, a refusal while the host waits makes
       ``full_o`` rise, and the victim that fits exactly is handed out
   * - ``claim``
     - host, scrub and replacement requests held back by the claim while
       GC's own requests are served, the claim falling with GC's grants and
       cleared with ``gc_busy_i``
   * - ``park``
     - ``BlkClose`` of a victim lists it on list 1,023, where no victim
       request finds it, and a count operation moves it to its own list
   * - ``fit_image``
     - with PBs kept for the image, a victim that fits the pool but not
       ``avail`` is refused, a refusal during ``ckpt_release_i`` leaves
       ``full_o`` low and one after it raises it, and an image grant leaves
       GC's claim to GC
   * - ``lend``
     - the pool at exactly the image and the spare: a victim that fits only
       with the lent PB is handed out and one that needs a unit more is
       refused, only GC holding nothing is lent the spare and not while GC
       holds set-aside PBs (``pool_dry_o`` high then), the host is lent it
       in a full period but not while GC holds a victim; no second PB is lent
       before an erase, and nothing is lent with the pool below the spare
   * - ``aside``
     - ``BlkAside`` of a victim, the aside PB left alone by count operations,
       ``BlkClose`` and victim requests, ``BlkErased`` and ``BlkBad`` of aside
       PBs, ``full_o`` held low by ``gc_aside_i``, and an aside entry listed on
       list 0 by the rebuild. Then with a one-PB image: the retry PB kept,
       ``full_o`` held low with the pool at the image, rising with the pool
       below it while GC is busy, and falling when an erase brings the image's
       PB back
   * - ``bad``
     - bad blocks in every state, including free, and format-bad, with one
       ``bad_block`` pulse per PB
   * - ``close_bad``
     - ``BlkClose`` after ``BlkBad`` of an open PB leaves it bad, and a
       second ``BlkBad`` gives no pulse
   * - ``bad_counts``
     - programs, commits and invalidations of PBs that went bad while open,
       closed, listed and as a victim, with the mark before, among and after
       them: the counts in DRAM and the poll answers follow the LUs, and no
       such PB joins a list or the pool, becomes a victim or is granted, even
       with ``pending`` and ``curpgs`` at 0
   * - ``pgs``
     - curpgs polls of open, listed and victim PBs among count operations
       from every source, each answer against the model less the operations
       still queued when the poll was taken, then a miss and a failed read
   * - ``odd``
     - operations that do not apply to a PB's state, a PBN beyond
       ``PB_COUNT``, an erase of a listed PB, a failed victim read
   * - ``claims``
     - grant and victim claims meeting an operation on the same PB at every
       offset in time
   * - ``erase``, ``recycle``
     - erased victims rejoin the pool and are granted again
   * - ``reset``
     - reset with traffic in flight, requests in the first cycle after it,
       and a new format
   * - ``mem_err``
     - failed entry and list reads: a dropped operation makes ``lost_o`` rise,
       later operations are dropped with no change to DRAM, no victim is
       handed out, grants go on, and a new format clears ``lost_o``
   * - ``perf``
     - victim latency, operation rate and clock enable at low load
   * - ``recover``
     - ``BlkRecover`` of an open, closed, listed, victim and bad PB, of a bad
       PB still linked in the pool, and of free PBs at the pool's head, middle
       and tail, with serials behind and ahead of each counter. Then 60
       rounds of random reopens, programs, closes, grants and erases.
   * - ``image``
     - image grants with the streams waiting, served down to an empty pool
       and ahead of GC; ``avail`` with ``ckpt_need_i`` 0, 1 and above the
       pool in the reserve, GC and full rules; count operations, ``BlkClose``
       and victim requests leave image PBs alone; ``BlkErased``, ``BlkBad``
       and ``BlkRecover`` of image PBs
   * - ``rebuild``
     - entries written into DRAM in every state with stale links, random
       buckets and counts (victims with a bucket at or above that of their
       counts), then the walk: the ports stay closed, a host
       request waits at the reserve after it, and lists, pool, free count,
       serials, grants and victims follow the model. Then ``BlkRecover`` on
       the rebuilt table and a second walk. 300 PBs on seed 1, 2,048 on
       seed 2.

Synthesis of the unit alone (``make synth-blocks``) meets the 1,876 ps clock at
the ASAP7 slow corner by the synthesis estimate of the layout, with 26 ps to
spare, in 56,383 cells of which 11,606 are flops, and eight register-file
macros for the heads. About 500 of the flops hold the serial of a
``BlkRecover`` in each slot. The latest path by the estimate runs from the
list's free count into its claim flag (``u_list.claim_q``). With ideal
clocks and before repair the worst endpoint is 213 ps short, from the
admitted request's valid flag into its line address (``adm_line_q``).
