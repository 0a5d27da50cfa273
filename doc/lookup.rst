Lookup engine
=============

The lookup engine (``thb_lookup``) translates one LPN per request into a PUA
and slot by reading the directory entry and the LB's descriptor through the
descriptor cache. The descriptor format, rank, select and the translation rules
are those of :doc:`descriptor`. The engine reads only the lines that position
``p`` needs, so a lookup of a block-form descriptor costs two to six line reads
and one of a page-mapped position up to fifteen.

Sixteen contexts each hold one lookup. They share:

* one cache client port, issuing one line read a cycle;
* the response capture, which steers each returned line by its request id;
* one rank pipeline that takes one 512-bit plain map line per cycle;
* a line buffer that holds run-length map lines and the header lines;
* four run-length decode lanes, each decoding a map of its own at four entries
  a cycle, or eight when the entries are at most five bits wide;
* one step pipeline that does the arithmetic between read phases and computes
  the final PUA and slot;
* the unlock and response outputs.

A context waiting for the cache holds its state with the clock off (see
`Clock gating`_).

Ports
-----

All ports are synchronous to ``clk_i``. Valid and payload hold until the
transfer on every valid/ready channel, and no channel transfers while
``rst_ni`` is low.

.. list-table::
   :header-rows: 1
   :widths: 30 7 20 43

   * - Port
     - Dir
     - Type
     - Description
   * - ``cfg_i``
     - in
     - ``thb_cfg_t``
     - ``dir_base``, ``heap_base`` and ``heap_size`` are used; they must not
       change while lookups are in flight
   * - ``req_valid_i``, ``req_ready_o``, ``req_i``
     - in
     - ``thb_lookup_req_t``
     - lookups (class, id, LPN), granted a shared lock by the front end
   * - ``rsp_valid_o``, ``rsp_ready_i``, ``rsp_o``
     - out
     - ``thb_lookup_rsp_t``
     - one response per lookup (class, id, status, slot, PUA)
   * - ``unlock_valid_o``, ``unlock_ready_i``, ``unlock_o``
     - out
     - ``thb_unlock_t``
     - one lock release per lookup (class, id)
   * - ``cache_req_valid_o``, ``cache_req_ready_i``, ``cache_req_o``
     - out
     - ``thb_cache_req_t``
     - line reads (``CacheRead`` only)
   * - ``cache_rsp_valid_i``, ``cache_rsp_i``
     - in
     - ``thb_cache_rsp_t``
     - read data, taken on every cycle it is valid (no ready)
   * - ``events_o``
     - out
     - ``thb_event_t``
     - ``desc_err`` and ``lookup_err_rsp``; the other fields are 0
   * - ``clk_en_o``
     - out
     - 1 bit
     - the engine's clock enable, one cycle late, for the activity counter

``req_ready_o`` is high while at least one context is free. It comes from a
flop, so a request offered in the first cycle after reset is taken in the
second. The class and id of a request come back unchanged on its unlock and its
response. Responses leave in any order, round-robin over the finished contexts.

Every response status is one of ``RspOk`` (PUA and slot valid), ``RspUnmapped``,
``RspErrDesc`` or ``RspErrMem``. On anything but ``RspOk`` the PUA is NULL and
the slot 0. ``events_o.desc_err`` pulses in the cycle after a ``RspErrDesc``
response is taken, and ``events_o.lookup_err_rsp`` in the cycle after any
``RspErrDesc`` or ``RspErrMem`` response is taken. Both come from flops, as
does ``clk_en_o``.

Unlock before response
~~~~~~~~~~~~~~~~~~~~~~

A context sends its unlock once its last line read has returned and no further
read can follow. Its response is loaded into the response register only in the
cycle after the unlock was taken, so ``rsp_valid_o`` for a lookup always rises
at least two cycles after its unlock transfer. Backpressure on ``rsp_ready_i``
therefore never holds a lock.

Contexts
--------

A context runs through up to four phases. In each phase it issues the line
reads of that phase together, waits until every one of them has returned and
been processed, and then passes once through the step pipeline, which decides
the next phase and its reads or the response. The Dir phase is the exception:
its step is a single cycle right after the directory line is captured. A
block-part lookup therefore waits for at most three dependent reads (directory,
header, maps) and a page-mapped one for four (the ppa and cm1 follow sm).

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Phase
     - Reads
     - Step at the end of the phase
   * - Dir
     - the directory line
     - in the cycle after its capture: entry 0 gives ``RspUnmapped``;
       otherwise the descriptor start ``heap_base + 16 * entry`` and the heap
       bound check
   * - Header
     - the header line, and the next line as soon as the header has arrived
       when the header fills the last 16 bytes of its line and its flags call
       for bp1 or a map
     - header checks, map-header byte checks and the word offset of every map
       and of the ppa; without AM and CM, the final PUA and slot
   * - Map A
     - am, and held back behind every other read, sm when SM is set and cm0
       when CM is set (only with AM)
     - am[p]; for the block part the final PUA and slot, for a page-mapped
       position ``r = rank(sm, p + 1)``, ``pbase = last(sm, p)`` and the sm
       checks
   * - Map B
     - cm0 when there is no AM, or the ppa entry and cm1 for a page-mapped
       position
     - the final PUA and slot

A lookup without AM goes from Header straight to Map B when CM is set. An
error, a missing descriptor and a NULL run end the lookup at the step where
they are found.

Each context's cache request id is ``{context, slot}`` (4 bits each), and a
slot has at most one read outstanding.

Map A needs sm only when am[p] is 0 and cm0 only when am[p] is 1, but waiting
for am before reading either would add a dependent read to every lookup. The
step therefore marks the reads of sm and cm0 as held back. The issue stage
serves a held-back read only in a cycle when no context has another read to
issue, and not within 15 enabled cycles of a cycle in which the cache kept one
of our reads waiting. Such a wait means the cache is busy, and a held-back read
would then take a slot from another client. As soon as the am scan is done,
the context drops the map it does not need, together with its reads not yet
issued, and its lines still in flight are discarded on return. The other map's
remaining reads then go at full priority.
Under load the cache port is rarely idle, so the unused map is mostly never
read. At light load both are read at once, which costs a read but no latency. A
run-length sm or cm0 is decoded only after am[p] has chosen it.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Slot
     - Line
   * - 0
     - directory line
   * - 1
     - header line
   * - 2
     - header line + 1
   * - 3 to 5
     - scan A (am, then cm1), its first to third line
   * - 6 to 8
     - scan B (sm), its first to third line
   * - 9 to 11
     - scan C (cm0), its first to third line
   * - 12, 13
     - the ppa entry, its first and second line

Lines read
----------

A scan is a range ``[lo, hi]`` of one map. It returns the number of ones in the
range, the position of the last one in it and, for a run-length map, whether its
entries cover ``hi``. A plain map is read only over the lines holding positions
``lo`` to ``hi``. A run-length map is read whole (every line of its stored
words, at most three) because its entries are decoded from the first.

A run-length map does not read again a line that the lookup already holds in
the line buffer. The header line, and the line after it when the Header phase
read it, stay there, so a run-length map whose first line is one of them reads
only its other lines. A
run-length cm1 whose first line is the last line of a run-length sm takes that
line from the buffer too, since sm was read in the phase before. Plain map
lines and ppa lines go straight from the capture to their users and are always
read from the cache.

.. list-table::
   :header-rows: 1
   :widths: 26 24 50

   * - Case
     - Scan
     - Range
   * - Map A, SM set
     - A: am
     - ``[p, p]``; the count is am[p]
   * -
     - B: sm
     - ``[0, p]``
   * - Map A, SM clear
     - A: am inverted
     - ``[0, p]``; this is the default sm, and am[p] is the inverse of sm[p]
   * - Map A with CM, or Map B without AM
     - C: cm0
     - ``[0, p]``
   * - Map B, page-mapped, CM set and ``pbase < p``
     - A: cm1
     - ``[pbase + 1, p]``; the count is d
   * - Map B, page-mapped, CM set, ``pbase = p`` and cm1 run-length
     - A: cm1
     - ``[p, p]``, only for its checks; d is 0
   * - Map B, page-mapped
     - ppa
     - the one or two lines holding entry ``r - 1``

A map that is not stored is never read. Without CM the block part uses ``po =
p`` and slot 0, and a run uses ``d = p - pbase``. A plain cm1 is not read when
``pbase = p``, because d is 0 and a plain map has nothing to check.

For example, take the page-mapped descriptor of the worked example in
:doc:`descriptor` (LB 3, 19 words, every map at k = 7, SM set) placed at byte
48 of a line, so that everything after the header sits in the next line. For p
= 103 the lookup reads the directory line, the header line and the next line
(for the map-header word). Every map starts in that next line, which stays in
the line buffer, so am and sm are decoded without another read, and cm0 is
dropped once am[103] = 0 is known. In Map B cm1 is decoded over ``[101, 103]``
from the same kept line, and only the line holding ppa entry 1 is read. That is
four reads. For p = 100, ``pbase = p`` and d is 0, but the run-length cm1 is
still decoded for its checks, so that lookup makes four reads too.

Pipelines
---------

Issue
~~~~~

A round-robin arbiter picks one context with a pending slot each cycle, and the
lowest pending slot of that context. Held-back slots count only under the rule
given in `Contexts`_. The line address of the descriptor start (or of the
directory entry for slot 0), the offset of the slot's scan from the header line
and the line's index within the scan are added into the request register, which
holds the read until the cache takes it. A read is on ``cache_req_o`` one cycle
after it became pending.

Response capture
~~~~~~~~~~~~~~~~

Every valid cache response is registered, and in the next cycle steered by its
slot. The directory word, the header fields, bp1 and the map-header word go
into the context. A plain map line goes to the rank pipeline with the bit range
of its scan inside the line. A run-length map line, the header line and the
line after it are written to the line buffer. A ppa line gives up its part of
the 43-bit entry, which the context ORs together. A line of a scan that Map A
has dropped is discarded.

The directory entry is registered once more, and in that cycle the context
either answers (``RspErrMem`` for a memory error, then ``RspUnmapped`` or the
heap bound's ``RspErrDesc``) or takes the descriptor start and goes on to the
Header phase. A response with an error status is processed like any other and
marks the context for ``RspErrMem``.

Rank pipeline
~~~~~~~~~~~~~

The rank pipeline takes one plain map line per cycle with the range
``[lo_bit, hi_bit]`` of its scan inside the line and an invert flag.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - R1
     - invert, and mask the line to ``[lo_bit, hi_bit]``
   * - R2
     - count the ones of each 32-bit word and find its highest one
   * - R3
     - add the counts in four groups of four words and pick the highest
       non-empty word
   * - R4
     - add the four group counts and turn the highest bit into a map position
   * - R5
     - the context adds the count to its scan and keeps the higher last
       position

Lines of one scan may be processed in any order. ``last(M, p)`` is the highest
position found over all lines of the scan, and ``M[p]`` is 1 exactly when that
position is ``p``.

Run-length decoder
~~~~~~~~~~~~~~~~~~

Lines wait in a line buffer of 256 lines, a one-read one-write RAM addressed by
context, place and line (4, 2 and 2 bits). Places 0 to 2 hold the lines of
scans A to C, and place 3 holds the header line and the line after it. A
run-length scan is ready once all its lines are in the buffer and the lookup
still needs its map. Each cycle the loader is free, a round-robin over the
contexts picks one ready scan. The loader reads its one to three lines, one a
cycle, and lines the map up at bit 0 of a 992-bit assembly register (31 words,
the longest run-length map). In the cycle the last line comes out of the buffer
the map goes to the first free lane, or waits in the assembly register until a
lane is free. The next scan's reads start only when its first line cannot meet
a map still waiting there.

Each of the four lanes holds one map in a 992-bit register and decodes it on
its own. Every cycle it takes the next four entries, or eight when k is at most
3, adds their lengths to its running position and shifts the register by as
many entries. The running position is a one-cycle loop, so a lane stops in the
cycle it issues the entry that covers ``hi`` (or the last stored entry) and can
take its next map in that same cycle. Entries past the map's stored words are
marked invalid and count nothing. Three stages follow the loop:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - L1
     - the absolute start and end of each entry
   * - L2
     - per entry: the ones it puts into ``[lo, hi]``, its last position at or
       before ``hi``, and whether it covers ``hi``
   * - L3
     - the lane's sums added to the scan's totals; after the last entries the
       scan result goes to the context

Maps of different contexts are decoded side by side, so the lanes stay busy as
long as any context has a map ready. For example, a 128-entry map at k = 7
decoded up to p = 600 covers about 76 entries and keeps one lane for 19 cycles.
At k = 3 the same entries take 10 cycles.

Step pipeline
~~~~~~~~~~~~~

A context that has all its lines takes the step pipeline, one context per cycle
by round robin.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - T1
     - header checks and map sizes, am[p], r and pbase from the scans, the
       block offset ``po``, ``bo + po`` and the run offset ``p - pbase``
   * - T2
     - word offsets of the maps and the ppa, ``43 * (r - 1)``, the final
       pointer, increment, slot and status
   * - T3
     - bit offsets of the maps and of ppa entry ``r - 1``, and the 40-bit PUA
       add
   * - T4
     - the lines of the next phase, or the response; the context is written
       back

Checks and outcomes
-------------------

The corrupt-descriptor checks are those of :doc:`descriptor`, applied to what
the lookup reads and decodes for ``p``. The engine evaluates them in the order
below and answers with the first that holds. A memory error on any line read in
a phase answers ``RspErrMem`` at the end of that phase, ahead of every check
that phase could make, and no line of a later phase is read.

#. Directory entry 0: ``RspUnmapped``.
#. ``16 * entry + 16 > heap_size`` (the descriptor's start plus 16 bytes lies
   beyond ``heap_base + heap_size``): ``RspErrDesc``. The header is not read.
#. lbn differs from ``LPN[39:10]``, size_class above 9, SM without AM, or
   num_ppa not 0 without AM: ``RspErrDesc``. The next line, when the flags
   called for it, has been read by then, and a memory error on it gives
   ``RspErrMem`` instead.
#. A map-header byte of any stored map (am with AM, cm0 with CM, sm with SM,
   cm1 with CM and AM) with width 0 and a nonzero length, or a width of 1 to 7
   and length 0: ``RspErrDesc``. The bytes of maps that are not stored are
   ignored.
#. A run-length map that translation uses for ``p`` whose entry covering
   ``p`` ends past position 1,023, or whose stored entries end before reaching
   ``p``: ``RspErrDesc``. The maps used are am, then cm0 for the block part, or
   sm and cm1 for a page-mapped position. A fault in sm is ignored when am[p]
   is 1, and one in cm0 when am[p] is 0, although both may have been read. A fault in
   cm1 counts even when the ppa entry is NULL or ``pbase = p``.
#. Page-mapped (am[p] = 0): no one in sm at or before ``p``, or ``r >
   num_ppa``: ``RspErrDesc``. The ppa and cm1 are not read.
#. Block part: no one in cm0 at or before ``p``, ``bo + po`` at least m
   without BP1, the pointer used (bp0 or bp1) NULL, or the slot above 7:
   ``RspErrDesc``.
#. Page-mapped: ppa entry NULL gives ``RspUnmapped``; otherwise a slot above 7
   gives ``RspErrDesc``.

Latency and throughput
----------------------

Each dependent read phase costs ``8 + L`` cycles, where ``L`` is the cache's
hit latency from request to response (5 for a hit in the descriptor cache): one
cycle of issue, the cache, two cycles of capture and steering, and five of the
step. The Dir phase costs ``4 + L``, because its step is the cycle after
capture. The next line of a header adds another ``3 + L``, a plain map phase
four cycles of the rank pipeline, and a run-length phase about five cycles of
loading plus one lane cycle per four (or eight) entries up to ``hi``. The
response leaves two to four cycles after the last step.

The figures below were measured on the whole design by ``make test-top``, with
every descriptor line resident in the cache and 20-cycle DRAM reads. Each
throughput figure is the steady rate of random lookups over the test's LBs
with the front end's 64 tags in use. The earlier design read every map's lines
in its own scan, read sm and cm0 at full priority, decoded every run-length
scan in one group decoder of sixteen entries a cycle that ran three groups
past ``hi`` before it stopped, and passed the Dir phase through the step
pipeline.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Test
     - Line reads per lookup, earlier / now
     - Cycles per lookup, earlier / now
     - Target
   * - perf_rle_page: page-mapped stripes over a block part, am, sm and cm1
       run-length coded at k = 2 or 3 with about 120, 134 and 105 entries
     - 10.0 / 6.7
     - 18.1 / 6.7
     - 8
   * - perf_rle: block form, cm0 at k = 3 with about 132 entries
     - 4.0 / 3.0
     - 7.9 / 3.6
     - 8
   * - perf_hit: the mixed trace's 64 LBs
     -
     - 6.6 / 5.7
     - 8
   * - perf_miss: every access a miss, 80-cycle DRAM reads
     -
     - 31.3 / 29.0
     - 32

One cached lookup alone takes 54 cycles from request to response (64 before),
and one whose every read misses 434 (459 before). In perf_rle_page the cache
port issues a read on nearly every cycle. Part of that is held-back reads of sm
and cm0 that went out in cycles no other read wanted, so the line count there
includes some lines of maps that were then dropped. With lookups and overwrites
mixed 1:1 on 4 freshly filled LBs the saturated rate is 39.0 cycles per request
(39.7 before). Without the hold after a wait it was 42.2, because held-back reads
took cache slots from the update engine.

Clock gating
------------

Everything except the clock gate and the flops of ``clk_en_o`` and
``events_o`` runs on the gated clock. The enable, which ``clk_en_o`` repeats
one cycle late, is high in a cycle with any of:

* a request being taken (``req_valid_i`` and ``req_ready_o``);
* a cache response arriving (``cache_rsp_valid_i``);
* a context with a line to issue, a request in the request register, a captured
  response or directory entry, a valid stage in the rank, loader, lane or step
  pipelines, a run-length scan ready to decode, a context whose Map A has to
  drop a map, or a context ready for its step;
* a context with an unlock or response to send, or a valid unlock or response
  register;
* ``req_ready_o`` about to change.

A context that only waits for the cache keeps none of these high, so the clock
stops. An assertion checks that no context changes in a cycle with the enable
low. ``cache_rsp_valid_i`` goes into the enable combinationally, because the
cache sends a response without warning and the capture register must be
clocked in that cycle. This is glitch-free: the clock gate latches its enable
while the clock is low and holds it through the high phase, so the enable only
has to settle before the rising edge, like any flop input. The response valid
comes from a flop in the cache, which gives it most of the cycle.

At 5% of the saturated rate on the mixed trace (power_low), the enable is high
on about 31% of cycles, about 35 cycles per lookup (32% and 42 before). The
target of 10% allows about 11 cycles per lookup at that rate. Most of the
enabled cycles are the issue, capture and step cycles of the three or four
dependent phases and the rank and decode cycles of Map A. At light load Map A
reads sm and cm0 at once, because reading the one it needs after am would add a
phase, which costs more enabled cycles than the unused reads.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Array
     - Shape
     - Built from
   * - contexts
     - 16 of 805 bits
     - flops
   * - line buffer
     - 256 x 512 bits
     - ``thb_ram_1r1w`` (sixteen 128 x 64 register-file macros)
   * - map registers
     - five of 992 bits (the assembly register and one per lane)
     - flops
