Scrub engine
============

The scrub engine (``thb_scrub``, ``rtl/scrub``) rewrites cold, fragmented LBs
so that the update engine can store them in block form. Every scrub token lets
it scan a few LBs from a cursor for a candidate: an LB whose descriptor is old
enough and has enough page-mapped positions. A candidate is then checked by
looking up all 1,024 LUs through the front end's background port, and only a
fully mapped LB is scrubbed. For such an LB the engine looks the LUs up again,
reads the OOB record of every source PU for the LU sizes, and hands the LUs
that still check out to the packer's scrub stream in LPN order. Each LU is a
conditional relocation from its looked-up source, so a host write that lands
first always wins.

We scrub only fully mapped LBs because an LB with an unmapped LU can never
reach block form. Its NULL runs count in ``pm_count``, so after a rewrite it
would still pass the scan and be scrubbed again every time its age passed
``scrub_age``. The descriptor header cannot tell a NULL run from a written one,
which is why the engine has to ask the lookup path.

The engine has five parts:

* ``thb_scrub`` holds the token, the erase fence, the LB control, the events
  and the clock gate
* ``thb_scrub_scan`` walks the directory and the descriptor headers through
  the cache
* ``thb_scrub_lookup`` sends the background lookups of both passes, decides the
  check and writes the answers of the rewrite into the window
* ``thb_scrub_reads`` walks the window in position order, issues the OOB
  reads, keeps the records and checks each LU against its record
* ``thb_scrub_out`` holds one LU back for ``lb_last`` and offers the LUs to the
  packer

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Port
     - Use
   * - ``cfg_i``
     - ``enable``, ``lb_count``, ``dir_base``, ``heap_base``, ``scrub_scan``,
       ``scrub_age`` and ``scrub_count`` are read
   * - ``timestamp_i``
     - the current timestamp, for the age of a descriptor
   * - ``token_i``
     - one-cycle pulse from the timers every ``SCRUB_PERIOD`` ticks
   * - ``gc_needed_i``
     - ``avail`` below ``GC_THRESHOLD``: no scan and no new LB
   * - ``clear_i``
     - one-cycle pulse as ``CMD.FORMAT`` or ``CMD.RECOVER`` is taken: both
       marks are dropped
   * - ``arm_o``, ``room_i``, ``pending_i``
     - the packer's ``scrub_arm_i``, ``scrub_room_o`` and ``scrub_pending_o``
   * - ``fence_req_i``, ``fence_pbn_i``, ``fence_ack_o``
     - GC's erase fence (see `Erase fence`_)
   * - ``bg_req_*``, ``bg_rsp_*``
     - background lookups on ids 8 to 15
   * - ``cache_req_*``, ``cache_rsp_*``
     - cache client ``ClientScrub``, reads only
   * - ``flash_cmd_*``, ``flash_cpl_*``
     - flash client ``FlashClientScrub``, ``FlashReadOob`` only
   * - ``scrub_lu_valid_o``, ``scrub_lu_ready_i``, ``scrub_lu_o``
     - ``thb_reloc_lu_t`` to the packer, ``scrub_dir`` 0
   * - ``busy_o``
     - a scan or a check runs, or an LB is wanted or in progress
   * - ``events_o``
     - ``scrub_lb_done``, ``scrub_dropped``, ``read_uncorrectable`` and
       ``mem_err``, one-cycle pulses, every other field 0
   * - ``clk_en_o``
     - the clock enable, registered, for ``ACTIVE_SCRUB``

``bg_rsp_ready_o`` and ``flash_cpl_ready_o`` are high in every cycle after the
first one following reset. Every lookup has its window entry and every read
its record row before it is sent, so an answer never has to wait.

Tokens and the scan
-------------------

A token is kept until it is used, and at most one is kept, so tokens that
arrive during a long LB start one scan afterwards. A token is used when the
engine is idle, ``gc_needed_i`` is low and ``cfg_i.enable`` is 1. With
``scrub_scan`` 0 the token is spent and nothing is read.

The engine scrubs only while the block is online. A token that arrives while
``cfg_i.enable`` is 0 is dropped, and the kept token is dropped when it falls.
An LB that has passed its check and waits to start is given up then, as when
``gc_needed_i`` rises. A scan or a check pass already running goes on, and
the LB it passes is given up. An LB already being rewritten is finished.

The scan looks at up to ``scrub_scan`` LBs, starting at the cursor and wrapping
from ``lb_count - 1`` to 0, and stops at the first candidate. For each LBN it
reads the directory line holding ``DIR_BASE + 4 * LBN``, unless the line it
read last in this scan already holds that entry (16 entries per line). An
entry of 0 is skipped. For any other entry ``e`` it reads the line holding the
16-byte header at ``HEAP_BASE + 16 * e``. The LB is a candidate when all of
these hold:

* the header's ``lbn`` is the LBN, so the heap block has not been recycled
* ``pm_count`` is at least ``scrub_count`` and at least 1
* ``timestamp_i - timestamp``, taken modulo 2^28, is at least ``scrub_age``

The reads are lock-free, so a header can belong to a block freed and reused
since the directory was read. The LBN check catches that case. A cache error
response skips the LB and pulses ``mem_err``. After a failed directory read the
next LBN reads its line again. The cursor always ends on the LBN after the last
one looked at, candidate or not.

For example, with ``scrub_scan`` 8, the cursor at 30 and candidates at 33 and
35, the scan reads the lines of LBNs 16 to 31 and 32 to 47 once each, reads the
headers of LBNs 30 to 33, stops at 33 and leaves the cursor at 34. The next
token starts at 34 and finds 35. The scan keeps one cache read in flight,
which is enough for a few dozen LBs per token.

LB just rewritten
~~~~~~~~~~~~~~~~~

The update engine commits a rewrite well after the packer has taken its last
LU, because the programs have to complete first. Until then the header still
shows the LB page-mapped, and its timestamp is that of the last group
committed so far, which can already be older than ``scrub_age``. A scan in that
gap would pick the same LB again and rewrite it a second time.

So the engine keeps marks for the last two LBs it rewrote. When a rewrite
ends after handing at least one LU, its LBN and the timestamp of the cycle in
which it ends, one cycle after the packer took the last LU (the end stamp),
become the newest mark, and the older of the two marks is dropped. The scan
passes over a marked LB, as it does over any LB that is not a candidate,
while the header it reads is dated before that mark's end stamp, taken modulo
2^28 (``timestamp - end`` at 2^27 or more). The last group of the rewrite is
taken by the update engine after the end, and every group writes the header
with a new timestamp even when none of its LUs applies, so the header is at
or after the end stamp once the rewrite has been committed. The first scan
that reads such a header drops the mark and judges the LB by that header like
any other. A mark is only looked at when the scan reads the header and the
header names the LB. Other LBs are scanned as usual meanwhile. A reset drops
both marks, and so does ``clear_i``, which pulses when a format or a recovery
starts, because the headers that follow no longer come from those rewrites.

Two marks are enough. The packer's scrub stream has a single bank, and a
rewrite starts only while ``pending_i`` is low, so the rewrite after next
cannot start before the packer has passed every group of the older LB to the
update engine, which commits groups in order.

Three cases are worth knowing. If the last group of a rewrite fails in the
update engine, the header keeps its old timestamp, and the LB is passed over
until two more LBs have been rewritten. It is then scrubbed again, which is
what a failed rewrite needs. A host or GC group on the LB that commits after
the end stamp drops the mark early. The header is then fresh, so the LB comes
back only after ``scrub_age``, and a second rewrite happens only if the
rewrite's own last group is still held back by then (for example behind a
long checkpoint). Such a rewrite only costs a copy, because every LU is a
conditional relocation. A header written 2^27 or more steps after the end
stamp looks older than it, and the LB is then passed over until its mark is
pushed out.

For example, say LB 1 is rewritten and the packer takes its last LU at
timestamp 4,940. The LB's header still reads timestamp 4,806 and
``pm_count`` 1,024, so the next scan passes over LB 1 although it is old and
page-mapped enough, and goes on to LB 2. Once the last group has been
committed, the header reads 4,951 and ``pm_count`` 0. The next scan that
reaches LB 1 drops its mark and passes over it because its ``pm_count`` is 0.

Check pass
----------

The candidate's 1,024 LUs are looked up in position order on ids 8 to 15,
with up to eight in flight, as in the rewrite below. The answers are not kept.
The check fails on the first answer that is ``RspUnmapped`` or an error
status, after which no further lookup is sent and the engine waits for those
still in flight. It passes once all 1,024 have answered ``RspOk``. The check
makes no OOB read and hands nothing to the packer, and ``arm_o`` stays low
through it, so a rejected LB never makes the packer take a spare PB.

A rejected LB ends the token's work. The scan does not go on with the rest of
its budget, because each check can cost as many lookups as a whole scrub and
we want one token to start at most one. The cursor is already past the
rejected LB, so the next token goes on from the LB after it. A rejected LB
raises no event.

The result cannot go stale before the rewrite. An LU that has been written
never becomes unmapped again (there is no trim), so an LB found fully mapped
stays so. Host writes and GC relocations only move LUs, and the rewrite looks
them up afresh.

The check pauses, sending no new lookup, while a fence is up. The lookups in
flight still complete. A GC shortage (``gc_needed_i`` high) ends the check
instead: no further lookup is sent, and once those in flight have answered the
engine goes idle as after a rejected LB.

For example, take candidates at LBNs 0 to 3 where LBN 0 has LUs 512 to 1,023
unmapped. The first token checks LBN 0. The lookup of position 512 answers
``RspUnmapped``, the lookups already sent after it complete, and the engine
goes idle with nothing handed. The second token scans from LBN 1, checks it
and scrubs it.

Scrubbing an LB
---------------

Once the check passes, ``arm_o`` goes high and the LB waits until
``room_i`` is high, ``pending_i`` is low and no fence is up. If
``gc_needed_i`` is high in the meantime, the engine gives the LB up: ``arm_o``
falls and the engine goes idle, and the LB is found again when the cursor next
comes round to it. An LB that is already running is finished. We give the LB
up rather than wait, because the armed stream holds its PBs out of the pool,
and a pool that cannot reach ``GC_THRESHOLD`` (the streams hold up to six PBs,
and PBs go bad) would keep the engine busy for good. The whole LB then fits the stream's open PB and its spare, so the
stream never waits for a PB inside an LB. When a scrub program fails, the
packer drops the copies it cannot program rather than wait for a PB
(:doc:`packer`, "Scrub stream"). The engine does not see this: the LB ends as
usual, ``scrub_lb_done`` still pulses, and the LUs that were dropped stay where
they were until a later rewrite. ``arm_o`` stays high until the last
LU has been handed.

Lookups
~~~~~~~

The lookups go out in position order, one per cycle, on whichever of ids 8 to
15 is free. LU ``i`` gets window entry ``i mod 64``, and a lookup is sent only
while fewer than 64 positions separate it from the oldest LU still in the
window. The answer is registered and then written into the entry: mapped or
not, PUA and slot. An LU that answers with an error status here is skipped.
``RspUnmapped`` cannot follow a passed check, but it would be skipped the same
way.

OOB reads
~~~~~~~~~

A resolver walks the window in position order behind the answers. A mapped LU
whose PUA equals that of the previous mapped LU shares its read. Any other
mapped LU starts a ``FlashReadOob`` of its PUA on the next of 64 local tags,
taken in turn. A tag comes round again only after 64 further reads, by which
time the hand-off has passed every LU of its last read, and the resolver also
waits while the tag is still in flight. The completion is registered, and the
next cycle writes the record's row of a 64 x 192-bit RAM (three
``fakeregfile_64x64``). Each slot keeps three things: whether the slot is below
``count`` and its LPN lies in this LB, the LPN's position, and the LU's size
(the next slot's offset minus its own, and ``end_offset`` minus its own for the
last slot).

Hand-off
~~~~~~~~

The hand-off walks the window behind the resolver. An LU with a read waits for
its record, whose row is read as the LU leaves the window. In the next cycle
the LU is checked: the read was ``FlashOk``, and its slot is in the LB and at
the LU's own position. An LU that fails is skipped, and a failed read counts
``read_uncorrectable`` once when its status is ``FlashUncorrectable``.

An LU that passes goes to the hold register, and the LU held before it moves
to the output with ``lb_last`` 0. When the window has nothing left, the held
LU goes out with ``lb_last`` 1. ``scrub_lb_done`` pulses when that LU is taken
by the packer. An LB that hands no LU raises no ``scrub_lb_done``.

Lookups, reads and the hand-off all overlap. With lookups of 10 to 20 cycles
and reads of 30 cycles, the eight lookup ids set the rate, as they do for GC.
With slow reads the window sets it instead, at about 64 LUs per read latency,
because an LU holds its window entry until its record has been checked. With
four LUs per PU that is 16 reads in flight. Scrub is a background task paced by
its tokens, so we keep the window small: its PUAs are flops, which the fence
compares all at once.

Erase fence
-----------

GC raises ``fence_req_i`` with ``fence_pbn_i`` before it erases a victim. Both
are registered on the free clock, and the first cycle of a fence opens the
clock gate so that every LU held in the window marks itself dropped when its
source PB is the victim. A fence during the check pass only pauses it, since
the check holds no LU. During the rewrite, while the fence is up:

* no lookup or OOB read is sent (one already in the request register still
  goes out, because a valid request cannot be withdrawn)
* every LU that reaches the window or leaves it is compared with the victim
  and dropped on a match, with one ``scrub_dropped`` pulse per LU
* an LU in the hold register whose source is the victim is offered to the
  packer at once with ``lb_last`` 1, as soon as the output register is free
* LUs whose source is elsewhere keep going, as far as the reads already in
  flight allow

``fence_ack_o`` rises three cycles after ``fence_req_i`` at the earliest,
once no lookup or read of the engine is in flight, the hold register holds no
LU of the victim, and the LU on offer to the packer, if any, is not from the
victim. An offered LU cannot be taken back, so the acknowledgement waits until
the packer takes it, and GC's close and wait on ``scrub_drain_o`` then cover
its copy. The acknowledgement stays high until ``fence_req_i`` falls. The drop
marks stay after the fence, so no LU found in the victim during the fence is
handed later.

Every scrubbed LB starts a new PU, whatever the fence drops. The packer starts
a new PU after every LU with ``lb_last``, so it is enough that the last LU
handed for each LB carries it. An LU leaves the hold register in one of three
ways: with ``lb_last`` 0 when the next LU of the LB arrives, with ``lb_last``
1 when the window has nothing left, or with ``lb_last`` 1 when a fence flushes
it as above. The hold register is never emptied by a drop, so the last LU
handed always leaves one of the two later ways. We flush rather than drop the
held LU because its successor may never come (the victim often holds the rest
of the LB), and an LU already offered without ``lb_last`` cannot be changed.

A flush ends a run of the LB early, so LUs of the same LB that survive the
fence start a new PU of their own. Those LUs cannot give block form anyway,
since the LUs dropped between them are relocated by GC. ``scrub_lb_done``
still pulses once per LB that handed an LU, when the window is empty and the
packer has taken the last LU.

For example, say LUs 0 to 599 have been handed, LU 600 is held, LUs 601 to
660 sit in the window, and GC fences PB 7, the source of LUs 600 to 1,023. LU
600 is offered with ``lb_last`` 1, and LUs 601 to 660 are dropped with 60
``scrub_dropped`` pulses. The lookups of LUs 661 on are sent after the fence,
find those LUs where GC moved them, and hand them from there. They start a
new PU, and LU 1,023 goes out with ``lb_last`` 1. Had the fence come after
every lookup was answered, LUs 601 to 1,023 would all be dropped, and LU 600
would be the last LU of the LB.

Clock gate
----------

The engine runs behind its own clock gate. Its work in a cycle is a lookup,
read, completion, answer, record or LU that can move, a request the scan can
make or an answer it can take, a token that can be used, a check that can
end, an LB that can start, the first cycle of a fence, or an event to clear.
Those terms run deep through the stages, so the enable is a flop set after
every cycle with work (and in reset), ORed with the wake terms: a usable
token, a GC shortage in the check, room, the packer's pending flag or a
shortage while an LB is wanted, either edge of the registered fence, and the
handshakes, answers and completions at the cache, lookup, flash and packer
ports. The clock runs in every cycle with work and in the cycle after it. The
token, the fence inputs and the acknowledgement are registers on the free
clock. While a scan waits for the cache, a check waits for its answers, or an
LB waits for room or for the fence, the clock is off. With a token every 2,000
cycles, a budget of four LBs and no candidate, the enable was low on 98.5% of
cycles (``idle_power``).

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - From
     - To
   * - lookup answer taken in cycle n
     - window entry written at the end of n + 1
   * - window entry ready for the resolver in cycle n
     - ``flash_cmd_valid_o`` in n + 1
   * - completion taken in cycle n
     - record row written at the end of n + 1
   * - LU with its record leaving the window in cycle n
     - checked in n + 1, in the hold register from n + 2

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Hand-off rate of one LB, four LUs per PU
     - Result
   * - lookups of 10 to 20 cycles, reads of 30 cycles (``perf``)
     - 0.435 LUs per cycle (1,024 in 2,353)
   * - lookups of 4 cycles, reads of 30 cycles (``perf_fast``)
     - 0.959 LUs per cycle (1,024 in 1,068)
   * - lookups of 10 to 20 cycles, reads of 2,000 to 4,000 cycles
       (``slow_flash``)
     - 0.017 LUs per cycle (1,024 in 58,763)

The rate counts from the first lookup of the rewrite to the last LU taken by
the packer. The check pass comes before it and took 2,351 cycles with lookups
of 10 to 20 cycles and 1,032 cycles with lookups of 4 cycles.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Synthesis, ASAP7 slow corner, 1,876 ps (``make synth-scrub``)
     - Result
   * - cells, of them registers
     - 26,782, 5,453
   * - macros
     - 3 ``fakeregfile_64x64``
   * - worst slack, netlist timing
     - +5 ps
   * - worst slack, with the estimate of wires and clock tree
     - +1 ps

Synthesis trades spare time for area, and reports that a build for speed
would have about 550 ps to spare. With the estimate of wires, the latest path
runs from ``HEAP_BASE`` through the header address add into the scan's
request register, and in the netlist it ends at the hand-off register. The window's PUA flops, which the 64 comparators
against the fenced PBN read, account for about half of the registers.

The hand-off does not look at the fence compare of the head entry, only at its
registered drop mark. Taking the compare as well put the head mux, the 64 PBN
compares and the record's loaded bit in one path, which had a netlist slack
of -90 ps. An LU that leaves the window in the first cycle of a fence is
dropped one cycle later in the hand-off register instead.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - cache error on a directory or header read
     - the LB is skipped, ``mem_err``
   * - check lookup answered ``RspUnmapped`` or an error status
     - the LB is not scrubbed
   * - rewrite lookup answered with an error status
     - the LU is skipped
   * - OOB read ``FlashErased``, or any status but ``FlashOk``
     - the LUs of that read are skipped
   * - OOB read ``FlashUncorrectable``
     - the same, and ``read_uncorrectable``
   * - OOB slot at or above ``count``, or holding another LPN
     - the LU is skipped, because the mapping is stale
   * - OOB ``count`` above 8
     - taken as 8

A reset abandons the LB in hand. Lookups and reads in flight are forgotten on
both sides, the cursor returns to 0 and no token is kept.

Assertions
----------

Each module checks its handshakes and known values, and these invariants:

* lookups and answers use ids 8 to 15 only, and an answer names a busy id
* the check pass writes no window entry and issues no OOB read, and each pass
  starts with no lookup in flight
* no window entry is written while it still holds an LU, and no lookup is
  more than 64 positions ahead of the hand-off
* no local tag is sent while it is outstanding, every completion names an
  outstanding tag of ``FlashClientScrub`` (a shadow bitmap), and no record is
  read while its read is in flight
* no read is issued during a fence, the acknowledgement comes only with
  nothing in flight, and the fenced PBN holds while the fence is up
* LUs leave in increasing LPN order, only during an LB, with ``scrub_dir`` 0
* an LB that handed an LU ends with ``lb_last`` on its last LU, and a held LU
  leaves with ``lb_last`` outside the end of an LB only during a fence
* an LB starts only with room and nothing pending, and a scan only while the
  engine is idle

Testbench
---------

``make test-scrub`` runs the SystemVerilog bench ``dv/scrub/thb_scrub_tb.sv``
over the tests in ``dv/scrub/tests.list``. The bench plays the cache (the
directory and the headers, with latency, backpressure and lines that answer
with an error), the front end's background port (a map from LPN to status,
PUA and slot, answers after a random latency in any order), the flash (records
built by the bench with their sizes, reads in any order, uncorrectable and
erased PUs that still carry a record), the packer (random ready, room and
pending), GC's fence and the update engine's commit of each rewrite, which
writes the LB's header anew, stamped at once, some tokens later, or never.

Expected values come from the bench's own models. A reference scan walks the
same rules over the bench's directory and headers, with its own two marks, and
gives the LB found, the cache reads and the errors. When the check pass of a candidate starts, the
bench works out from its own map whether all 1,024 LUs are mapped. A fully
mapped LB must then raise ``arm_o`` after exactly 1,024 check lookups, and any
other LB must go idle without ``arm_o``, after at least one lookup the bench
answered with something other than ``RspOk``. At the end of each LB the bench
lists, from what
it answered to each lookup and the records it programmed, the LUs that must be
handed with their sizes and sources. The handed LUs must be exactly those, in
LPN order, except LUs of a fenced PB, which must be matched by drop events.
With no fence the number of OOB reads must equal the number of runs of equal
PUAs. The bench also checks that no lookup or read starts during a fence, that
the acknowledgement comes with nothing of the engine's in flight, that no LU of
a fenced PB is handed after the acknowledgement and no read goes to it, that
nothing of the rewrite is looked up or handed before a cycle with room, that
the check pass makes no OOB read, that each LPN is looked up once in each
pass, and that the event counts match.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Case
   * - ``basic``
     - four LBs, three candidates, ports always ready. The rewritten LBs are
       not scrubbed again until they are older than ``scrub_age``.
   * - ``rewrite``
     - rewrites committed late, with an older timestamp than the end, never,
       and across the timestamp wrap. Every LB is a candidate, so only the
       marks keep a rewritten LB from being picked again.
   * - ``scan``
     - 200 LBs of every kind (no entry, recycled, young, low count, zero
       count), cache errors, budgets from 0 to 40, ``scrub_count`` 0
   * - ``random``
     - rewrites committed up to two tokens late, backpressure everywhere, long and scattered latencies, LBs with
       unmapped LUs or failed lookups, failed lookups in the rewrite, stale
       slots, foreign LPNs, failed reads, OOB counts above 8, room and pending
       toggling
   * - ``partial``
     - candidates with LUs 512 to 1,023 unmapped, with every other LU
       unmapped, and fully mapped. Only the fully mapped ones are scrubbed.
   * - ``last_unmapped``
     - candidates with only LU 1,023 unmapped, only LU 1,023 failing its
       lookup, and only LU 0 unmapped, between fully mapped ones
   * - ``fence_check``
     - fences during the check pass only. Every LB must pass, with no drop.
   * - ``fence_tail``
     - a fence on the PB holding the last 256 LUs of each LB, raised once
       every lookup has been answered while the packer takes one LU in ten
       cycles. The held LU must be handed with ``lb_last`` and the rest
       dropped.
   * - ``fence``
     - GC fences at random moments of the check pass and the rewrite, mostly
       on a PB of the LUs just looked up, held for up to 200 cycles and
       sometimes raised again right after one ends. PBs hold four units each, and the packer stalls for hundreds of
       cycles now and then.
   * - ``room``
     - an LB that waits for room and then for ``pending_i``
   * - ``gc_needed``
     - tokens held while ``gc_needed_i`` is high, ten tokens during one LB,
       a check pass ended and a wanted LB given up when ``gc_needed_i``
       rises, an LB running on, and the LB found again by a later token
   * - ``offline``
     - tokens dropped while ``enable`` is 0, also one held behind
       ``gc_needed_i`` when ``enable`` falls, a wanted LB given up when it
       falls, and LBs scrubbed again once it is 1
   * - ``reset``
     - reset in the middle of an LB, then more LBs
   * - ``wrap``
     - ages across the timestamp wrap
   * - ``perf``, ``perf_fast``, ``slow_flash``
     - one LB of 256 PUs of four LUs, with the latencies of the table under
       `Timing`_
   * - ``idle_power``
     - the clock enable with rare tokens and no candidate

Every test passes. In every test the last LU handed for each LB must carry
``lb_last``.

``make coverage-scrub`` runs the same list in Verilator with line coverage.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines
     - Branches
   * - ``thb_scrub.sv``
     - 76 of 78
     - 30 of 30
   * - ``thb_scrub_scan.sv``
     - 101 of 102
     - 52 of 52
   * - ``thb_scrub_lookup.sv``
     - 59 of 59
     - 22 of 22
   * - ``thb_scrub_reads.sv``
     - 134 of 134
     - 55 of 55
   * - ``thb_scrub_out.sv``
     - 41 of 41
     - 12 of 12

The lines missed are ``default`` arms of case statements, which the
enumerations cannot reach.
