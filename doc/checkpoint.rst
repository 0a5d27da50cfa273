Checkpoint unit
===============

The checkpoint unit (``thb_ckpt``, ``rtl/ckpt``) copies the drive's DRAM
state to one of the two checkpoint areas at the end of the flash, so that
recovery can rebuild the block after a power loss. It stops the write path at
a quiet point, has the heap spill its head caches and the cache write back
every dirty line, and then programs the directory, the heap, the heap
metadata and the block table unit by unit with ``FlashProgramDram``. A final
commit record, written twice, makes the copy valid. Until the record has
completed, the area holding the previous record is never touched, so there is
always one complete checkpoint on flash once the first has committed. An area
keeps spare PBs, and a PB that fails an erase or a program is left out of the
area from then on.

The same unit runs ``CMD.FLUSH``, a lone ``CacheFlushAll``. It shares cache
client ``ClientCkpt`` and flash client ``FlashClientCkpt`` with format and
recovery, which never run at the same time as it.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Port
     - Use
   * - ``cfg_i``
     - region bases and sizes, ``PB_COUNT``, ``CKPT_AREA_PBS``, ``CKPT_BASE``
   * - ``timestamp_i``
     - the timers' timestamp, recorded at the quiet point
   * - ``cmd_ckpt_i``, ``timer_i``, ``gc_req_i``
     - checkpoint requests (pulses) from ``CMD.CHECKPOINT``, the checkpoint
       timer and GC's erase bar
   * - ``cmd_flush_i``
     - ``CMD.FLUSH`` (pulse)
   * - ``format_done_i``
     - format has finished: forget the newest record, then take a checkpoint
   * - ``recover_load_i``, ``recover_area_i``, ``recover_gen_i``,
       ``recover_floor_i``, ``recover_skip_i``
     - recovery has loaded the record of that area and generation, with
       these floors, and found these skip lists for areas 0 and 1
   * - ``recover_done_i``
     - recovery has finished: take a checkpoint
   * - ``other_busy_i``
     - format or recovery owns the shared ports
   * - ``busy_o``
     - a checkpoint runs
   * - ``pending_o``
     - a checkpoint is requested and not yet started, and no retry delay
       holds it back; the top reports it in ``STATUS.CKPT_BUSY``
   * - ``flush_busy_o``
     - a flush command runs
   * - ``hold_o``
     - level to the packer and GC, high for the whole checkpoint
   * - ``packer_quiet_i``, ``gc_quiet_i``, ``update_idle_i``,
       ``blocks_idle_i``
     - the quiet inputs of the packer, GC, update engine and block table
   * - ``snapshot_i``, ``serial_next_i``
     - the packer's ``snapshot_o`` and the block table's ``serial_next_o``
   * - ``spill_req_o``, ``spill_done_i``
     - heap spill, a pulse each way
   * - ``erase_floor_o``
     - floors of the newest committed checkpoint, to GC
   * - ``generation_o``
     - generation of the newest record, 0 when there is none
   * - ``end_o``
     - one-cycle pulse when a checkpoint ends, committed or failed, to GC's
       ``ckpt_done_i``
   * - ``cache_req_*``, ``cache_rsp_*``
     - cache client ``ClientCkpt``
   * - ``flash_cmd_*``, ``flash_cpl_*``
     - flash client ``FlashClientCkpt``, local tags 0 to 63
   * - ``events_o``
     - ``ckpt_done`` and ``ckpt_fail``
   * - ``clk_en_o``
     - the clock enable, registered

The unit drives ``cache_req_valid_o`` and ``flash_cmd_valid_o`` only while
``busy_o`` or ``flush_busy_o`` is high, and ``flash_cpl_ready_o`` only while
``busy_o`` is high. Both request payloads are all zeros whenever their valid
is low, so the top can OR them with format's and recovery's. Responses and
completions that arrive while the unit is idle are ignored. The top must keep
format and recovery from starting while ``busy_o`` or ``flush_busy_o`` is
high, and must include their busy signals in ``other_busy_i``. The configuration
is read while the checkpoint runs, so software must not change it then.

Operation
---------

Requests
~~~~~~~~

A request from any source sets one pending bit. The unit starts a checkpoint
from it when it is idle, ``other_busy_i`` is low and no retry delay runs. A
request that arrives while the checkpoint is still waiting for its quiet point
is covered by that checkpoint, because the snapshot is taken later, and is
dropped. One arriving after the quiet point stays pending, and any number of
them give exactly one more checkpoint. For example, a GC request during the
copy of a checkpoint started by the timer leads to a second checkpoint right
after the first.

``cmd_flush_i`` has its own pending bit and goes first when both are set. A
flush and a checkpoint never overlap.

Every checkpoint ends with one ``end_o`` pulse, together with ``ckpt_done``
when it committed or ``ckpt_fail`` when it failed. GC waits for ``end_o``, not
for a commit, so a failed checkpoint never leaves it waiting. GC then checks
its victim again, and if the victim is still barred it asks again at once.

Retry delay
~~~~~~~~~~~

A checkpoint that fails usually fails again when it is retried at once, and
each attempt erases a whole area. After a failure we therefore start no
checkpoint for ``2^e`` timestamp steps, counted from ``timestamp_i`` in the
cycle in which ``ckpt_fail`` pulses. A checkpoint may start in a cycle in
which ``timestamp_i`` is at least ``2^e`` above that value. ``e`` is 10 after
a first failure and grows by one with each further failure in a row, up to 24.
A commit returns ``e`` to 10 for the next failure, and ``format_done_i`` and
``recover_load_i`` also end a running delay. Requests from the timer and GC
that arrive during the delay stay pending and start when it ends, but
``pending_o`` stays low while they wait, so ``STATUS.CKPT_BUSY`` reads 0 and
software's commands are not refused for seconds. ``cmd_ckpt_i`` ends the delay
and its checkpoint starts at once, so the command shows busy in the cycle
after its pulse as the register unit requires.

At the usual ``TS_PRESCALE`` of 532 a step is 1 us, so the delays run from
about 1 ms to 16.8 s. A checkpoint that keeps failing, with GC asking for it,
then erases its area about once every 17 s. The delay is measured as the
28-bit difference from the stored timestamp, so a request that arrives more
than 2^28 steps after the failure may wait up to one more delay.

Quiet point, spill and flush
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The checkpoint raises ``hold_o`` and waits for a cycle in which all four quiet
inputs are high. In that cycle it records ``timestamp_i``, and in the next it
pulses ``spill_req_o``. After ``spill_done_i`` it sends one ``CacheFlushAll``.
When the flush answers with ``CacheOk``, the write path's state is in DRAM and
the unit takes ``snapshot_i`` and ``serial_next_i``. Nothing in the write path
can change them while ``hold_o`` is high. A flush answered with an error ends
the checkpoint with ``ckpt_fail``.

Image size
~~~~~~~~~~

Each region is rounded up to whole 4 KiB units. We compute the unit counts
with shifts, round them up in a second cycle, add them over two more and
compare the result with the area in a fifth cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Region
     - Units
   * - directory
     - ``ceil(LB_COUNT / 1024)``
   * - heap
     - ``ceil(HEAP_SIZE / 4096)``
   * - heap metadata
     - ``ceil(min(HEAP_SIZE >> 13, 2^23) / 64)``
   * - block table
     - ``ceil(PB_COUNT / 128)``

The image is ``U`` units, the sum of the four. The two copies of the commit
record follow it in units ``R`` and ``R + 1``, where ``R`` is ``U``, or
``U + 1`` when ``U & 1023`` is 1023, so that both copies always sit in one PB.
The image and record then fill ``P = (R >> 10) + 1`` PBs. The area must hold
at least one spare PB on top of these:

.. code-block:: text

   P + 1 <= CKPT_AREA_PBS

The register unit refuses a configuration that breaks this rule (see
:doc:`registers`), and a checkpoint that finds it broken fails before it erases
anything. For example, ``LB_COUNT`` 4,096, ``HEAP_SIZE`` 64 KiB and
``PB_COUNT`` 1,024 give 4 + 16 + 1 + 8 = 29 image units, the copies in units
29 and 30, and ``P`` = 1, so the area needs two PBs.

Skip lists
~~~~~~~~~~

Each area has a skip list of up to four area PBs (offsets 0 to
``CKPT_AREA_PBS - 1`` from the area's first PB) that are left out of the area.
A PB joins its area's list when its erase or any program into it fails, and it
stays on the list until format. Entries are filled from 0 in the order in
which the failures complete. Both lists are empty after format and after a
reset, and ``recover_load_i`` loads them from ``recover_skip_i``.

The PBs of the area that are not on the list are used in offset order. Image
PB ``k`` (holding units ``1024 * k`` to ``1024 * k + 1023`` of the image and
record) is the ``k``-th of them, counted from 0. For example, with
``CKPT_AREA_PBS`` 4 and PB 1 on the list, image PB 0 is area PB 0 and image
PB 1 is area PB 2.

Erase and copy
~~~~~~~~~~~~~~

The target area is the one that does not hold the newest record, and area 0
when there is no record. Its first PB is ``PB_COUNT + area * CKPT_AREA_PBS``.
Every PB of the area that is not on the list is erased, spares included, and
the copy starts only when every erase has completed. An erase that fails puts
its PB on the list and the checkpoint goes on. The checkpoint fails without a
program when a failed erase finds the list full, or when fewer than ``P`` PBs
of the area are left off the list.

Image unit ``u`` is programmed to image PB ``u >> 10``, unit ``u & 1023``,
from DRAM at ``base + 4096 * k``, where ``k`` counts the units within the
region. Regions go in table order, and an empty region is skipped. The OOB of
an image unit holds ``stream = StreamCkpt`` and ``seq`` = the checkpoint's
generation, and is otherwise zero.

One command can leave per cycle, and up to 64 are in flight. Local tags are
handed out in turn from 0, so a command waits only if the one issued 64
commands earlier has not completed. Completions come in any order and are
always taken at once. A program that fails stops the issue, and the
checkpoint fails once the commands already sent have completed. Every failed
erase or program puts its PB on the list, and one that finds the list full or
its PB already on it adds nothing.

Generations
~~~~~~~~~~~

Every checkpoint that starts takes a new generation, one more than the highest
generation that was started, committed or loaded by ``recover_load_i``, so the
first after format is 1. A failed checkpoint uses its generation up, and its
retry takes the next one. This keeps the units and any record copy of a
failed checkpoint, which may survive in a PB that the retry skips, from being
taken for the retry's own. ``generation_o`` shows the generation of the newest
committed or loaded record, not of an attempt.

Commit record
~~~~~~~~~~~~~

When every image unit has completed with ``FlashOk``, copy 0 of the commit
record is programmed to unit ``R`` from ``CKPT_BASE``. When copy 0 has
completed with ``FlashOk``, copy 1 is programmed to unit ``R + 1``. When
``R`` is ``U + 1``, unit ``U`` is left unprogrammed. The copies differ only
in their ``copy`` field. The record (``thb_ckpt_record_t``) is laid out in the
"Checkpoint and recovery" section of :doc:`write_path`. Two of its fields
serve the copies and the skip list:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Value
   * - ``copy``
     - 0 or 1
   * - ``skip[i]``, i = 0 to 3
     - ``{valid, offset}`` (31 bits), the area's skip list when the record was
       written, unused entries zero

Copy 1 goes out only after copy 0 completed, so that a reset during copy 0
leaves copy 1's unit erased. Recovery relies on this to tell an unfinished
record from a committed one whose copies became unreadable.

When copy 1 completes with ``FlashOk``, the checkpoint commits in one cycle.
The target area becomes the newest, ``generation_o`` takes the checkpoint's
generation, and ``erase_floor_o[s]`` takes ``start[s].serial`` when
``start[s].valid`` and ``serial_next[s]`` otherwise. In the same cycle
``end_o`` and ``ckpt_done`` pulse and ``hold_o`` falls. A failed copy leaves
the committed state as it was.

Failures
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cause
     - What is written
   * - flush answered with an error
     - nothing
   * - image and record do not fit the area with a spare
     - nothing
   * - fewer than ``P`` usable PBs, or a failed erase with the list full
     - the area is partly erased, no program
   * - an image program fails
     - part of the image, no record
   * - copy 0 fails
     - the whole image and a copy whose program failed
   * - copy 1 fails
     - the whole image, copy 0 and a copy whose program failed

Every failure pulses ``end_o`` with ``ckpt_fail``, drops ``hold_o``, starts
the retry delay and keeps the newest area, generation and floors. The next
checkpoint goes to the same area again, with the failed PB on its list. Note
that recovery may still read a copy whose program reported a failure, or
copy 0 of a checkpoint whose copy 1 failed. That is safe, because a copy is
written only over a complete image, and its floors are at or above the ones GC
kept to.

A reset in the middle of a checkpoint leaves the other area intact, since only
the target area has been erased or programmed. That area holds either no
complete record, or a record whose image units all completed before it was
written. Recovery therefore finds the previous record, unless it cannot rule
out a newer one (see :doc:`recovery`).

Wear
~~~~

Every checkpoint erases each usable PB of its target area once, and the areas
take turns, so every area PB is erased once per two checkpoints. Nothing else
bounds this, and it is a known issue of this design. With one checkpoint a
minute (``CKPT_PERIOD`` 60,000,000 at ``TS_PRESCALE`` 532) that is 720 erases
a day, or 262,800 a year, for each area PB. A QLC PB rated for 3,000 cycles
then wears out after about four days, and one rated for 1,000 after about a
day and a half. Longer periods scale the figure (one checkpoint an hour gives
about 6,000 erases a year).

Checkpoints asked for by GC come on top and are bounded only by the time a
checkpoint takes. GC asks whenever its victim is barred, which under hot
rewrites can be every victim, so the area may be erased once per PB that GC
frees.

Worn PBs fail their erases and go on the list, and the four entries of each
list keep the drive going for only a few more PBs. After that every
checkpoint to the worn area fails, with ``ckpt_fail`` at every attempt and the
retry delay between them. The floors no longer move, GC keeps waiting on a
barred victim, and the host stops at the reserve. The areas are not rotated
through the free pool, so the checkpoint areas, not the data PBs, limit the
drive's life. Taking the area PBs from the free pool for each checkpoint would
make them wear with the data PBs.

Format and recovery
~~~~~~~~~~~~~~~~~~~

Format erases both areas. ``format_done_i`` clears the newest area, both skip
lists, the generations and every floor, and requests a checkpoint, which goes
to area 0 with generation 1. ``recover_load_i`` takes the area, generation,
floors and skip lists that recovery found, so the next checkpoint goes to the
other area with the next generation. ``recover_done_i`` requests that
checkpoint. After a reset the unit has no record and every floor is 0, until
recovery loads one or a checkpoint commits.

After a reset the unit does not know which area holds the newest record, and a
checkpoint taken then could erase it. Command, timer and GC requests are
therefore dropped after a reset until ``format_done_i`` or ``recover_load_i``
has arrived (test ``unknown``).

Checkpoints off
~~~~~~~~~~~~~~~

With ``CKPT_AREA_PBS`` 0, ``erase_floor_o`` reads all ones one cycle later,
and every checkpoint request is dropped without an event or ``hold_o``. A
request that was pending is dropped too. ``format_done_i`` and
``recover_load_i`` still update the stored state, and ``cmd_flush_i`` still
runs a flush.

Flush command
-------------

``cmd_flush_i`` sends one ``CacheFlushAll`` with ``flush_busy_o`` high until it
answers. An error response needs no action here, because the cache already
raised ``axi_err`` or ``dirty_loss`` for it.

Clock gate
----------

The unit sits behind its own clock gate. The enable is high only in cycles
with work: a request or state input arriving, a handshake, a response or
completion, a phase change and the five cycles of the size computation. While
it waits for the quiet point, the spill, the flush or commands in flight, the
clock is off. An idle unit keeps its enable low on every cycle.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - checkpoint of 29 image units, 30-cycle erases and programs, prompt
       neighbours (``make test-ckpt``, ``duration``)
     - 182 cycles, enable high on 88 of them
   * - enable while idle (same test, 2,000 cycles)
     - 0 cycles
   * - synthesis at the ASAP7 slow corner, 1,876 ps (``make synth-ckpt``)
     - 11,160 cells, 2,075 of them flops
   * - worst slack, with the estimate of wires and clock tree
     - +3 ps
   * - worst slack, netlist timing
     - +21 ps, from a flash completion to the target's skip list

The duration is about ``t_quiet + t_spill + t_flush + t_erase + U + 3 *
t_program + 10`` cycles, one erase round, one program latency for the image
and one for each record copy, as long as fewer than 64 programs are in flight
at once. Larger images are limited by the sequencers, at up to 64
programs per program time.

Synthesis recovers area from spare time and builds the counters as ripple
chains, so the small slack is not a sign of a long path. The latest path runs
from a failed completion through the search of the list to the new entry. The
target area's list is copied at the start of the checkpoint, so the walk's
compares, which gate the issue of every command, start at flops.

The testbench is described in ``dv/ckpt/README.rst``.
