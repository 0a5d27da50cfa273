Interface
=========

Thuban-FTL sits between the NVMe command engine, the compressor, the DRAM
controller and the flash channel sequencers, and is configured over APB. All
ports are synchronous to ``clk_i`` (533 MHz) and reset by the active-low
asynchronous ``rst_ni``. Structured ports use the packed types of ``thb_pkg``;
their bit positions are given below, most significant field first.

This page, together with :doc:`descriptor` (the descriptor format and
translation) and :doc:`registers` (the register map), specifies everything seen
at the ports.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 10 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - clock for the whole block
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low, synchronized inside the block
   * - ``test_en_i``
     - in
     - 1
     - test enable of every clock gate, tied low in functional operation
   * - ``xlt_req_valid_i`` / ``xlt_req_ready_o``
     - in / out
     - 1
     - translation request handshake
   * - ``xlt_req_i``
     - in
     - 47
     - ``thb_xlt_req_t``: op [46], tag [45:40], lpn [39:0]
   * - ``xlt_rsp_valid_o`` / ``xlt_rsp_ready_i``
     - out / in
     - 1
     - translation response handshake
   * - ``xlt_rsp_o``
     - out
     - 53
     - ``thb_xlt_rsp_t``: tag [52:47], status [46:43], slot [42:40], pua [39:0]
   * - ``rel_valid_i`` / ``rel_ready_o``
     - in / out
     - 1
     - tag release handshake
   * - ``rel_tag_i``
     - in
     - 6
     - tag to release
   * - ``csz_valid_i`` / ``csz_ready_o``
     - in / out
     - 1
     - compressed-size handshake
   * - ``csz_i``
     - in
     - 19
     - ``thb_comp_size_t``: tag [18:13], size [12:0] (1 to 4,096 bytes)
   * - ``m_axi_*``
     - 
     - 
     - AXI4 master, see below
   * - ``flash_cmd_valid_o`` / ``flash_cmd_ready_i``
     - out / in
     - 1
     - flash command handshake
   * - ``flash_cmd_o``
     - out
     - 1138
     - ``thb_flash_cmd_t``, see below
   * - ``flash_cpl_valid_i`` / ``flash_cpl_ready_o``
     - in / out
     - 1
     - flash completion handshake
   * - ``flash_cpl_i``
     - in
     - 1010
     - ``thb_flash_cpl_t``, see below
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - APB4 byte address (bits 1:0 ignored)
   * - ``pwdata_i`` / ``prdata_o``
     - in / out
     - 32
     - APB4 data
   * - ``pstrb_i`` / ``pprot_i``
     - in
     - 4 / 3
     - APB4 write strobes and protection
   * - ``pready_o`` / ``pslverr_o``
     - out
     - 1
     - APB4 ready and error
   * - ``irq_o``
     - out
     - 1
     - level interrupt, see :doc:`registers`

Every valid/ready channel follows the AXI rules. A transfer happens on a rising
edge where valid and ready are both high. Once valid is high it stays high, with
a stable payload, until the transfer. The sender never waits for ready before
raising valid, and the receiver may wait for valid before raising ready.

Translation channels
--------------------

The command engine owns 64 tags. A request carries an operation (0 lookup, 1
write), a tag and a 40-bit LPN, whose bits 39:10 are the LBN and bits 9:0 the
position in the LB. Every accepted request gets exactly one response with its
tag, except that a request refused with ``RspErrTag`` gets that response in
place of being started, and the tag's earlier request still gets its own.

.. list-table:: Response status
   :header-rows: 1
   :widths: 8 20 72

   * - Code
     - Name
     - Meaning
   * - 0
     - ``RspOk``
     - lookup: pua and slot give the LU's location; write: committed, pua and
       slot give the new location
   * - 1
     - ``RspUnmapped``
     - lookup of an LU never written (no descriptor, or a NULL run)
   * - 2
     - ``RspErrRange``
     - LBN at or above ``LB_COUNT``
   * - 3
     - ``RspErrTag``
     - tag already in use; the request is dropped
   * - 4
     - ``RspErrDesc``
     - corrupt descriptor (see :doc:`descriptor`); mapping unchanged
   * - 5
     - ``RspErrMem``
     - uncorrectable ECC or AXI error on a descriptor read; mapping unchanged
   * - 6
     - ``RspErrHeap``
     - write group failed because the heap is exhausted; mapping unchanged
   * - 7
     - ``RspErrWrite``
     - reserved, never sent
   * - 8
     - ``RspErrFull``
     - write refused because the drive is full (``STATUS.DRIVE_FULL``);
       mapping unchanged

Codes 9 to 15 are reserved and never sent.

Fields other than the tag and status are zero unless the status is ``RspOk``.

Tag life cycle. A tag is in use from the cycle its request is accepted until the
cycle its release is accepted. The command engine releases a tag only after its
response, and after any flash read that uses the returned location. A release of
a tag that is not in use, or whose response has not been sent, is dropped and
counted (``BAD_RELEASE``) and raises ``REQ_ERR``. An error response other than
``RspErrTag`` still needs its release.

Lookups. A lookup takes a shared lock on its LB, is translated from the
descriptor and answered. While the tag is in use, the PU it returned is not
erased.

Writes. A write request reserves the LU's place in the ordering of its LB. Its
compressed size follows on ``csz_i``; a size for a tag that is not a write
waiting for its size is dropped, counted (``BAD_SIZE``) and raises
``REQ_ERR``. Once its size is in, the LU joins the host batch of the write
packer, which closes the batch when it holds 64 LUs, when a lookup or a later
write to the same LPN waits for one of its LUs, when it holds such a later
write, or after ``BATCH_TIMEOUT`` cycles without a new LU. The batch
is sorted by LPN, packed into PUs and programmed. When its programs have
completed, the update engine commits it one LB at a time, and each write is
answered with ``RspOk`` and the LU's new PUA and slot. A write whose LB group
fails is answered ``RspErrHeap`` (heap exhausted), ``RspErrMem`` or
``RspErrDesc`` (the old descriptor could not be read), and its LPN keeps its
old mapping. While the host stream may not take a PB (see `Free space`_), its
programs wait (``STATUS.HOST_STALL``, ``RESERVE`` interrupt) and sizes back up
on ``csz_i``. A write taken while ``STATUS.DRIVE_FULL`` is set is answered
``RspErrFull`` and never enters the write path.

Free space
----------

PBs come from the free pool, and ``RESERVE`` of them are held back for GC.
Beyond those, the pool keeps the PBs of the next checkpoint image and one
spare, so that a checkpoint always finds its PBs, also the one GC asks for to
get its set-aside victims back while the host waits at the reserve. While GC
holds set-aside PBs the pool also keeps a retry PB, so that this checkpoint
still finds its image after two image PBs were lost to failed programs. The
checkpoint needs ``I`` PBs (:doc:`checkpoint`, "Image size"), and while it
runs it takes them one by one, so the pool keeps

.. code-block:: text

   need  = I - (PBs granted to the running checkpoint) + 1 + aside    (0 with CKPT_ON 0)
   avail = max(free - need, 0)

where ``free`` is ``FREE_PBS`` and ``aside`` is 1 while GC holds set-aside
PBs, 0 otherwise. The streams see only ``avail``. We count the
PBs that the GC stream holds open or as its spare (0 to 2) against the
reserve. While GC collects a victim, ``avail`` also holds GC's claim, the PBs
GC may still need for that victim (see `Victims and GC's claim`_). A PB is
handed out by these rules, where ``gc_held`` is the GC stream's PBs and
``claim`` GC's claim (0 while GC holds no victim):

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Request
     - Granted while
   * - checkpoint image PB
     - ``free >= 1``
   * - GC stream holding no PB
     - ``avail >= 1``, or the lend below
   * - GC stream holding its open PB (asking for a spare)
     - ``avail >= 2``
   * - replacement after a program failure in the GC stream
     - ``avail >= 1``
   * - replacement after a program failure in the host stream
     - ``avail >= 1`` and ``avail > claim``
   * - host stream, while the drive is full (once per full period)
     - ``avail >= 1`` and ``avail > claim``, or the lend below
   * - host or scrub stream, otherwise
     - ``avail + gc_held > RESERVE``, ``avail >= 2`` and ``avail > claim``

The checkpoint unit asks for a PB only while ``need`` is at least 1, and its
grant lowers ``free`` and ``need`` together, so it leaves ``avail`` and the
claim as they were. It is the only grant that draws on the kept PBs, apart
from the lend of the spare below, and no grant but GC's own draws on the
claim. For example, with ``RESERVE`` 4, ``I`` 1 and GC holding two PBs, the
host takes PBs until ``FREE_PBS`` reads 4, and a checkpoint then takes one
more, leaving 2 for GC and the spare. When a checkpoint commits,
``need`` returns to ``I + 1`` while the PBs of the image it replaces are being
erased, so ``avail`` is up to ``I`` lower for the length of that release.

So the last PB of ``avail`` is kept for a replacement, and goes to GC only
when GC has no PB to program into. A GC grant counts in ``gc_held`` from the
cycle of the grant. The scrub stream takes no replacement (see `Scrub
copies`_).

The replacement is the first PB a stream asks for after a program failure in
its open PB. It comes from the reserve, so a failure at the reserve does not
leave a stream waiting for the PB its retry needs while GC can still free one.
The host's replacement leaves GC's claim in the pool, so while GC collects a
victim it may wait for that victim's erase, which never waits for the host.
GC runs while ``avail`` is below ``GC_THRESHOLD`` and also whenever a host
request waits, so a ``GC_THRESHOLD`` of 0 cannot hang the host.

PBs that go bad can leave the pool at exactly the kept PBs while GC holds
none, so that no stream could take a PB and GC would stop in the middle of a
victim. The pool therefore lends the spare while ``free = need = I + 1`` (no
checkpoint holds grants, GC holds no set-aside PB) and no PB was lent since a
PB last joined the pool. With checkpoints off nothing is lent. While GC holds
set-aside PBs nothing is lent either, because a pool with no PB for the
streams makes GC ask for the checkpoint that returns them. GC's request while
it holds no PB takes it first, and otherwise the host's request of a full
period while GC holds no victim. The lend never takes one of the ``I`` image PBs, because the victim
that GC collects into the lent PB is set aside, and only a checkpoint, which
needs those ``I`` PBs, brings it back. The erase of that victim after the
checkpoint returns the spare.

Format refuses a configuration with ``RESERVE`` below 2 or, with ``CKPT_ON``
1,

.. code-block:: text

   PB_COUNT < RESERVE + 5 + 2 * I    (PB_COUNT < RESERVE + 4 with CKPT_ON 0)

and, with ``CKPT_ON`` 1, ``PB_COUNT`` above ``2^30 - 4``, which would leave an
anchor PB without a PBN.

The two reserved PBs cover GC's open and spare PB. On top of them the host
holds its own open and spare PB, two more PBs hold data that GC can collect,
and ``I`` PBs hold the newest image, while ``need`` keeps ``I`` more and the
spare in the pool. With only two above the reserve, the full period's grant below could
leave GC with no PB to relocate into. The register unit refuses the same rule
when software enables the block or starts a recovery (see :doc:`registers`).
A refused format erases nothing, changes no DRAM, ends at once
(``FORMAT_BUSY`` falls, ``FORMAT_DONE`` is raised) and sets
``STATUS.CFG_ERR`` with its interrupt, as :doc:`registers` describes.

The same rule holds for the good PBs. Format enters every PB whose erase
fails as bad, so once the erases are done it counts the PBs in the free pool
and checks them against the rule in place of ``PB_COUNT``. A format that
ends with too few good PBs has erased the drive and cleared the directory,
but it ends with ``STATUS.CFG_ERR`` and its interrupt together with
``FORMAT_DONE``, and no first checkpoint follows. Software must not enable
the block then. For example, with ``RESERVE`` 2, checkpoints off and
``PB_COUNT`` 6, one PB whose erase fails leaves 5 good PBs where 6 are
needed, so the format is refused. Anchor PBs do not count, because they
never enter the pool.

Victims and GC's claim
~~~~~~~~~~~~~~~~~~~~~~

GC takes a victim only from bucket lists 0 to 1,022. A PB on list 1,023 has
more than 1,023/1,024 of its LUs live, so relocating it frees nothing worth
an erase, and it stays listed.

The lists count LUs, but the survivors of a victim are packed again in LPN
order and can need more units than they held. Each survivor needs at most one
unit, so a victim needs at most ``curpgs`` units. GC can program into the
units left in its open PB and its spare (``gc_units``, 0 to 2,048) and into
1,024 units of every PB of ``avail``, or of the one PB it can be lent. The
block table hands out the head of the lowest list only if

.. code-block:: text

   curpgs <= gc_units + 1024 * room
   room    = 1 while a PB can be lent (avail is 0 then), avail otherwise

and otherwise leaves it listed and answers GC's request without a victim, as
when the lists are empty. GC asks again 256 cycles later. A victim that is
handed out sets ``claim`` to the PBs the pool keeps for it:

.. code-block:: text

   victim_pbs = ceil((curpgs - gc_units) / 1024)    (0 when gc_units covers curpgs)
   claim      = victim_pbs + 1                      (when avail > victim_pbs)
              = victim_pbs                          (otherwise)

The check makes ``victim_pbs`` at most ``avail``. The extra PB is the failure
PB. It covers one program failure in the GC stream, whose replacement may take
it, and a host replacement does not. Every grant to GC lowers ``claim`` by one
down to 0, and ``claim`` is 0 while ``STATUS.GC_BUSY`` is 0. Because no other
grant takes the claimed PBs, GC never waits for a PB in the middle of a victim
unless one of its programs fails there with no failure PB in the claim, or a
checkpoint release lowers ``avail`` below the claim. In the release GC's
request waits only until the old image's erases have returned its PBs.

``gc_units`` is 0 while the GC stream holds an LU whose program has not
completed or whose group has not been sent, so a victim is judged only on
units that are really free. Between victims the stream holds nothing.

For example, with ``RESERVE`` 2, GC's open PB at unit 600 and its spare held
(``gc_units`` 1,448) and ``avail`` 3, a victim with ``curpgs`` 2,000 fits
(2,000 <= 1,448 + 3,072) and needs 1 PB beyond ``gc_units``, so ``claim`` is
2 with the failure PB. The host may take one PB (3 is above 2, and 3 + 2 is
above the reserve), and its next request waits, because ``avail > claim`` no
longer holds at ``avail`` 2. A victim with ``curpgs`` 4,600 would not fit
(4,600 > 4,520) and stays listed. One with ``curpgs`` 4,400 fits, needs all 3
PBs and sets ``claim`` to 3 with no failure PB, and one with ``curpgs`` 1,000
sets ``claim`` to 1, the failure PB. With ``I`` 1 and no checkpoint running,
each example needs a pool two PBs larger, for the next image and the spare.

The check counts one unit per live LU, which is what LUs of 4,096 bytes take.
With compressed LUs a unit holds up to eight, so near the reserve the check can
refuse a victim whose survivors would fit, and the drive can report itself
full while some of its PBs hold dead LUs. A larger ``RESERVE`` or
``GC_THRESHOLD`` keeps GC working before the pool gets that low.

The block table also watches the result: while a host request waits, five GC
erases in a row, none of which finds ``avail + gc_held`` above the highest
value it had since the wait began, count as GC without gain, and GC is given
no further victim until the host request is served.

Drive full
~~~~~~~~~~

The host is out of space when it holds fewer than 128 units to program into
(no spare PB, and no open PB or one at unit 896 or above), its request waits,
no set-aside PB of GC can still come back (below), and either GC holds no
victim (``STATUS.GC_BUSY`` is 0) and lists 0 to 1,022 are empty, GC is
without gain, or the head victim did not fit since the host request began
waiting, or GC holds a victim while the pool can give no PB (``avail`` 0, no
image release running and nothing to lend). While ``STATUS.COUNTS_LOST`` is
set GC frees nothing and no checkpoint can return set-aside PBs, so the drive
is full as soon as the host is short of room and its request waits. The drive
is then full: the ``DRIVE_FULL`` interrupt is raised, and the host may take
one PB from the reserve, or a lent PB, so the writes already taken can be
programmed. The full period lasts until
``avail + gc_held > RESERVE`` again. A victim refused while a checkpoint releases its
previous image does not count towards this rule, because ``avail`` is then up
to ``I`` PBs lower, and those come back once the release ends.

Set-aside PBs can still come back while a checkpoint can take its image, that
is while ``FREE_PBS`` is at least the PBs the next or running attempt still
needs, or an image release is returning PBs. The host then waits instead,
also through a failed checkpoint and its retry delay, because GC asks for the
checkpoint that returns them. A full period that began earlier ends when they
start to count. They stop counting after eight failed checkpoints in a row,
until a commit, so that a lasting fault (a DRAM that fails every flush, a
record log with no anchor left) ends in ``RspErrFull`` rather than in writes
that wait for good.

``STATUS.DRIVE_FULL`` is set while the drive is full and the host holds fewer
than 128 units. While it is set:

* every write request taken is answered ``RspErrFull`` within 16 cycles of its
  transfer while ``xlt_rsp_ready_i`` stays high, and needs its release as
  usual;
* writes taken before it was set are programmed and answered as usual. At most
  64 are in flight, and the host held 128 units, or took its PB from the
  reserve, when they were taken, so they all fit;
* lookups are served as usual.

After the reserve PB is granted, the host holds room again, ``STATUS.DRIVE_FULL``
reads 0, and writes are taken until fewer than 128 units are left. Those
writes overwrite older copies, which lowers their PBs from list 1,023, and GC
collects them once they fit. Once the pool is above the reserve again writing
goes on as usual. There is no trim, so a drive whose closed PBs hold only live
LUs and whose host writes only new LPNs stays full until software formats it.

The full period's grant can take the last PB of ``avail`` while GC holds none. GC then
takes no victim until an erase returns a PB, apart from victims with
``curpgs`` 0 when it holds units, and the drive stays full meanwhile. It never
starts a victim it cannot finish.

For example, with ``RESERVE`` 4, checkpoints off and GC holding its open and
spare PB, the host takes PBs until ``FREE_PBS`` reads 2. A host write that
then fills the host's open PB waits, GC collects the emptiest listed PB and
erases it, and the pool at 3 lets the host take one more. With checkpoints on
and ``I`` 1, each of these counts is two higher (the next image and the
spare), and the victim comes back only once the checkpoint that GC asks for
while the host waits has committed and its release has erased it.

Scrub copies
~~~~~~~~~~~~

A scrub copy is a conditional relocation that nothing depends on, so the scrub
stream never waits for a PB while it holds copies. A scrub program that fails
is not retried, and a scrub PU that is next to be programmed while that
failure has left the stream with no PB (no open PB, no spare and no grant
since) is dropped together with every later PU of its batch. The LUs of a dropped PU stay where they were, are not sent to
the update engine and are not counted in ``SCRUB_DROPPED``. The failed PB is
marked bad as on every stream. An LB that lost LUs this way does not reach
block form and is scrubbed again later.

The scrub engine starts a rewrite only while GC is not wanted (``avail`` at
least ``GC_THRESHOLD`` and no host request waiting). It gives up an LB that it
has checked but not started, or is still checking, as soon as GC is wanted, so
``STATUS.SCRUB_BUSY`` never stays high while GC wants the pool. After a scrub
program failed at the reserve, the failed PB and the PBs the streams hold can
keep ``avail`` below ``GC_THRESHOLD`` for good, and an engine that waited for it
with its LB armed stayed busy, holding the scrub stream's PBs out of the pool.

GC's erase fence waits for the scrub copies that were handed to the packer
before its close pulse, and not for later ones. The scrub engine hands no LU
of the victim after its acknowledge, so every copy that reads the victim lies
in a batch that the pulse closes (:doc:`gc`, "Erase fence"). We do not pick
out the copies whose source is the victim, because the sources of queued
copies are kept in a RAM of the packer. The wait is bounded instead. GC waits
for the batch in the scrub bank and any batch closed or closing behind it,
while the fence keeps the scrub engine from reading anything new, so only the
64 LUs of its window can still arrive. Each program completes within one flash
program time and none waits for a PB. A batch left open by a timeout of 0 is
not waited for.

Victim with a failed lookup
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A lookup that GC sends and that is answered with an error leaves GC unsure
whether the LU is live. GC skips that LU and finishes the scan. If the
victim's ``curpgs`` then reaches 0, the skipped LUs were dead and the victim is
erased as usual. Otherwise GC waits until the packer holds no LU of the GC
stream, so that every relocation of the scan has been programmed and handed to
the update engine. If four polls in a row from then on answer the same nonzero
``curpgs`` as the poll before them, GC scans the victim once more, which
repeats the lookups and relocates only LUs that still resolve to the victim,
so a passing fault costs one more scan. When that scan again has a
failed lookup, GC takes the fault for a lasting one and parks the victim: it
returns it to the block table with ``BlkClose``, which lists it on list 1,023,
where GC does not look. Any later count operation on the PB (a commit of one
of GC's relocations, or a host write of one of its LUs) moves it to the list
its counts give, and GC takes it again from there. A parked PB is not lost: it
stays listed, counted in the block table's image, and is erased once its LUs
are dead. It is never erased while an LU whose lookup failed may still be live
in it. Parking raises no event, and ``GC_VICTIMS`` counts erased victims only.

Batches that never time out
~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``BATCH_TIMEOUT`` 0 a batch closes only when full or when something closes
it, so the internal streams close their own. GC pulses the packer's close at
the end of every scan, and the scrub stream closes its batch at the LU with
``lb_last`` and takes no LU of the next LB before that batch has closed. Host
writes still wait for 64 LUs, a checkpoint or GC's close, or for a request
that cannot go on before one of them commits: a lookup behind them, or a later
write to the LPN of one of them. Such a write goes to the packer only after
that commit and closes the batch it joins as well, so 64 writes on every tag
are all answered even when one of them rewrites the LPN of another.

Remaining cases
~~~~~~~~~~~~~~~

The pool keeps one PB for one program failure, and with checkpoints on it can
lend the spare when that is gone. A stream can still wait for a PB with
nothing left to free one in these cases:

* Program failures in the GC stream inside one victim beyond what the pool
  covers. With checkpoints off that is one failure when the victim's claim
  holds no failure PB, or two failures. With checkpoints on the lent spare
  covers one more, unless a PB was lent since a PB last joined the pool, or
  the failure falls in the lent PB. A checkpoint while the host waits then
  returns GC's set-aside PBs, which helps only when GC holds some.
  A host failure whose replacement takes the last PB of ``avail`` between
  victims counts as one of them.
* A host program failure in the full period's PB, when that grant took the
  last PB of ``avail`` or the lent spare. The writes taken before
  ``STATUS.DRIVE_FULL`` was set then wait for good.
* A victim scanned again because relocation groups failed in the update engine
  (:doc:`gc`, "Errors") relocates some LUs a second time, beyond the units the
  check above counted.
* While a lent spare stays out, because the victim that took it was retired
  or parked or its erase failed, a power loss cut that victim, or the host
  took it in a full period, nothing more is lent. Checkpoints still find their
  image, so GC's set-aside PBs come back, but with ``I`` 1 and no set-aside PB
  GC takes only victims with no live LU until an erase returns a PB. The
  host's PB stays out until it is filled, closed and collected as a victim.
  A victim is retired, for example, when a program failed in it after
  the newest commit before a power loss, because recovery drops the failed
  unit and closes the PB as a good one.
* An erase that fails in a commit's release while the spare is lent to GC, for
  example that of the previous image PB. The victim that took the spare is
  erased in the same release, but that brings the pool back only to ``I``, so
  there is no spare left to lend, and the lent PB stays open in GC's stream.
  When every PB outside the image, the pool and the streams is bad, GC finds
  no victim, nothing can return a PB, and the writes taken before
  ``STATUS.DRIVE_FULL`` was set wait for good. No later checkpoint helps,
  because each one takes a PB for its image and its release returns one.
* Image programs that fail in three attempts before a commit, or in one
  after the spare was lent to a GC that held no set-aside PB, leave the pool
  below ``I`` unless GC left PBs of ``avail`` when it asked. Every checkpoint
  then fails for want of a PB, and only the victims GC set aside below their
  floors come back, released by each failure (:doc:`gc`, "Set-aside
  victims"). Until they bring the pool back to the image the drive is full
  and new writes are answered ``RspErrFull``. When GC's victim waits for a PB
  then, the full period's grant finds none either, so the writes taken
  before ``STATUS.DRIVE_FULL`` was set (at most 64) wait for good. A victim
  erased this way can again be mapped by a dropped group after a power loss,
  as described under "Power loss".

* A lasting DRAM error in the heap's free lists (see "Errors") leaves the
  heap on its head caches and the bump region until a format, also across a
  power loss. Once the bump region is used up, every group is answered
  ``RspErrHeap``. GC's relocation groups fail in the same way, so its victim
  never empties and no PB is freed, and once program failures have taken the
  pool down to its kept PBs the host waits for a PB with its writes neither
  answered nor refused. A DRAM error that does not last (a write refused up
  to four times, or up to three refills in a row) leaves the lists in place.

Each of them needs a PB to go bad, or a DRAM fault, while the pool is at its
last PBs. The spare closes the case in which a lent PB failed every
checkpoint while only that checkpoint could return it, and the retry PB the
case of two failed image programs in a row while GC holds set-aside PBs.
Closing the others would keep yet another PB out of every victim's reach: with the smallest
configuration the check above refused the victims GC needs at a reserve of 2,
and the drive reported itself full where GC could still have freed PBs.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - two requests with one tag in use
     - the second is answered ``RspErrTag`` and dropped
   * - lookup after a write to the same LPN
     - the lookup sees the write: it is answered after the write commits, with
       the new location
   * - lookup before a write to the same LPN
     - the lookup returns the old location; the tag keeps that PU from being
       erased until the release
   * - two writes to one LPN
     - they commit in arrival order; the second is held until the first
       commits, so the last one wins
   * - writes to different LPNs of one LB
     - they commit in arrival order of their batch; sizes may arrive in any
       order
   * - lookups to one LB
     - they proceed in parallel and may be answered in any order
   * - lookups to different LBs, or any requests to different LBs
     - order free
   * - GC relocation and a host write of the same LPN
     - the host write wins in either commit order: a relocation committed
       after it no longer finds its source and is dropped, and a host write
       committed after the relocation replaces it
   * - lookup answered with a PU of a GC victim
     - the victim is not erased while the lookup's tag is in use (it was
       granted before the relocations resolved), so the returned PU stays
       readable until the release
   * - requests to one cache line or heap block
     - handled inside the block; the outcome is that of the LB rules above
   * - release and a new request with the same tag in one cycle
     - the request sees the tag still in use and is answered ``RspErrTag``
   * - a write taken in the cycle ``STATUS.DRIVE_FULL`` is set or clears
     - the write sees the value of the previous cycle
   * - write while ``STATUS.DRIVE_FULL`` and a lookup of the same LPN
     - the write is answered ``RspErrFull`` and the lookup gets the old
       location
   * - requests of several streams waiting for one free PB
     - GC first, then host, then scrub, each under its own rule above
   * - a host request or host replacement while GC's claim holds the pool
     - it waits until the claim falls (GC's grants or the end of its victim)
   * - a scrub program failure
     - the PU's LUs are dropped, the PB is marked bad, no replacement is
       asked for, and the copies of the LB that were programmed still commit
   * - a scrub PU with no PB to program into after a scrub program failure
     - it is dropped with every later PU of its batch
   * - scrub LUs handed after GC's close pulse
     - GC's erase does not wait for them
   * - GC asking for a victim that does not fit
     - answered without a victim; the victim stays listed
   * - a GC lookup answered with an error
     - the LU is skipped; the victim is erased if its ``curpgs`` reaches 0,
       and otherwise scanned once more and then parked on list 1,023

AXI4 master
-----------

The AXI4 master has 256-bit data, 40-bit addresses and 6-bit IDs, and moves only
descriptor-cache lines. Every transfer is one 64-byte line as a 2-beat INCR burst
(``AxLEN`` 1, ``AxSIZE`` 5, ``AxBURST`` 1) at a 64-byte aligned address, so no
burst crosses a 4 KiB boundary. Reads use ``ARID`` 0 to 31, one per
outstanding line fill, and may return out of order across IDs. The two beats
of one read burst must arrive back to back: the master does not accept read
data interleaved between bursts of different IDs at beat level (its read
interleaving depth is one). Writes use IDs 0
to 7 with all strobes set. ``AxLOCK``, ``AxCACHE`` and ``AxPROT`` are 0. A read
or write answered SLVERR or DECERR is reported to the requester as a memory
error, counted (``AXI_ERR``) and raises ``MEM_ERR``. The master keeps ``RREADY``
and ``BREADY`` low while the block is in reset.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Signals
     - Use
   * - ``m_axi_aw{id,addr,len,size,burst,lock,cache,prot,valid}_o``, ``m_axi_awready_i``
     - write-back address
   * - ``m_axi_w{data,strb,last,valid}_o``, ``m_axi_wready_i``
     - write-back data
   * - ``m_axi_b{id,resp,valid}_i``, ``m_axi_bready_o``
     - write response
   * - ``m_axi_ar{id,addr,len,size,burst,lock,cache,prot,valid}_o``, ``m_axi_arready_i``
     - fill address
   * - ``m_axi_r{id,data,resp,last,valid}_i``, ``m_axi_rready_o``
     - fill data

DRAM layout
-----------

Software places four regions in DRAM through the configuration registers. The
directory holds ``LB_COUNT`` 32-bit entries from ``DIR_BASE``. The heap spans
``HEAP_SIZE`` bytes from ``HEAP_BASE`` and holds the descriptors. The block
table and the checkpoint staging area start at ``BLOCK_BASE`` and
``CKPT_BASE``. Regions must not overlap and must be 64-byte aligned, and each
region takes its size rounded up to a multiple of 4 KiB, because checkpoints
and recovery move every region in whole 4 KiB units from its base. The heap is
used in 8 KiB chunks. Its first chunk and a tail shorter than a chunk hold no
descriptor (see :doc:`heap`, "Chunks and the bump region"). The 32-bit
directory entry counts 16-byte granules, so the heap reaches at most 64 GiB;
past that the heap is exhausted.

Out-of-band record
------------------

Every programmed PU carries an OOB record (``thb_oob_t``, 999 bits).

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Field
     - Bits
     - Meaning
   * - slots[i]
     - 239 + 95i + 94 : 239 + 95i
     - per slot i = 0 to 7, see below
   * - end_offset
     - 238:226
     - byte offset of the end of the last LU (1 to 4,096)
   * - count
     - 225:222
     - number of LUs in the PU (1 to 8)
   * - open_serial
     - 221:158
     - block-open serial of the PU's PB, ``{stream, 62-bit count}``
   * - first_seq
     - 157:94
     - sequence number of the first program of this PU, equal to seq except
       on a retry after a program failure
   * - seq
     - 93:30
     - global program sequence number
   * - timestamp
     - 29:2
     - time of the program
   * - stream
     - 1:0
     - 0 host, 1 GC, 2 scrub, 3 checkpoint

Sequence numbers and serials are 64 bits so that they never wrap within the
drive's life (:doc:`write_path`, "Sequence numbers and block-open serials").

A checkpoint image unit carries ``thb_ckpt_image_oob_t`` over the same 999
bits, and the two copies of a commit record in an anchor unit carry
``thb_ckpt_record_t`` (:doc:`checkpoint`). Bits not listed are 0.

.. list-table:: Image unit
   :header-rows: 1
   :widths: 20 16 64

   * - Field
     - Bits
     - Meaning
   * - index
     - 153:124
     - image PB of the unit, counted from 0
   * - next
     - 123:94
     - PBN of the next image PB, all ones in the last one
   * - generation
     - 93:30
     - the checkpoint's generation, where the OOB has ``seq``
   * - timestamp
     - 29:2
     - time of the quiet point
   * - stream
     - 1:0
     - 3 (``StreamCkpt``)

.. list-table:: Commit record
   :header-rows: 1
   :widths: 24 22 54

   * - Field
     - Bits
     - Meaning
   * - next_ready
     - 885
     - 1 when the anchor in ``next_anchor`` is prepared for the log
   * - next_anchor
     - 884:883
     - the prepared anchor, 0 when ``next_ready`` is 0
   * - anchor_bad
     - 882:879
     - bit a set when anchor PB ``PB_COUNT + a`` is marked bad
   * - image_pbs
     - 878:849
     - I, the image PBs
   * - image_head
     - 848:819
     - PBN of image PB 0
   * - copy
     - 818
     - record copy, 0 or 1
   * - magic
     - 817:778
     - ``CkptMagic`` (``0x5448424350``)
   * - units
     - 777:746
     - U, the image units
   * - serial_next[s]
     - 554 + 64s + 63 : 554 + 64s
     - s = 0 to 2, the block table's next serial of stream s
   * - start[s]
     - 158 + 132s + 131 : 158 + 132s
     - s = 0 to 2, ``{valid, serial[63:0], seq[63:0], slot[2:0]}``, valid at
       the top
   * - seq_next
     - 157:94
     - the packer's next sequence number
   * - generation
     - 93:30
     - where the OOB has ``seq``
   * - timestamp
     - 29:2
     - time of the quiet point
   * - stream
     - 1:0
     - 3 (``StreamCkpt``)

Each slot holds, from its own bit 94 down: lpn [94:55], offset [54:43] (byte
offset of the LU in the PU), src_pua [42:3] and src_slot [2:0] (source of a GC
or scrub copy, NULL for the host stream). Slots at and above count are zero.
The size of LU i is the next slot's offset minus its own, and the last LU's size
is end_offset minus its offset. A size of 4,096 means the LU is stored
uncompressed, which only a PU with one LU can hold.

The end offset is needed because start offsets alone cannot give the last LU's
size: without it the last LU of a PU could not be told from an uncompressed one,
and GC and scrub would rewrite it as a whole PU.

Flash commands
--------------

``thb_flash_cmd_t`` (1138 bits): oob [1137:139], host_tag [138:91] (tag of slot
i in bits 91 + 6i + 5 : 91 + 6i), dram_addr [90:51], pua [50:11], op [10:8],
id [7:0].

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - op
     - Name
     - Action
   * - 0
     - ``FlashReadOob``
     - read the OOB record of PU ``pua``
   * - 1
     - ``FlashReadDram``
     - read PU ``pua`` into DRAM at ``dram_addr``
   * - 2
     - ``FlashProgram``
     - program PU ``pua`` with ``oob``; slot i's data comes from the host buffer
       of ``host_tag[i]`` on the host stream, or from the OOB's src_pua and
       src_slot on the GC and scrub streams
   * - 3
     - ``FlashProgramDram``
     - program PU ``pua`` from DRAM at ``dram_addr`` with ``oob``
   * - 4
     - ``FlashErase``
     - erase PB ``pua[39:10]``

``thb_flash_cpl_t`` (1010 bits): oob [1009:11] (read commands only), status
[10:8], id [7:0]. Status 0 OK, 1 erased (the PU read was never programmed), 2
program fail, 3 erase fail, 4 uncorrectable. A unit whose program completed
with status 2 must read status 4 until its PB is erased, never 0 or 1, because
recovery steps over such a unit but stops reading a PB 31 units past its first erased one.
Every unit of a PB whose erase completed with status 3 must read status 4
until the PB is erased again, never 1, because a PB retired after the newest
checkpoint is still free or in use in the checkpoint's block table, and
recovery retires it again only when no unit reads ``FlashOk`` or
``FlashErased`` in it (:doc:`recovery`). A completion whose id is not
outstanding is dropped and counted (``UNKNOWN_CPL``) and raises ``FLASH_ERR``.
The block issues every command with an ID that is not outstanding, programs the
units of a PB in increasing unit order and only after the PB's erase, issues
unit 1 of a data PB only after unit 0 has completed, and reads only units it
has programmed, a unit whose program a reset cut included. GC reads a
victim's OOB records from unit 0 on until they have shown the victim's
``maxpgs`` LUs (:doc:`gc`). Recovery reads past the programmed units to find
where each PB ends.

The flash holds the ``PB_COUNT`` data PBs and, with ``CKPT_ON`` 1, four anchor
PBs after them (``PB_COUNT`` to ``PB_COUNT + 3``), so it must have
``PB_COUNT + 4`` PBs, and ``PB_COUNT`` is at most ``2^30 - 4`` so that every
anchor has a PBN. The block programs the anchor PBs only with commit
records, one unit at a time, and issues a record copy only after the previous
program to that anchor has completed.

These rules also hold at the flash ports:

* ``flash_cmd_o`` is stable while ``flash_cmd_valid_o`` waits for
  ``flash_cmd_ready_i``, which the sequencers may hold low for as long as they
  like.
* ``flash_cmd_o.id[7:6]`` is the issuing unit (0 write packer, 1 GC, 2 scrub, 3
  checkpoint and format) and ``id[5:0]`` its own tag. Commands of one unit leave
  in the order it issued them; commands of different units are interleaved and
  may complete in any order.
* ``flash_cpl_ready_o`` comes from a flop, so the port takes one completion per
  cycle while the units keep up. Every command gets exactly one completion with
  its ID. A completion for a command that has not left the block must not be
  produced.
* While the block is in reset (``rst_ni`` low and two cycles after it rises),
  ``flash_cmd_valid_o`` and ``flash_cpl_ready_o`` are low, and both stay low in
  the first cycle after reset. Commands in flight at a
  reset are forgotten on both sides, because the sequencers share ``rst_ni``.

The flash command unit's arbitration and format's sequence are in
:doc:`flash`.

DRAM refusing writes
~~~~~~~~~~~~~~~~~~~~

A line whose write-back DRAM refuses stays in the descriptor cache, which
sends it again later. Once all eight write-back slots hold refused lines, the
cache can no longer evict a dirty line, and the block is in the *write-back
stall*. ``STATUS.WB_STALL`` reads 1 while it lasts, and ``IRQ_STATUS.WB_STALL``
is set when it starts. During the stall a request that would have to evict a
dirty line is failed at once as a memory error, and everything else goes on
as usual. The host and the engines see this:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Request during the stall
     - Outcome
   * - lookup whose descriptor lines hit, or whose misses find a clean or
       free way
     - answered as usual
   * - lookup that must evict a dirty line
     - ``RspErrMem``, mapping kept, ``MEM_ERR``
   * - write whose LB group must evict a dirty line (directory, old copy,
       new copy or the CAS)
     - ``RspErrMem`` for every write of the group, mapping kept, ``MEM_ERR``
   * - write whose group needs no eviction of a dirty line
     - committed, ``RspOk``
   * - heap access that must evict a dirty line
     - as for a DRAM error: a failed write or link read makes the heap give
       up its free lists until the next format, so ``RspErrHeap`` comes
       sooner afterwards
   * - GC lookup, scrub read
     - the LU is skipped and the victim scanned again, or the LB is skipped
   * - checkpoint, format, recovery
     - the checkpoint fails (``CKPT_FAIL``) and is retried after its delay,
       a format ends with ``MEM_ERR`` and must be run again, a recovery
       fails (``RECOVER_FAIL``)
   * - ``CMD.FLUSH``
     - ends early, and ``FLUSH_BUSY`` falls with lines still dirty
   * - block-table access that must evict a dirty line
     - waits for a write-back slot, with the block table's later accesses
       behind it, for at most ``SlotWaitCycles`` (:doc:`blocks`, "Errors").
       Then the block table's counts are lost (``STATUS.COUNTS_LOST``,
       ``COUNTS_LOST`` interrupt).

None of these answers waits for DRAM, so each comes in about the time the
request takes without the stall. For example, in ``make test-top``
(cache_wr_refuse_all) the slowest host request taken during the stall was
answered after 5,514 cycles. The block table is the exception because it
drops an operation whose access fails, and a dropped count could let GC
erase a PB that still holds live LUs. Its operations therefore wait, and so
can the update engine behind them and the host writes in the write path, but
only for that bound. It takes a block-table access that misses on a cache set
whose eight ways are all dirty, which becomes likely once writes have gone on
for a while in the stall.

Once the counts are lost, the block table takes no further operation until a
format or a recovery, GC erases no victim, and every checkpoint fails, so
the counts in the newest image stay right. Lookups and writes go on, and as
the pool runs down the drive is declared full and writes are answered
``RspErrFull`` (see `Drive full`_). No answered write is lost: every PB that
holds a live LU stays on flash. Software should restore DRAM and then reset
the block and recover, which rebuilds the counts from the newest image and
the replay, or format. The reset is needed when GC held a victim at the
loss, because GC keeps it and ``STATUS.GC_BUSY`` stays 1, so a format or
recovery without a reset is refused.

The stall ends when DRAM takes a write again (the cache resends its refused
lines whenever no slot is free), at invalidate-all and at reset. Writing then
goes on as before, and every write answered ``RspErrMem`` during the stall
has kept its old mapping. Lost counts stay lost until the format or
recovery.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Outcome
   * - LBN at or above ``LB_COUNT``, tag in use
     - error response, ``ERR_RSP`` counter, ``REQ_ERR`` interrupt
   * - size for an unknown tag, release of a free tag or before its response
     - transfer dropped, ``BAD_SIZE`` or ``BAD_RELEASE`` counter, ``REQ_ERR``
   * - uncorrectable ECC or AXI error on a descriptor read
     - ``RspErrMem`` for that lookup, mapping kept, ``MEM_ERR``
   * - single-bit ECC error
     - corrected and written back, ``ECC_CORR`` counter and interrupt bit
   * - corrupt descriptor
     - ``RspErrDesc``, mapping kept, ``DESC_ERR``
   * - uncorrectable error on a dirty cache line
     - line dropped, ``DIRTY_LOSS``
   * - uncorrectable ECC or AXI error, or a corrupt descriptor, while a write
       group is committed
     - ``RspErrMem`` or ``RspErrDesc`` for every write of the group, mapping
       kept, ``MEM_ERR`` or ``DESC_ERR``
   * - heap exhausted
     - ``RspErrHeap`` for every write of the group, mapping kept,
       ``HEAP_EXHAUSTED`` counter, ``HEAP_ERR``
   * - DRAM error in the heap's free lists: a failed list write, or a failed
       read of a refill
     - ``MEM_ERR`` for each failed access. The heap sends the write again, or
       tries the refill again, and keeps its lists (:doc:`heap`, "Errors")
   * - lasting DRAM error in the heap's free lists: a list write that fails
       five times, or four refills in a row whose reads fail
     - ``MEM_ERR`` for each failed access. The heap gives its lists up until
       the next format and allocates from its head caches and the bump
       region, so groups find it exhausted sooner. Once the bump region is
       used up, every group is answered ``RspErrHeap``, GC's relocations
       included (see "Remaining cases")
   * - program failure
     - PB marked bad (``BAD_BLOCKS``, ``FLASH_ERR``), the PU's LUs programmed
       again in the stream's spare or a replacement PB from the reserve, no
       error response
   * - erase failure (format or GC)
     - PB marked bad and left out of allocation, ``BAD_BLOCKS``, ``FLASH_ERR``
   * - uncorrectable OOB read in GC
     - the victim is retired as bad without an erase, ``MEM_ERR``,
       ``READ_UNCORR``, ``BAD_BLOCKS``, ``FLASH_ERR``. LUs it still holds
       stay mapped and readable where their units read.
   * - completion with an unknown ID
     - dropped, ``UNKNOWN_CPL``, ``FLASH_ERR``
   * - free pool at ``RESERVE``
     - host writes wait, ``STATUS.HOST_STALL``, ``RESERVE_STALLS``, ``RESERVE``
   * - checkpoints on with an image above 1,024 PBs, ``PB_COUNT`` below
       ``RESERVE + 5 + 2 * I``, or ``PB_COUNT`` above ``2^30 - 4``
     - enabling, format and recovery refused with ``PSLVERR``,
       ``STATUS.CFG_ERR``, ``CFG_ERR``
   * - checkpoint fails (flush error, no free PB for the image, image program
       failure, no anchor PB left)
     - ``CKPT_FAIL``, the previous checkpoint stays the newest, the attempt's
       image PBs are erased and returned to the pool (a PB whose program
       failed is marked bad, ``BAD_BLOCKS``), and the next checkpoint
       waits out the retry delay of :doc:`checkpoint`. GC keeps its
       set-aside PBs and asks again
   * - checkpoint request dropped: ``CKPT_ON`` written 0 while one waits, a
       periodic one when ``ENABLE`` falls, or a request while checkpoints
       are off
     - no event. ``CKPT_FAIL`` is not raised and ``CKPT_FAILS`` does not count
       it, because no checkpoint ran. The request still ends
       (:doc:`checkpoint`, "Dropped requests"). With ``CKPT_ON`` 0 GC
       releases its set-aside PBs and erases them itself
   * - program failure in an anchor PB
     - the unit is stepped over, no event; the checkpoint goes on
       (:doc:`checkpoint`, "Record log")
   * - erase failure of an anchor PB
     - the anchor is marked bad for good and stepped over, ``BAD_BLOCKS``,
       ``FLASH_ERR``; with one good anchor left every checkpoint fails
   * - recovery finds no record, or unreadable units that may hold a newer
       record than the one found
     - ``RECOVER_FAIL``, nothing loaded, the block is not brought back
   * - drive full
     - new writes answered ``RspErrFull``, ``STATUS.DRIVE_FULL``,
       ``DRIVE_FULL`` interrupt, ``ERR_RSP`` counter, ``REQ_ERR``
   * - format with ``RESERVE`` below 2 or ``PB_COUNT`` below ``RESERVE + 4``
       (``RESERVE + 5 + 2 * I`` with checkpoints on)
     - refused, ``STATUS.CFG_ERR``, ``CFG_ERR`` and ``FORMAT_DONE``
   * - format whose good PBs, after the PBs whose erase failed, fall below
       the same rule
     - the format completes, then ends refused with ``STATUS.CFG_ERR``,
       ``CFG_ERR`` and ``FORMAT_DONE`` and no first checkpoint
   * - DRAM refuses write-backs until all eight write-back slots of the cache
       hold refused lines
     - ``STATUS.WB_STALL``, ``WB_STALL`` interrupt when it starts. Lookups and
       writes that would evict a dirty cache line answer ``RspErrMem``
       (``MEM_ERR``), block-table accesses wait for a bounded time, and a
       flush ends early with its error (`DRAM refusing writes`_).
   * - block-table operation dropped on a failed DRAM access, or its wait for
       a write-back slot runs out
     - ``STATUS.COUNTS_LOST``, ``COUNTS_LOST`` interrupt, ``MEM_ERR``. GC
       erases no victim and every checkpoint fails until a format or a
       recovery, and the drive fills (`DRAM refusing writes`_).

Power loss
----------

After a reset and a recovery that ends with ``RECOVER_DONE``, every LPN shows
the newest write to it that was answered ``RspOk`` before the power loss (or
its mapping from format, if there was none), or one of the writes to it that
followed that one and were not answered, or were answered with ``RspErrHeap``,
``RspErrMem`` or ``RspErrDesc`` (errors of the commit, which come after the
programs). Which of these it shows is not specified. For example, when LPN 7
was written with A (answered ``RspOk``), then B (answered ``RspErrHeap``),
then C (not answered), a lookup of 7 after recovery may return A, B or C, and
nothing else. B can come back because its LUs were programmed before the
commit failed, and recovery replays them like those of any other write. An
LPN whose last write was answered with an error thus shows that write, an
earlier one answered with an error since the newest ``RspOk``, or the newest
``RspOk`` one.

Recovery sends the replayed LUs to the update engine in the LB groups of the
batches they were written in (see :doc:`recovery`, "Replay groups"), so the
heap gets the same requests as before the power loss. A write answered
``RspErrHeap`` then usually fails again, and its LPN shows the write before
it. ``WRITES`` counts the replayed host LUs whose groups commit, and
``HEAP_EXHAUSTED`` the replayed groups that find the heap exhausted.

The exceptions are these:

* A unit that reads uncorrectable at recovery (a retention error in a unit
  written since the checkpoint) loses its LUs, and each LPN whose newest
  write was in it shows an older write. Recovery counts every such unit, and
  every unreadable unit 0 of a data PB, in ``READ_UNCORR`` and raises the
  ``READ_UNCORR`` interrupt, so software learns of the loss. Note that the
  count also takes in units whose program failed since the checkpoint, which
  lose nothing, because their retry is replayed, so it bounds the number of
  lost units from above.
* Near a full heap, a replayed group can find the heap exhausted where the
  commit before the power loss did not, in the cases that :doc:`recovery`
  lists under "Replay groups" (among them batches that cannot be told apart
  on flash, batches that were programmed and never committed, commit errors
  other than ``RspErrHeap``, and the allocator's timing). The answered writes
  in a host group that is dropped this way show an older version. When a GC
  or scrub group is dropped, the LPN keeps the location the image or an
  earlier replayed group gave it, which still holds that LU: a victim is
  erased only after a checkpoint whose quiet point followed the victim's last
  relocation has committed (:doc:`gc`, "Set-aside victims"), and recovery
  never loads a record older than the newest committed one. The one exception
  is a victim below its floor released by a failed checkpoint while
  checkpoints keep failing, which ``CKPT_FAIL`` reports. For example, the
  image maps LPN x to victim V, GC relocates x to W and sets V aside, and
  power is lost before the next commit. If W's group is dropped at the
  replay, x stays on V, which was not erased. Such a group counts in
  ``HEAP_EXHAUSTED`` during recovery, like the groups of writes answered
  ``RspErrHeap`` that fail again, so software cannot tell the two apart from
  the counter alone. Software that must lose no answered write uses a
  ``HEAP_SIZE`` of at least ``8,192 * (LB_COUNT + 5)`` bytes, with
  ``LB_COUNT`` and ``HEAP_SIZE`` kept as they were at the format. Such a heap
  never answers exhausted, at the replay or before it, while ``MEM_ERR``,
  ``ECC_UNCORR``, ``AXI_ERR`` and ``DIRTY_LOSS`` have stayed 0 since the
  format. Its three spare chunks also take up to three blocks leaked by
  failed spill reads (:doc:`heap`, "Exhaustion"). The counters restart at
  every reset, so software keeps that record across power losses, and
  nothing in the block checks the rule. It costs 64 bits of heap per LU, far
  more than the descriptors need, and with checkpoints on the image's limit
  of 1,024 PBs allows it only up to ``LB_COUNT`` 519,958 (at the smallest
  ``PB_COUNT``, fewer above it).

A reset during a checkpoint changes none of the above. The newest committed record
and the image it names stay on flash until a newer record has committed, and
recovery erases the image PBs of any other checkpoint, finished or not, and
returns them to the pool. After recovery exactly ``I`` PBs are held as image
PBs, those of the record loaded, wherever the checkpoint was cut.

Reset and bring-up
------------------

``rst_ni`` resets every unit at once. It may be asserted and released at any
time: the block takes it through its own reset synchronizer, so assertion acts
at once and release reaches every flop on one edge of ``clk_i``. The block
leaves reset on the second rising edge of ``clk_i`` after ``rst_ni`` rises, so
it is in reset while ``rst_ni`` is low and for two cycles after. This holds
with ``test_en_i`` low. In scan mode the synchronizer is bypassed (see "Test
enable" below). During all of
that time no port accepts a transfer: every ready and valid output is low and
``pready_o`` is low. An APB access or a request offered in the first cycle
after ``rst_ni`` rises simply waits those two cycles.

After reset the block is offline. APB works as soon as reset ends, and the
translation ports (request, release, size) stay not ready until software sets
``CTRL.ENABLE``, after programming the DRAM regions and counts. A new drive is
brought up by a format: software programs the configuration, writes
``CMD.FORMAT`` and waits until ``STATUS.FORMAT_BUSY`` reads 0 (or for the
``FORMAT_DONE`` interrupt). Format clears the directory, empties the heap,
erases every PB and builds the block table and the free pool, and the
translation ports stay not ready while it runs. Software then sets
``CTRL.ENABLE``. After a power loss or any other reset, the drive is brought
back by ``CMD.RECOVER`` instead (see :doc:`recovery`), which loads the newest
checkpoint and replays what was written since. Clearing ``CTRL.ENABLE`` stops
the request, release and size ports. Accepted work completes, except that a
write still waiting for its size waits, like every release, until
``CTRL.ENABLE`` is set again. All
cached state is lost at reset, so software flushes nothing across it.

Format and recovery without a reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``CMD.FORMAT`` and ``CMD.RECOVER`` may also be written to a block that was in
use, without a reset. Software first clears ``CTRL.ENABLE`` and waits until
the block is quiet:

* every request it sent has been answered, every tag has been released and
  every write has had its size (a write that still waits for its size holds
  its LB's lock, and recovery's replay of that LB would wait for it for good);
* ``STATUS`` reads 0 in ``FORMAT_BUSY``, ``CKPT_BUSY``, ``RECOVER_BUSY``,
  ``FLUSH_BUSY``, ``GC_BUSY``, ``SCRUB_BUSY`` and ``WRITE_BUSY``.

``WRITE_BUSY`` is 1 while the packer holds an LU, a program, an LB group or a
block-table operation, while the update engine holds a group, while the block
table has an operation or a grant under way, while the heap allocator's
clock is enabled, and while a write-back of the cache has not yet been
answered by DRAM. A write stream's PB request that waits at the reserve does
not count, because with ``CTRL.ENABLE`` 0 nothing may ever return a PB for it.
GC finishes the victim it holds, but it takes no new one, and scrub
and the periodic checkpoint start nothing while ``CTRL.ENABLE`` is 0
(:doc:`registers`, "Timers").

A ``CMD.FORMAT`` or ``CMD.RECOVER`` write while ``GC_BUSY``, ``SCRUB_BUSY`` or
``WRITE_BUSY`` is 1 is refused with ``PSLVERR`` and changes nothing, like a
command written while another one is busy (:doc:`registers`, "Commands").
Software waits and writes it again. The host's tags are not visible to the
check, so the first rule above is software's alone.

A command that is taken then leaves the same drive as after a reset. While
format or recovery runs, the write streams drop their open PBs and spares, GC
empties its set-aside list, the block table serves no PB request, and scrub
forgets the LBs it rewrote last. Recovery also makes the heap allocator drop
its head caches and read its state back from the image, as it does after a
reset, and the cache drops its lines after the image is loaded. The program
sequence counter, the timestamp and the counters go on from where they were,
which recovery and format both allow.

A PB request that was waiting at the command is served from the new table
once the command has ended. The stream opens that PB and then asks for its
spare, as it does whenever it opens a PB. Each stream has at most one request
out, so it can come out of the command holding two PBs with nothing programmed
in them, and the three streams at most six. For example, if the host and GC
streams both waited for a spare at the command, they hold four such PBs
afterwards, and ``FREE_PBS`` reads four less than after the same command on a
drive with no request out.

For example, to move a drive back to its newest checkpoint, software clears
``CTRL.ENABLE``, lets its last writes be answered and released, polls
``STATUS`` until bits 1, 3 to 7 and 11 read 0, writes ``CMD`` = 4, and sets
``CTRL.ENABLE`` once ``RECOVER_BUSY`` and ``CKPT_BUSY`` read 0.

Test enable
-----------

``test_en_i`` drives the test enable of every clock gate in the block and the
select of the reset mux behind the reset synchronizer. While it is high every
gate passes the clock whatever its enable, as scan shift needs, and the
internal reset is ``rst_ni`` itself, through the mux and no flop. The tester
can then hold the block in reset or release it from the pin in any cycle of
shift and capture, and the synchronizer's own flops may be in a scan chain
without disturbing it. A release from the pin in scan mode is not
synchronized, so the tester changes ``rst_ni`` away from the capture edge.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - ``test_en_i``
     - Internal reset
   * - 0
     - asserted while ``rst_ni`` is low, released on the second rising edge of
       ``clk_i`` after ``rst_ni`` rises
   * - 1
     - equal to ``rst_ni`` at all times, with or without a clock

In functional operation ``test_en_i`` must be tied low, and it must not change
while ``rst_ni`` is high and the block is busy, because a unit whose clock was
held would then see edges it does not expect, and a unit's reset could be
released without synchronization.
