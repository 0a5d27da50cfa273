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
* one run-length decoder with four lanes of four entries per cycle, fed from a
  line buffer;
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
     - the engine's clock enable, for the activity counter

``req_ready_o`` is high while at least one context is free. It comes from a
flop, so a request offered in the first cycle after reset is taken in the
second. The class and id of a request come back unchanged on its unlock and its
response. Responses leave in any order, round-robin over the finished contexts.

Every response status is one of ``RspOk`` (PUA and slot valid), ``RspUnmapped``,
``RspErrDesc`` or ``RspErrMem``. On anything but ``RspOk`` the PUA is NULL and
the slot 0. ``events_o.desc_err`` pulses in the cycle a ``RspErrDesc``
response is taken, and ``events_o.lookup_err_rsp`` in the cycle any
``RspErrDesc`` or ``RspErrMem`` response is taken.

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
the next phase and its reads or the response. A block-part lookup therefore
waits for at most three dependent reads (directory, header, maps) and a
page-mapped one for four (the ppa and cm1 follow sm).

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Phase
     - Reads
     - Step at the end of the phase
   * - Dir
     - the directory line
     - entry 0 gives ``RspUnmapped``; otherwise the descriptor start
       ``heap_base + 16 * entry`` and the heap bound check
   * - Header
     - the header line, and the next line as soon as the header has arrived
       when the header fills the last 16 bytes of its line and its flags call
       for bp1 or a map
     - header checks, map-header byte checks and the word offset of every map
       and of the ppa; without AM and CM, the final PUA and slot
   * - Map A
     - am, sm when SM is set and cm0 when CM is set, all together (only with
       AM)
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
``pbase = p``, because d is 0 and a plain map has nothing to check. Map A reads
sm and cm0 before am[p] is known, so one of the two is always read in vain.
This costs about one line read per lookup on hits and saves a dependent read
(about 100 cycles on a miss) for every block-part lookup.

For example, take the page-mapped descriptor of the worked example in
:doc:`descriptor` (LB 3, 19 words, every map at k = 7, SM set) placed at byte
48 of a line, so that everything after the header sits in the next line. For p
= 103 the lookup reads the directory line, the header line, the next line (for
the map-header word), am, sm and cm0 (Map A), then cm1 and ppa entry 1 (Map B,
because ``pbase = 100 < 103``). That is eight reads, six of them of the same
line, since every scan reads its own lines. For p = 100, ``pbase = p`` and d is
0, but the run-length cm1 is still decoded for its checks, so that lookup makes
eight reads too.

Pipelines
---------

Issue
~~~~~

A round-robin arbiter picks one context with a pending slot each cycle, and the
lowest pending slot of that context. The first stage looks up where the slot's
scan starts, as a line offset from the header line. The second adds the line
address of the descriptor start (or of the directory entry for slot 0), that
offset and the line's index within the scan into the request register, which
holds the read until the cache takes it. A read is on ``cache_req_o`` two cycles
after it became pending.

Response capture
~~~~~~~~~~~~~~~~

Every valid cache response is registered, and in the next cycle steered by its
slot. The directory word, the header fields, bp1 and the map-header word go
into the context. A plain map line goes to the rank pipeline with the bit range
of its scan inside the line. A run-length map line is written to the line
buffer, and when the last line of its scan is in, the scan is queued for the
decoder. A ppa line gives up its part of the 43-bit entry, which the context
ORs together. A response with an error status is processed like any other and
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

Lines of run-length maps wait in a line buffer of 256 lines, a one-read
one-write RAM addressed by context, scan and line (4, 2 and 2 bits, so nine of
every sixteen places are used). Scans whose lines have all arrived queue in a 48-entry
FIFO, which cannot fill because every context has at most three scans.

The loader reads the one to three lines of the queued scan from the buffer, one
per cycle, and lines the map up at bit 0 of a 992-bit register (31 words, the
longest run-length map). The decoder takes that register as soon as the last
line is in and the previous map has been issued, so loading and decoding
overlap.

Each cycle the decoder issues the next 16 entries of ``k + 2`` bits, four to
each lane, and shifts the register by ``16 * (k + 2)`` bits. Entries past the
map's stored words are marked invalid and count nothing. The group pipeline:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - D1
     - each lane adds its four lengths and keeps the end of each entry
       relative to the lane start
   * - D2
     - the offsets of the lanes inside the group and the group length
   * - D3
     - the running position of the group, from the previous group's
       (capped at 2,048), and the first position of each lane
   * - D4
     - each lane turns its entries into absolute start and end positions
   * - D5
     - per entry: the ones it puts into ``[lo, hi]``, its last position at or
       before ``hi``, and whether it covers ``hi``
   * - D6
     - per lane: the sum, the last one and the cover flags
   * - D7
     - per group: the sum over the lanes, added to the scan's totals; the
       scan result goes to the context after its last group

The decoder stops issuing a map when its last stored entry has been issued, or
when stage D3 reports that a group already starts past ``hi`` (the few groups
issued after that start past ``hi`` too and count nothing). A 128-entry map
therefore takes 8 issue cycles, or fewer when ``p`` is early in the map.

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
     - descriptor start and heap bound, word offsets of the maps and the ppa,
       ``43 * (r - 1)``, the final pointer, increment, slot and status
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
   is 1, and one in cm0 when am[p] is 0, although both were read. A fault in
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

Each dependent read phase costs ``9 + L`` cycles, where ``L`` is the cache's
hit latency from request to response (6 for a hit in the descriptor cache): two
cycles of issue, the cache, two cycles of capture and steering, and five of the
step. The next line of a header adds another ``4 + L``, a plain map phase four
cycles of the rank pipeline, and a run-length phase about 10 to 20 cycles of
loading and decoding. The response leaves two to four cycles after the last
step.

The figures below were measured in simulation of the engine alone, against a
cache model of fixed latency 6 that takes every request at once, with no
backpressure and one lookup at a time:

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Lookup
     - Reads
     - Cycles
   * - directory entry 0
     - 1
     - 19
   * - block form, header only (worked examples LB 5 and LB 6)
     - 2
     - 34
   * - page-mapped run, every map run-length, header at byte 48 (worked
       example LB 3)
     - 8
     - 96
   * - random descriptors, plain or run-length maps, mixed block and page
     - 6.7 on average
     - 71 on average

With all 16 contexts busy the cache port is the limit: random lookups over
cached descriptors with the same mix take 6.3 to 7.2 cycles each (6.2 to 6.8
line reads per lookup). With every read taking 100 cycles (an 80-cycle DRAM
read behind the cache), they take 25 cycles each, with all 16 contexts busy.

Clock gating
------------

Everything except the clock gate itself runs on the gated clock. The enable,
also driven on ``clk_en_o``, is high in a cycle with any of:

* a request being taken (``req_valid_i`` and ``req_ready_o``);
* a cache response arriving (``cache_rsp_valid_i``);
* a context with a line to issue, a request in the issue stages, a captured
  response, a valid stage in the rank, decoder or step pipelines, a queued
  run-length scan, or a context ready for its step;
* a context with an unlock or response to send, or a valid unlock or response
  register;
* ``req_ready_o`` about to change.

A context that only waits for the cache keeps none of these high, so the clock
stops. ``cache_rsp_valid_i`` goes into the enable combinationally, because the
cache sends a response without warning and the capture register must be
clocked in that cycle. This is glitch-free: the clock gate latches its enable
while the clock is low and holds it through the high phase, so the enable only
has to settle before the rising edge, like any flop input. The response valid
comes from a flop in the cache, which gives it most of the cycle.

At one lookup every 160 cycles with the cache model above, the enable is high
on about 35% of cycles, roughly 57 cycles per lookup. Most of them are the
issue, capture and step cycles of the three or four dependent phases.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Array
     - Shape
     - Built from
   * - contexts
     - 16 of 771 bits
     - flops
   * - line buffer
     - 256 x 512 bits
     - ``thb_ram_1r1w`` (sixteen 128 x 64 register-file macros)
   * - run-length queue
     - 48 x 6 bits
     - ``thb_fifo``
   * - map registers
     - two of 992 bits (loader and decoder)
     - flops
