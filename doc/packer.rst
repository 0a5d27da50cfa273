Write packer
============

The write packer (``thb_packer``) turns LUs into flash programs. It keeps three
write streams (host, GC and scrub), each with its own batch, its own open PB
and its own write pointer. LUs of a stream are sorted by LPN as they arrive.
When a batch closes, its LUs are packed into PUs in LPN order, each PU is
programmed with its OOB record at the next unit of the stream's open PB, and
once every program of the batch has completed the batch goes to the update
engine in LB groups. Along the way the packer tells the block table what it
programmed and when it leaves a PB.

Each stream has an insertion sorter for the open batch and a number of banks
that hold closed batches: two on the host stream, one on GC and scrub. A bank
goes through three steps, in the order the batches closed:

* the packing walk gives every LU its PU, slot and byte offset,
* the issue step reads each PU's LUs into an OOB record and sends the program,
* the output step sends the LUs in LPN order with their new locations.

While the banks work, the sorter already fills the next batch, so a stream
is never one batch at a time. The streams share the flash command port, the
block-table operation port and the update port. The scrub engine and the
checkpoint each have a few ports of their own, described below.

Batches
-------

A batch holds at most 64 LUs. It closes when one of these holds:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - Close
   * - 64 LUs
     - at once
   * - ``flush_i`` high
     - host batch, if it is not empty
   * - idle timeout
     - ``cfg_i.batch_timeout`` cycles passed without a new LU while the batch
       is not empty (a timeout of 0 turns the rule off)
   * - ``close_i`` pulse (checkpoint)
     - every batch that is not empty, counting an LU taken in the cycle before

Note that ``flush_i`` is a level: while it stays high, every LU that arrives
closes a batch of its own. The front end holds it only while a request waits
for an LU in the packer or a held rewrite is in the packer, so this is rare.

A close moves the sorted batch into a free bank in one cycle. A bank counts as
free once its last LU has left the output pipeline (see "Checkpoint hold and
snapshot"). If every bank of the stream is busy, the close waits, and LUs keep
joining the batch until it holds 64. The timeout counters and the close
requests run on the free clock, so a batch that waits for its timeout costs no
engine cycle.

An LU joins the batch in the cycle after its transfer. It is compared against
every LU held, in one cycle, and inserted behind every LU with a lower or equal
LPN, so the batch is sorted the moment it closes. The LU's tag, source
location and directory entry stay in a small RAM, addressed by arrival, next to
the sorter.

Packing rule
------------

LUs are packed in LPN order. An LU joins the PU being filled when the sum of
sizes stays at or below 4,096 bytes and the PU holds fewer than 8 LUs.
Otherwise it starts a new PU. LUs share a PU across runs and across LBs. An LU
of 4,096 bytes is stored uncompressed and always takes a PU alone, since any
other LU would push the sum past 4,096. On the scrub stream the LU after the
last LU of an LB (``lb_last``) starts a new PU, so each scrubbed LB begins on a
PU of its own.

For example, a host batch of six LUs gives four PUs:

.. list-table::
   :header-rows: 1
   :widths: 16 14 10 10 14 36

   * - LPN
     - Size
     - PU
     - Slot
     - Offset
     - Note
   * - 0x400
     - 1,000
     - 0
     - 0
     - 0
     -
   * - 0x401
     - 2,500
     - 0
     - 1
     - 1,000
     - sum 3,500
   * - 0x403
     - 700
     - 1
     - 0
     - 0
     - 4,200 would not fit
   * - 0x520
     - 4,096
     - 2
     - 0
     - 0
     - uncompressed, alone
   * - 0x800
     - 300
     - 3
     - 0
     - 0
     - next LB, new PU only because PU 2 is full
   * - 0x801
     - 300
     - 3
     - 1
     - 300
     -

PU 0 is programmed with count 2, offsets 0 and 1,000 and end offset 3,500. PU
1 holds one LU of 700 bytes and has end offset 700, and PU 2 has end offset
4,096, which is how a reader tells an uncompressed LU from a lone compressed
one.

OOB record
----------

Each program carries its PU's OOB record (``thb_oob_t``, laid out as in
:doc:`interface`):

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Value
   * - ``stream``
     - the stream (0 host, 1 GC, 2 scrub)
   * - ``timestamp``
     - ``timestamp_i`` in the cycle the program is taken from its stream
   * - ``seq``
     - global program sequence number: one 64-bit counter for all three
       streams, stamped as the program is taken from its stream and
       incremented per program command, retries included
   * - ``first_seq``
     - ``seq`` of the PU's first program: the same as ``seq`` on a first
       program, and the failed program's ``first_seq`` on a retry
   * - ``open_serial``
     - block-open serial of the PB, from its grant
   * - ``count``
     - LUs in the PU, 1 to 8
   * - ``slots[i].lpn``, ``slots[i].offset``
     - LPN and byte offset of the LU in slot i, slots in LPN order
   * - ``end_offset``
     - offset of the last LU plus its size, 1 to 4,096
   * - ``slots[i].src_pua``, ``slots[i].src_slot``
     - where a GC or scrub LU is copied from, NULL and 0 on the host stream

Slots at and above ``count`` are zero. The command has op ``FlashProgram``,
the PUA, ``host_tag[i]`` set to the host tag of slot i on the host stream (0
otherwise and above ``count``), ``dram_addr`` 0, and ID
``{FlashClientPacker, local tag}``.

Programs and PBs
----------------

PUs are programmed in unit order through the stream's open PB, one unit per
program. A stream asks the block table for its first PB when it first holds an
LU (the scrub stream also when ``scrub_arm_i`` is high), and from then on keeps
a spare PB, asked for as soon as the previous spare is opened. When the last of
the 1,024 units has been issued the stream moves to the spare and asks for
another, so programs do not wait at the switch. The left PB gets ``BlkClose``
once none of its programs is still in flight.

Unit 1 of a PB is issued only after unit 0 has completed. A reset can cut any
program in flight, and if it cut unit 0 after unit 1 had completed, recovery
would find unit 0 erased, take the PB for an erased one and hand it out again
over a programmed unit. Units further on need no such wait, because recovery
reads past an erased unit in mid-PB (:doc:`recovery`, "Replay"). The wait
holds the stream for one program latency per 1,024 units.

The local tag of a program is its bank number (host 0 and 1, GC 2, scrub 3)
times 16 plus its PU index modulo 16. A bank therefore has at most 16 programs
in flight, and the host stream 32, and PU n + 16 of a batch waits for PU n to
complete. No tag is reused while it is outstanding. The 64 local tags that the
flash command unit gives a client are spent this way.

The packer sends ``BlkProgrammed`` with the PU's LU count when a program
completes with ``FlashOk``. The update engine sends the matching
``BlkCommitted`` after the commit, so the PB's pending count covers every
programmed LU that is not yet committed. Operations of one stream keep their
order. A ``BlkClose`` always follows the last ``BlkProgrammed`` or ``BlkBad``
of its PB.

LB groups and ordering
----------------------

When every PU of the oldest closed batch of a stream has completed, the batch
is read out on ``upd_lu`` one LU per cycle, in LPN order. ``last`` is set where
the next LU belongs to another LB or the batch ends, so each LB group is a run
of consecutive beats. ``pua`` and ``slot`` give the LU's final location (after
any retry), ``tag`` the host tag (0 on GC and scrub), ``src_pua`` and
``src_slot`` the source (NULL and 0 on the host stream) and ``scrub_dir`` the
directory entry (scrub only, 0 otherwise).

Batches of one stream leave in the order they closed, so host batches commit
in close order. The streams share the port round-robin by group: once a stream
sends the first beat of a group it keeps the port until the beat with
``last``, so a group never mixes streams.

Program failures
----------------

A completion with any status other than ``FlashOk`` is a program failure. The
packer sends ``BlkBad`` for the PB, once per PB, and leaves it: the next
program of the stream goes to unit 0 of the spare PB. Note that programs
already on their way still go to the failed PB: at most three sit in the
command registers when the stream takes the failure, and a failure waits in the
completion register while a block-table FIFO is full, with programs issued
meanwhile. The
failed PU is programmed again with the same LUs, slots and offsets, under the
same local tag but with a new PUA, sequence number, timestamp and serial. Its
``first_seq`` stays that of the first program, which the command port keeps
per local tag.
Retries go ahead of new PUs. The batch's LB groups carry the locations of the
final programs. Once the last program in flight to the failed PB has
completed, the packer also sends ``BlkClose`` for it, so the block table sees
every PB it handed out closed.

The scrub stream is the exception: it drops a failed PU instead of programming
it again (see `Scrub stream`_).

Leaving a PB early costs the stream a PB it did not plan for, so the next PB
request of the host or GC stream after a failure in its open PB is a
replacement:
``pb_req_repl_o[s]`` is high with it until the grant. That is the request for
a new spare when the stream had one, and otherwise the request the stream is
already waiting on. The block table serves a replacement from the reserve, so
a failure while the pool is at the reserve does not leave the retry waiting.
A failure in a PB the stream has already left needs no replacement, because
the retry goes to the open PB like any new PU.

For example, the GC stream has opened its spare and its request for a new
one waits at the reserve. A GC program to that PB fails, so the stream leaves
it and has no PB at all. Its waiting request turns into a replacement, is
granted from the reserve, and the retry goes to unit 0 of the new PB.

Scrub stream
------------

The scrub engine starts an LB only when the whole LB is sure to fit the scrub
stream's open PB and its spare, and it learns that from three signals.

``scrub_arm_i`` is a level. While it is high, the scrub stream asks for its
first PB and then for its spare exactly as it would once it held an LU, so the
engine does not have to send an LU to get its room. When the arm falls, the
stream keeps the PBs it holds.

``scrub_room_o`` is high while the scrub stream holds a spare PB, granted but
not opened. It comes straight from the PB register, so it rises in the cycle
after the grant and falls in the cycle after the spare is opened. Note that the
spare is opened when the program for the last unit of the open PB is loaded in
the stream, a few cycles before that program reaches the flash command unit.

``scrub_pending_o`` is high while the scrub stream holds an LU that has not
yet left on ``upd_lu``: from the cycle after the LU is taken on ``scrub_lu``
until two cycles after the transfer of the last beat of the stream's last
batch. A batch waiting for the update port keeps it high too, and so does a
completion that waits in its register for room for its block-table operation.
A failed scrub program is dropped rather than retried (see below), and its
LUs never leave, so they hold pending up only until the output has read past
them. The scrub engine can start its next LB while the update engine still
commits the last one.

Pending covers the wait for the update port because of GC. A scrub LU is a
conditional relocation that commits only while its LPN still maps to the
source unit it was read from. Say scrub copies LPN 5 from unit 0 slot 2 of PB
9, and the group waits for the port while GC relocates LPN 5, erases PB 9 and
the host opens PB 9 again and writes LPN 5 to unit 0 slot 2. Had GC erased PB
9 once the copy was programmed, the host group could commit first and the
scrub group after it, finding LPN 5 at its source again and mapping it to the
old data. With pending held until the transfer, GC erases only after the
update engine has taken the scrub group, and the update engine commits groups
in the order it takes them. The ownership model in :doc:`protocol_models`
found this case. GC's fence signal ``scrub_drain_o`` follows the same rule
for the batches it covers (see below).

Scrub copies are optional, so the scrub stream never waits for a PB while it
holds one. It never asks for a replacement, and it drops PUs instead:

* a scrub program that completes with any status but ``FlashOk`` is not
  programmed again, so ``scrub_pending_o`` does not wait for a retry. Its PU is dropped, and the PB gets its ``BlkBad`` and
  ``BlkClose`` as on every stream;
* a PU whose OOB record is complete while a failure in the open PB has left
  the stream with no PB it may program into (no open PB, or a failed one, no
  spare, and no grant since the failure) is dropped without a program, and so
  is every later PU of the same batch. While the checkpoint's ``hold_i`` is
  high the PU waits instead. Before any failure the stream waits for its PBs
  as the others do, which the scrub engine never lets happen inside an LB.

A dropped PU counts as completed for its batch, sends no ``BlkProgrammed``,
and its LUs are left out on ``upd_lu``. The LU before them carries ``last``
when every later LU of the batch was dropped, and a batch whose LUs were all
dropped sends no group. Each scrub batch holds LUs of one LB only: an LU with
``lb_last`` closes the batch, and ``scrub_lu_ready_o`` stays low until that
close has happened, so a group always ends on the last LU sent. The close also
keeps the last LUs of an LB from waiting for a batch timeout that may be 0.
The output reads past dropped LUs even while the checkpoint's hold stops it at
a group boundary, since they send nothing, and the stream reaches no quiet
point before it has. A snapshot
therefore never names a PU that was dropped without a program, whose stamp
would be stale.

For example, an LB of 1,000 PUs starts with the open PB at unit 900 and a
spare. PUs 0 to 123 fill the open PB, the spare is opened, and the stream's
request for a new spare waits at the reserve. PU 150 fails, so the stream
leaves that PB and holds none. PU 150 is dropped at its completion, PUs 151 to
153, already in flight to the failed PB, complete and stay, and PU 154 finds
no PB, so PUs 154 to 999 are dropped as well. The batch
completes, and the LUs of PUs 0 to 149 and 151 to 153 go to the update engine,
the last of them with ``last``.

GC's erase fence uses the existing ``close_i`` pulse. The pulse closes the scrub
batch if it holds an LU or one is in its input register, so the fence only waits
for the programs and never for the batch timeout. A closed batch that finds the
scrub bank still sending its previous batch waits for the bank. GC waits on
``scrub_drain_o``, which is high in the cycle after a pulse that found a scrub
LU in the sorter or its input register, and in every cycle in which a scrub
batch waits to close (by the pulse or the timeout) or the scrub bank holds a
batch that has not yet left on ``upd_lu``. A bank counts until it is no longer
busy and no beat of it is in the output pipeline, for the reason given with
``scrub_pending_o`` above. Dropped PUs count as completed and send nothing. An
LU handed over while the closed batch still waits for the bank joins that
batch. An LU handed over after the batch has moved into the bank joins a new
batch. Until that batch is closed it does not hold ``scrub_drain_o`` up, so a
batch timeout of 0 cannot stop GC, but it keeps ``scrub_pending_o`` high until
it has left. ``scrub_drain_o`` falls for at least one cycle after the bank's
last beat has left, because the bank takes no new batch before then.

Checkpoint hold and snapshot
----------------------------

The checkpoint raises ``hold_i`` to stop the write path at a point where every
programmed unit is either committed or counted as pending in the block table.
``hold_i`` is sampled into a register, and from the following cycle:

* the shared command port takes no program from a stream. A program taken in
  the cycle ``hold_i`` rises, and those already waiting in the output and skid
  registers, still go to the flash command unit, so at most two programs leave
  after that cycle,
* no new LB group is offered on ``upd_lu``. A group whose first beat was offered
  in or before the cycle ``hold_i`` rises goes on to its last beat, because the
  valid/ready rules do not let an offered beat be withdrawn.

Everything else carries on: LUs are taken and sorted, batches close and are
packed, each stream still loads a program into its own command register, and
completions turn into block-table operations. Each stream's output stops
reading at the next LB boundary. A stream whose waiting program or first beat
cannot move holds its state with the clock off, so a long checkpoint costs no
engine cycles.

``quiet_o`` is high when the packer has reached its quiet point with ``hold_i``
high:

* no program is out at the flash command unit (a counter of programs issued
  and not yet completed is 0) and the output register is empty,
* no completion waits in the completion register,
* no LB group is being sent,
* every block-table FIFO is empty and no ``BlkClose`` is due.

A host batch stalled at the reserve has no program out, so it never holds the
quiet point back. Once the conditions hold, the snapshot is read one stream per
cycle and ``quiet_o`` rises after the third. On an idle packer ``quiet_o`` is
high five cycles after the first cycle with ``hold_i`` high, and it falls in the
cycle after ``hold_i`` falls, before any program can be issued. A PB grant
during the hold can change a stream's start, so it drops ``quiet_o`` for four
cycles while the snapshot is read again. ``snapshot_o`` is valid while
``quiet_o`` is high and does not change then.

``snapshot_o.seq_next`` is the sequence number the next program will carry.
For each stream, ``start[s]`` names the first unit that recovery has to replay:

* If the stream has a batch with at least one program issued and not all of
  its LUs sent on ``upd_lu``, only the oldest such batch counts. Its first LU
  not yet sent decides: ``start[s].seq`` and ``start[s].serial`` are the
  sequence number and PB serial of the first program of that LU's PU, and
  ``start[s].slot`` is the LU's slot. Retries of the PU do not change them.
* Otherwise ``start[s]`` is valid with ``seq_next``, slot 0 and the lowest
  serial of the PBs the stream holds. That is the serial of the PB of the
  program in the stream's command register, if one waits there (it can be the
  PB the stream has just left, when the program takes its last unit), and the
  serial of the open PB otherwise.
* ``valid`` is 0 when the stream holds no PB and has no program waiting.

For example, take a host batch of 60 LUs of 2,000 bytes over four LBs of 15,
packed two to a PU, whose first group has been sent when the hold arrives. The
first LU not sent is LU 15, the first of the second LB, in slot 1 of PU 7 next
to LU 14. ``start[0]`` then holds PU 7's sequence number, the serial of its PB
and slot 1. A GC stream that never held a PB reads valid 0, and an armed scrub
stream with no LU reads valid 1, its open PB's serial and ``seq_next``.

Every first program taken by the command port writes its sequence number and
PB serial into a RAM addressed by bank and PU, which is where the sequence
numbers of a held batch come from. A retry writes nothing there. Its own
sequence number lies above the later PUs of the batch, which may already sit in
the failed PB, and a start taken from it would make recovery drop them
(:doc:`write_path`, "Quiet point"). The first LU not yet sent can already sit in the
output pipeline, where its bank and PU travel with it, because a bank is freed
when its last LU is read.

That RAM entry must still hold the old batch's program when the snapshot reads
it, so a close into a freed bank waits until no LU of that bank is left in the
output pipeline. Without the wait, a stalled update port lets the next batch in
that bank program the same PU numbers, and the start would name one of its
units and lie above every unit of the other bank. With the update port ready
the wait is at most two cycles. During a hold it lasts until the hold falls if
the first beat of a group is parked, and the sorter then fills up to 64 LUs.

``seq_load_valid_i`` loads the sequence counter with ``seq_load_i``. Recovery
uses it after replaying the log, while no program is waiting anywhere in the
packer, and an assertion checks that.

Free-pool reserve
-----------------

The block table holds back a host grant while the free pool is at the reserve.
The host stream then issues no further programs, its banks stay full, the
sorter fills to 64 LUs and ``host_lu_ready_o`` goes low until the grant comes.
The GC and scrub streams have their own PBs, banks and tags and go on
meanwhile. While the host waits for its grant, it holds its clock off.

The reserve counts the PBs the GC stream holds, so the packer gives their
number on ``gc_held_o``: its open PB and its spare, 0 to 2, from the PB
registers. A PB the stream has left but not yet closed is not counted.
``gc_units_o`` gives the units GC can program into without a grant: 1,024
minus the unit reached in its open PB (0 for a failed one), plus 1,024 for a
spare. It reads 0 while ``gc_drained_o`` is low, which is while the GC stream
holds an LU in its input register, its sorter, a bank or the output pipeline. The block table
checks each victim against it (:doc:`interface`, "Free space"), and GC waits
for ``gc_drained_o`` before it judges a scan with a failed lookup. Both are
registered, one cycle behind the stream.
``host_low_o`` is high while the host stream holds no spare and its open PB is
missing or at unit 896 or above, so fewer than 128 units are left to it. The
block table and the front end use it to tell a full drive.

Timing
------

Figures are for an idle unit with every port ready, counted in clock edges
between transfers (``make test-packer``, test ``latency`` and ``perf``).

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - From, to
     - Cycles
   * - transfer of the 64th LU, to the close
     - 2
   * - edge that samples ``flush_i`` or ``close_i`` high, to the close
     - 1
   * - close, to the transfer of the first program (a PU of one LU)
     - 8
   * - last completion of a batch, to its first ``upd_lu`` transfer
     - 5
   * - sustained host rate, random sizes, completions after 30 to 40 cycles
     - 0.561 LU per cycle
   * - the same, completions after 2 cycles
     - 0.895 LU per cycle
   * - first cycle with ``hold_i`` high, to ``quiet_o`` high (idle packer,
       test ``seq_load``)
     - 5
   * - last completion of a scrub batch, to ``scrub_pending_o`` low (test
       ``scrub_arm``)
     - 2

Each stream sorts one LU per cycle, packs two, and issues and sends one. The
sustained host rate is set by the two host banks: a bank is busy from its
close until its last LU has left, which is the packing walk, the program
latency and the output. With 16 programs in flight per bank, a batch of about
40 PUs waits for the flash latency two or three times, which is why the rate
drops to 0.561 when completions take 30 to 40 cycles. The wait for unit 0 of
each new PB takes about 1.5% off both rates.

``scrub_room_o``, ``scrub_pending_o``, ``quiet_o`` and ``snapshot_o`` leave
from registers, and ``hold_i`` and ``scrub_arm_i`` are registered before they
are used. The hold reaches the command port through the
register that already blocks it while the skid register is full, so it adds no
gate to the ready paths into the streams.

The insertion compare of all 64 entries is one pipeline stage, built from byte
compares combined in a tree. The packing walk reads two LUs per cycle and adds
their sizes in its read stage, so that each decision takes one 14-bit add of
the fill. The PU numbers it can reach in a cycle are formed from registers, and
the PU-table writes are decoded from them, so the decisions only select. The
PUA needs no add, because it is the open PB with the unit counter appended.
The 64-bit sequence counter adds one to its lower half only, and its upper
half takes a value incremented a cycle ahead when the lower half wraps.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Array, per stream
     - Size
     - Kind
   * - sorter keys (LPN, size, ``lb_last``, arrival index)
     - 64 x 60 bits
     - flops
   * - keys of each closed batch
     - 64 x 60 bits per bank
     - flops
   * - placement of each LU (PU, slot, offset)
     - 64 x 21 bits per bank
     - flops
   * - PU table (first LU, count)
     - 64 x 10 bits per bank
     - flops
   * - payload (host tag, or source and directory entry), two copies
     - 64 x (banks + 1) x 6 or 75 bits
     - RAM wrapper
   * - PUA of each programmed PU
     - 64 x banks x 40 bits
     - RAM wrapper
   * - sequence number and serial of each PU's first program, all four banks
     - 256 x 128 bits
     - RAM wrapper
   * - ``first_seq`` of each local tag, at the command port
     - 64 x 64 bits
     - flops

The key and placement arrays stay in flops because the sorter compares and
shifts all of them at once, a close copies a whole batch in one cycle, and the
packing walk, issue step and output read them at several positions per cycle.
Each array of one bank stays under 4,096 bits. The payload is read once by the
issue step and once by the output, one LU per cycle each, so it is kept twice
in RAMs addressed by arrival. The sequence numbers and serials are one RAM for
all streams, written as the command port takes a program and read only for the
snapshot, on a clock gate of its own. That gate and the one of the snapshot's
start registers run on flops of the snapshot alone (the hold, the programs
out at the flash and the read step), a little more often than the reads and
writes need, because the streams' quiet flags arrive too late for a gate's
enable. In synthesis (``make synth-packer``) the
GC and scrub payloads, the host PUA table and the sequence RAM map to thirteen
``fakeregfile_128x64`` macros.

Power
-----

Most of the packer runs on a clock from ``thb_clock_gate``, whose enable
``clk_en_o`` gives a cycle late from a flop: the sorters, the closed batches, the packing walk, the slot
stage and the group output. The enable is high while ``rst_ni`` is low and at
the first edge after it, and otherwise only in a cycle with work: an LU to
insert, a close, a pair of LUs to pack, a slot to read into an OOB record, or a
group beat to send. A batch waiting for its timeout, for its completions or
for a PB holds its state with the clock off.

The small parts that react to the ports run on ``clk_i``, so that they need no
engine cycle: the input registers of the LU channels and of the completions,
the tag states and completion counts, the PB logic, the picker of the next PU,
the block-table FIFOs and port, the valid bits of the command registers, the
batch timers and close requests, and the hold, quiet and pending logic. The
command registers themselves have a clock gate of their own that opens only
when a program is loaded.

At a host rate of 5% of the sustained rate the enable is high on 9.3% of
cycles (test ``power_low``). An LU then costs about 3.1 enabled cycles: one to
insert it, half a cycle of packing, one to send it to the update engine and
about 0.6 for the slots of PUs issued one at a time as completions free their
tags.

Ports
-----

All ports are synchronous to ``clk_i``, and every valid/ready channel follows
the rules of :doc:`interface`.

.. list-table::
   :header-rows: 1
   :widths: 32 7 19 42

   * - Port
     - Dir
     - Type
     - Description
   * - ``cfg_i``
     - in
     - ``thb_cfg_t``
     - ``batch_timeout`` (0 for none), other fields unused
   * - ``timestamp_i``
     - in
     - 28 bits
     - time for the OOB record
   * - ``host_lu_valid_i``, ``host_lu_ready_o``, ``host_lu_i``
     - in
     - ``thb_host_lu_t``
     - host LU (tag, LPN, size) from the front end
   * - ``flush_i``
     - in
     - 1 bit
     - level, closes the host batch
   * - ``gc_lu_valid_i``, ``gc_lu_ready_o``, ``gc_lu_i``
     - in
     - ``thb_reloc_lu_t``
     - LU relocated by GC
   * - ``scrub_lu_valid_i``, ``scrub_lu_ready_o``, ``scrub_lu_i``
     - in
     - ``thb_reloc_lu_t``
     - LU rewritten by scrub, ``lb_last`` on the last LU of each LB
   * - ``close_i``
     - in
     - 1 bit
     - pulse, closes every batch that is not empty
   * - ``scrub_arm_i``
     - in
     - 1 bit
     - level, the scrub stream holds an open PB and a spare even with no LU
   * - ``scrub_room_o``
     - out
     - 1 bit
     - the scrub stream holds a spare PB
   * - ``scrub_pending_o``
     - out
     - 1 bit
     - the scrub stream holds an LU whose program has not completed
   * - ``hold_i``
     - in
     - 1 bit
     - level from the checkpoint, stops programs and new groups
   * - ``quiet_o``
     - out
     - 1 bit
     - ``hold_i`` high and the packer at its quiet point
   * - ``snapshot_o``
     - out
     - ``thb_wr_snapshot_t``
     - next sequence number and each stream's start, valid while ``quiet_o``
       is high
   * - ``seq_load_valid_i``, ``seq_load_i``
     - in
     - 64 bits
     - pulse, loads the sequence counter
   * - ``clear_i``
     - in
     - 1 bit
     - level, format or recovery runs: the streams drop their PBs
   * - ``pb_req_valid_o``, ``pb_req_ready_i``
     - out
     - 3 bits
     - PB request per stream (bit = ``thb_stream_e`` value)
   * - ``pb_req_repl_o``
     - out
     - 3 bits
     - the stream's request is a replacement after a program failure
   * - ``gc_held_o``
     - out
     - 2 bits
     - PBs the GC stream holds, open and spare
   * - ``host_low_o``
     - out
     - 1 bit
     - the host stream holds fewer than 128 units
   * - ``pb_gnt_valid_i``, ``pb_gnt_i``
     - in
     - ``thb_pb_grant_t``
     - granted PB and its serial, no ready, one stream per cycle
   * - ``blk_op_valid_o``, ``blk_op_ready_i``, ``blk_op_o``
     - out
     - ``thb_blk_op_t``
     - ``BlkProgrammed``, ``BlkBad``, ``BlkClose``
   * - ``flash_cmd_valid_o``, ``flash_cmd_ready_i``, ``flash_cmd_o``
     - out
     - ``thb_flash_cmd_t``
     - programs
   * - ``flash_cpl_valid_i``, ``flash_cpl_ready_o``, ``flash_cpl_i``
     - in
     - ``thb_flash_cpl_t``
     - completions (status and ID are read)
   * - ``upd_lu_valid_o``, ``upd_lu_ready_i``, ``upd_lu_o``
     - out
     - ``thb_upd_lu_t``
     - LB groups of completed batches
   * - ``idle_o``
     - out
     - 1 bit
     - every batch empty, no program in flight, no operation waiting
   * - ``rest_o``
     - out
     - 1 bit
     - ``idle_o`` leaving out the streams' PB requests
   * - ``events_o``
     - out
     - ``thb_event_t``
     - all 0, because bad blocks are counted by the block table from
       ``BlkBad``
   * - ``clk_en_o``
     - out
     - 1 bit
     - enable of the gated clock, one cycle late

A completion waits in a register on the free clock until every stream has room
for a block-table operation, and is then taken by its stream. The register
keeps the completion port off every path into the streams.

Reset
-----

While ``rst_ni`` is low every ready and valid output is low. The first transfer
can happen at the second rising edge of ``clk_i`` after ``rst_ni`` rises. A
reset drops every batch, every open PB and every program in flight, and the
sequence counter restarts at 0. Recovery rebuilds the block table and the
program order from flash, as :doc:`write_path` describes, and then loads the
counter through ``seq_load_i``.

Format and recovery can also run without a reset, on a quiet packer
(:doc:`interface`, "Format and recovery without a reset"). The top then holds
``clear_i`` high while they run, and each stream drops its open PB, its spare
and its write pointer, as a reset would. The PBs mean nothing to the table
that format or recovery builds, and a stream that kept one would program it
after the pool had handed it out again. A PB request that is out stays out,
because the block table holds its requests off over the same time and serves
them from the new table afterwards. A grant that was already under way when
``clear_i`` rose came from the old table and is dropped. The sequence counter
is kept. ``rest_o`` tells the top that the packer is quiet enough for these
commands: it is ``idle_o`` without the PB requests, since a request can wait
at the reserve for good while ``CTRL.ENABLE`` is 0.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Outcome
   * - program completes with a status other than ``FlashOk``
     - ``BlkBad`` once per PB, the PB is left, the PU is programmed again in
       the spare or a replacement PB
   * - free pool at the reserve
     - host grant held by the block table, host LUs back up
   * - completion for a tag that is not outstanding
     - not expected, since the flash command unit drops it, and an assertion
       fires

Assertions
----------

Every module checks its handshakes (valid and payload held until the
transfer). The sorter checks that the batch stays within 64 LUs and in LPN
order and that each insert lands in one place. The packing walk checks that a
PU stays within 4,096 bytes and 8 LUs and that a 4,096-byte LU starts a PU of
its own. The issue step checks that a local tag is never loaded while in
flight, that every completion names a tag in flight, the tag states, and that
the picker and command registers on ``clk_i`` only move in engine cycles. The
PB logic checks that grants come only against a request, that no program
is issued without an open PB and that a spare is only held behind an open PB.
The output checks that a parked first beat is never taken. The snapshot logic
checks the count of programs out, that nothing is issued or stamped while the
hold is in effect or the packer is quiet, and that the snapshot holds still
while ``quiet_o`` is high. The top checks that at most one grant arrives
per cycle, that nothing is taken in reset, that a group keeps one stream,
that the skid register of the command port is only filled behind the output
register, and that the sequence counter is only loaded while no program
waits.
