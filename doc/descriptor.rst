Logical block descriptor
========================

Every logical block (LB) of m = 1,024 logical units (LUs) has at most one
descriptor in the DRAM heap. The directory holds one 32-bit entry per LB at
``DIR_BASE + 4 * LBN``. The entry is the descriptor's heap offset in 16-byte
granules, so the descriptor starts at ``HEAP_BASE + 16 * entry``. An entry of 0
means the LB has no descriptor and every LU in it is unmapped. The scheme follows
the logical block descriptor of *HyTorC: Hybrid Address Translation* (sections on
the descriptor and on translation), with the differences noted below.

Bit order
---------

A descriptor is a sequence of 32-bit words. Word ``i`` sits at byte address
``start + 4 * i`` in little-endian byte order, and descriptor bit ``j`` is bit
``j mod 32`` of word ``j / 32``. The same order holds inside a 64-byte cache
line: bit ``b`` of the 512-bit line is bit ``b mod 8`` of byte ``b / 8``. A
descriptor may start anywhere on a 16-byte boundary and may span any number of
lines.

Header
------

The first four words are the header. Fields are given as descriptor bit
positions.

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - Field
     - Bits
     - Meaning
   * - BP1
     - 0
     - bp1 is stored (the block part continues in a second physical block)
   * - AM
     - 1
     - am is stored; 0 means am is all ones (the whole LB is block-mapped)
   * - CM
     - 2
     - cm0 is stored, and cm1 too when AM is 1
   * - SM
     - 3
     - sm is stored; allowed only with AM
   * - timestamp
     - 31:4
     - time of the last write, in timestamp ticks
   * - bp0
     - 71:32
     - PUA of the block part's first LU; NULL when the LB has no block part
   * - lbn
     - 101:72
     - LBN this descriptor belongs to
   * - num_ppa
     - 112:102
     - number of page-pointer entries, equal to the number of ones in sm
   * - pm_count
     - 123:113
     - number of page-mapped positions (am = 0), NULL runs included
   * - size_class
     - 127:124
     - heap size class c of the block holding the descriptor (16 << c bytes)

A PUA is 40 bits: the physical block (PB) in bits 39:10 and the unit in 9:0.
All ones is NULL.

Body
----

The parts that follow the header each start on a word boundary and appear only
when the flags call for them, in this order:

1. bp1, two words, only with BP1. Bits 39:0 hold the PUA, bits 63:40 are zero.
2. The map-header word, when any of AM, CM and SM is set. Byte 0 describes am,
   byte 1 cm0, byte 2 sm and byte 3 cm1. In each byte bits 2:0 are the width
   code and bits 7:3 the length in words. The byte of a map that is not stored
   is zero.
3. The stored maps in the order am, cm0, sm, cm1.
4. The page-pointer array (ppa) of ``num_ppa`` entries of 43 bits, packed back
   to back from the first bit of its first word. Entry ``i`` occupies bits
   ``43 * i`` to ``43 * i + 42`` of the array. Bits 39:0 of an entry are a PUA
   and bits 42:40 the slot of the run's first LU in that PU. The unused tail of
   the last word is zero.

The descriptor's size is four bytes per word, and its size class is the smallest
c with ``16 << c`` at least that size. The largest descriptor, fully page-mapped
with 1,024 runs, plain maps and bp1, is 16 + 8 + 4 + 4 * 128 + 5,504 = 6,044
bytes, which fits class 9 (8 KiB).

Maps
----

Each map is 1,024 bits, one per position ``p`` of the LB. A map that is not
stored takes its default.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Map
     - Meaning of a one at p
     - Default when not stored
   * - am
     - p is mapped through the block part (bp0, bp1, cm0)
     - all ones
   * - cm0
     - p starts a new PU in the block part
     - all ones (incompressible)
   * - sm
     - p starts a page-mapped run and owns the next ppa entry
     - the complement of am
   * - cm1
     - p starts a new PU in its run (always 1 at a run start)
     - all ones

A run is a maximal set of consecutive page-mapped positions that starts at a one
in sm. Its LUs follow each other physically: the next LU sits in the same PU at
the next slot when cm1 is 0, or in slot 0 of the next PU when cm1 is 1. A run
never crosses a PB boundary. A ppa entry of NULL marks a run of unmapped LUs.

Bits that translation never reads are still fixed, so that every descriptor has
one canonical encoding: cm1 is 1 and sm is 0 wherever am is 1. cm0 keeps the
packing of the block part as it was written, also at positions that were later
overwritten, because those LUs still occupy their place in the block part's PU
sequence. An LB without a block part has cm0 all ones and bp0 NULL.

Map coding
----------

Width code 0 is a plain map of 32 words, bit p of the map being bit p of the
stored bit string, and its length field is 0. Width code k = 1..7 is a
run-length map. Its entries are k + 2 bits each, packed back to back as a bit
string from the map's first bit (an entry may straddle a word). Bit 0 of an
entry is the run's value and bits k+1:1 hold the run's length minus one, so an
entry covers 1 to 2^(k+1) positions (256 at k = 7). Entries need not alternate:
a run of 600 ones at k = 7 is three entries. The lengths sum to exactly 1,024,
the unused tail of the last word is zero, and the length field holds the number
of words, 1 to 31.

The encoder stores the form with the fewest words. On a tie the plain form wins,
and between run-length forms the larger width wins. A map that takes 32 words
run-length coded is therefore stored plain.

Flags and counts
----------------

The encoder sets AM when am is not all ones, SM when sm differs from the
complement of am, CM when cm0 is not all ones or (with AM) cm1 is not all ones,
and BP1 when the block part reaches past unit m - 1 of bp0's PB. num_ppa is the
number of ones in sm and pm_count the number of zeros in am. A descriptor
without AM has no sm, no cm1 and no ppa.

Rank and select
---------------

For a map M, ``rank(M, i)`` is the number of ones in M[0] .. M[i-1] for i = 0 to
1,024, and ``select(M, k)`` is the position of the one with index k, counting
from 0. Translation only needs ``last(M, p) = select(M, rank(M, p + 1) - 1)``,
the position of the last one at or before p, which the hardware builds as a
masked priority encoder. (The paper's pseudocode calls the population count
'leadingOnes'; this definition governs.)

Translation
-----------

Translation of position p of LB n, with ``n = LPN[39:10]`` and ``p = LPN[9:0]``:

1. Directory entry 0: unmapped.
2. am[p] = 1 (block part):

   * ``po = rank(cm0, p + 1) - 1`` and ``slot = p - last(cm0, p)``.
   * ``bo = bp0[9:0]``. When ``bo + po < m`` the PUA is ``bp0 + po``, otherwise
     ``bp1 + (bo + po - m)``. An offset sum of exactly m therefore gives unit 0
     of bp1's PB. The paper writes '>' in this comparison and swaps the pointer
     indices; this definition governs.

3. am[p] = 0 (page-mapped):

   * ``r = rank(sm, p + 1)``, ``pbase = last(sm, p)``, and ``(base, s0)`` is
     ppa entry ``r - 1``.
   * base NULL: unmapped.
   * ``d = rank(cm1, p + 1) - rank(cm1, pbase + 1)``, the number of new PUs
     started in the run after its first one, and the PUA is ``base + d``.
   * The slot is ``s0 + (p - pbase)`` when d = 0, and ``p - last(cm1, p)``
     otherwise.

All PUA additions are 40-bit. The architecture writes step 3 with ``q =
rank(cm1, p + 1) - 1`` and ``d = q - rank(cm1, pbase)``; the two are equal
because cm1 is 1 at every run start.

Corrupt descriptors
-------------------

A lookup answers ``RspErrDesc`` (and raises DESC_ERR) when any of these holds.
It checks what it reads and decodes for p, not the whole descriptor.

* lbn differs from the LB looked up, or size_class is above 9.
* SM is set without AM, or num_ppa is not 0 without AM.
* A map-header byte of a stored map has width 0 with a nonzero length, or a
  width of 1 to 7 with length 0.
* A run-length map whose entries pass position 1,023 inside an entry, or whose
  stored words end before the runs reach position p.
* am[p] = 1 and cm0 has no one at or before p, or the offset sum reaches m
  without BP1, or the pointer used is NULL.
* am[p] = 0 and sm has no one at or before p, or ``r > num_ppa``.
* The computed slot is above 7.
* The descriptor's start plus 16 bytes lies beyond ``HEAP_BASE + HEAP_SIZE``.

An uncorrectable ECC error or an AXI error on any line the lookup reads answers
``RspErrMem`` instead. A corrupt descriptor near the heap's end can make the
lookup read lines past ``HEAP_BASE + HEAP_SIZE``, and a read error there
answers ``RspErrMem``.

Updates and canonical form
--------------------------

The update engine never edits a descriptor in place. It builds a new one from
the old descriptor and a group of LUs of one LB (position, new PUA, new slot),
and the new descriptor is a function of those two alone, so that the reference
model and the hardware produce the same words.

We describe the result through the location ``L(p)`` of every page-mapped
position (am[p] = 0), which is either NULL or a (PUA, slot) pair. An LB without a
descriptor is treated as am all zeros with ``L(p)`` NULL everywhere. Applying a
group sets am[p] = 0 and ``L(p)`` to the new location for every written p. All
other positions keep their am bit and location, and cm0, bp0 and bp1 are kept
as they were. Then:

#. Position p with am[p] = 0 starts a run (sm[p] = 1) when p = 0, or am[p-1] =
   1, or ``L(p)`` does not follow ``L(p-1)``. ``L(p)`` follows ``L(p-1)`` when
   both are NULL, when both are in one PU with ``slot(p) = slot(p-1) + 1``, or
   when ``L(p)`` is slot 0 of the PU after ``L(p-1)``'s in the same PB (the
   unit of ``L(p-1)`` is below m - 1). Runs are therefore maximal, a write that
   continues its predecessor's location joins its run, and an old run cut by a
   write starts again after it with its own entry and start slot.
#. cm1[p] is 0 where p continues a run in the same PU, and 1 everywhere else
   (run starts, a move to the next PU, NULL runs, and every block-mapped
   position). sm is 0 wherever am is 1.
#. The ppa holds one entry per one in sm, in position order: the PUA and slot
   of the run's first LU, or NULL (all ones) with slot 0 for a NULL run.
#. When am has no one left, the block part is dropped: bp0 becomes NULL, cm0
   all ones, and BP1 is cleared.
#. Block form. When am is all zeros, no run is NULL, and the runs are either one
   run whose entry has slot 0, or two runs whose entries both have slot 0 where
   the first run's last LU is in unit m - 1 of its PB and the second starts at
   unit 0, the descriptor is written in block form: bp0 is the first entry's
   PUA, bp1 the second's (if any), cm0 takes the value of cm1, and am, sm, cm1
   and the ppa are not stored.
#. The timestamp is the update engine's timestamp when it takes the group's
   first LU, and the maps are coded, the flags set and the size class chosen
   as in `Map coding`_ and `Flags and counts`_.

A fully sequential, incompressible fill of an LB from unit 0 of a PB thus ends
as the 128-bit header alone.

Relocations from GC and scrub are conditional: an LU of those streams is
applied only when its position still translates to the group's recorded source
(``src_pua``, ``src_slot``). An LU that is not applied leaves its position as it
was. A scrub group also carries the directory entry that scrub recorded, and the
new descriptor replaces the old one only when the directory still holds that
entry.

Worked examples
---------------

Words are written in hexadecimal, word 0 first. ``PB:unit`` names a PUA.

**Block form.** LB 5 written in order, incompressible, from unit 0 of PB 0x123
at timestamp 0xABC. The descriptor is the header alone (16 bytes, class 0)::

   0000abc0 00048c00 00000500 00000000

Every p translates to PB 0x123, unit p, slot 0.

**Offset sum m - 1 and m.** LB 6 starts at unit 1000 of PB 7 and continues in
PB 9, incompressible (bp0 = 7:1000, bp1 = 9:0, timestamp 0x10, 24 bytes,
class 1)::

   00000101 00001fe8 00000600 10000000 00002400 00000000

p = 23 gives po = 23 and an offset sum of 1,023 = m - 1, so PB 7 unit 1023.
p = 24 gives an offset sum of exactly m, so PB 9 unit 0. p = 1,023 gives PB 9
unit 999.

**Runs of exactly 256 bits.** An am of 256 ones, 256 zeros, 256 ones and 256
zeros has four runs. At k = 7 each is one 9-bit entry (0x1ff, 0x1fe, 0x1ff,
0x1fe), 36 bits in two words ``f7fffdff 0000000f``. k = 6 needs eight entries of
8 bits, also two words, so the tie goes to the larger width, k = 7. The map
header byte is 0x17 (length 2, width 7).

**Plain form the smaller.** A block part where every PU holds two LUs has cm0 =
1, 0, 1, 0, ... Its 1,024 runs of one bit need 96 words even at k = 1, so cm0 is
stored plain (header byte 0x00, 32 words).

**NULL runs and a run starting at a nonzero slot.** The first write to LB 3
puts LUs 100 to 103 into PU 20:5 at slots 2 to 5 (slots 0 and 1 hold LUs of
another LB). am is all zeros, sm has ones at 0, 100 and 104, cm1 is all ones
except at 101 to 103, cm0 is all ones but is stored because CM also covers cm1,
and the ppa is NULL, (20:5, slot 2), NULL. All four maps code at k = 7: am and
cm0 in 2 words, sm in 3 (nine entries: 1, 99, 1, 3, 1, 256, 256, 256, 151) and
cm1 in 2. The descriptor has 19 words (76 bytes, class 3, timestamp 0x20,
bp0 NULL, num_ppa 3, pm_count 1,024)::

   0000020e ffffffff 000003ff 380000c0 171f1717
   f7fbfdfe 0000000f ffffffff 0000000f 20058801
   7fbfc010 00012cff fffc08c9 0025ffff ffffffff
   028028ff ffd00000 3fffffff 00000000

Word 4 is the map-header word (am 0x17, cm0 0x17, sm 0x1f, cm1 0x17). p = 50
falls in the first run, whose entry is NULL, so it is unmapped. p = 100 gives
PU 20:5 slot 2, and p = 103 gives slot 2 + 3 = 5. p = 104 is unmapped again.

**A run that moves to the next PU.** Take a run starting at p = 12 with entry
(20:5, slot 6) and cm1 = 1, 0, 1, 0 at positions 12 to 15. p = 13 has d = 0 and
slot 7. p = 14 has d = 1, so PU 20:6 with slot 14 - 14 = 0, and p = 15 is in
20:6 at slot 1.
