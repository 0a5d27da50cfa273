Verification
============

The block has one transaction-level reference model in C++ (``dv/ref``), written
from :doc:`descriptor` and :doc:`interface` without reading the RTL. It keeps a
flat map from every LPN to its PU and slot, the logical state of every LB, and
the descriptor codec in both directions. The top-level testbench preloads DRAM
with descriptors that the model encodes, drives the translation ports with a
command-engine model, and checks every response against the model. For writes
it keeps the flat map of every acknowledged write and, at the end of each write
test, decodes every descriptor in DRAM and reads the block table back. The
front end, the descriptor cache and the update engine, the hardest units, have
testbenches of their own, and so do the heap allocator, the write packer, the
block table, the flash command unit with format, and the GC engine, each with
an independent model of its rules. All tests are self-checking, run on fixed seeds with a cycle watchdog and
assertions on, and print one PASS or FAIL line.

``make test`` runs every test in the simulator. ``make lint`` runs Verilator
``-Wall`` and slang on each shipped file list, and ``make elab`` runs the
synthesis tool's elaboration check, which refuses latches, combinational loops
and undriven or multiply driven nets. ``make model`` runs the protocol models
(:doc:`protocol_models`) outside CI.

``make coverage`` builds every unit testbench and the top-level testbench once
more in Verilator, with line coverage (which also counts both arms of every
branch) and the cover points below. It runs every test of the unit benches and
a subset of the top-level tests (below). Each bench's runs are merged, and
then points of the same source line add up whichever bench, parameter set or
instance ran them. The target writes the figures per RTL unit (each folder of
``rtl/``, with the files of ``rtl/thb_top.f``) to
``build/coverage/summary.txt``, the hits of every cover point to
``points.txt`` and every missed line and branch to ``missed.txt``. It fails
when a unit or the whole is below 90% of its lines or of its branches, when a
cover point of ``dv/coverage`` is never hit, when a run fails that is not on a
known list, when a shipped file has no points, or when a report is missing or
has a line it cannot read. The lines left out of the figures are listed, each
with its reason, in ``dv/coverage/exclusions.txt``. A whole file is left out
where Verilator gives it no points of its own, and single lines are matched by
their text, so that they stay excluded when the lines around them move. The
target is part of the CI test command.

The instrumented model of the whole block is large, so its build is set up
for a parallel compile. Verilator cuts the generated code into files of about
5,000 statements (``--output-split``, ``--output-split-cfuncs``) and keeps
them apart (``--output-groups 0``), and the model compiles at ``-O1``, with its
constructors and initial code, which run once, at ``-O0``. Unsplit, a few
functions took the compiler about half an hour each. Split and at ``-O0``
throughout, the build took 9.5 minutes of processor time (7.7 minutes of
wall-clock time on three jobs of a shared machine). A file of the model
(400 KB) compiles in 3.6 s at ``-O0``, 4.5 s at ``-O1`` and 4.6 s at ``-Os``,
so ``-O1`` costs little. It pays back in the runs, which are three to five
times faster than at ``-O0`` (``ckpt_basic`` 19 s of processor time against
97 s, ``scrub_basic`` 22 s against 117 s, ``random_mix`` 2.9 s against
8.4 s). A file of initial code (2.2 MB) takes 11 s at ``-O0`` and more than
4.5 minutes at ``-O1``. The recovery bench is the exception among the unit
benches. Its test program becomes a single coroutine of about 40 MB of C++,
which no split can cut, and the compiler spent 31 minutes on that file at the
default ``-Os`` (22 of processor time) without finishing. The bench therefore
builds at ``-O0``, where the file takes 75 s and the rest 19 s, and its 36
runs take 68 s of processor time in all. The top-level bench starts from zeros rather than random
values, because Verilator gives no edge on a synchronized reset whose random
initial value is already low, and the flops behind it then hold random values
in the first cycle.

At ``-O0``, ``gc_dr4`` took 8.6 minutes of processor time, and the whole
list of ``make test`` was not timed at ``-O1``. Coverage runs the lookup path's 27 tests (``TOP_LOOKUP_TESTS``) and
``write_basic``, ``write_outgrow``, ``write_heap_full``, ``write_mem_errors``,
``write_straddle``, ``format_refuse``, ``drive_full``, ``ckpt_basic``,
``ckpt_flush_error``, ``recover_none``, ``scrub_basic``, ``cache_wr_refuse``,
``gc_r2`` and ``ckpt_reset_during`` (the one that resets the block in a
checkpoint), all on seed 1. These reach the lookup engine and the top, which
have no bench of their own, and every other unit counts its own bench together
with them. The target's thresholds hold for this subset, so if a unit stays
below 90% the subset has to grow. ``make coverage COV_TOP_RUNS=all`` takes
every run of ``make test`` instead.

On three jobs the whole of ``make coverage`` took 11 minutes of wall-clock
time (33 minutes of processor time) with 380 runs passing, and 32 minutes on
an earlier run while the machine carried a load of about 17 on eight cores,
of which the top-level build took 14.7. The 40 top-level runs take 4.4
minutes of processor time (the longest 80 s) and the unit-bench runs 6.4.
The figures below come from the 11-minute run.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Lines
     - Branches
   * - blocks
     - 246 of 259, 95.0%
     - 301 of 306, 98.4%
   * - cache
     - 151 of 152, 99.3%
     - 299 of 300, 99.7%
   * - ckpt
     - 392 of 398, 98.5%
     - 652 of 662, 98.5%
   * - common
     - 42 of 42, 100%
     - 52 of 52, 100%
   * - fe
     - 86 of 86, 100%
     - 183 of 184, 99.5%
   * - flash
     - 18 of 18, 100%
     - 26 of 26, 100%
   * - gc
     - 135 of 135, 100%
     - 179 of 180, 99.4%
   * - heap
     - 89 of 92, 96.7%
     - 180 of 182, 98.9%
   * - lookup
     - 142 of 142, 100%
     - 275 of 278, 98.9%
   * - packer
     - 152 of 152, 100%
     - 293 of 294, 99.7%
   * - regs
     - 50 of 50, 100%
     - 58 of 58, 100%
   * - scrub
     - 92 of 95, 96.8%
     - 166 of 166, 100%
   * - top
     - 11 of 11, 100%
     - 16 of 16, 100%
   * - update
     - 243 of 247, 98.4%
     - 468 of 490, 95.5%
   * - whole block
     - 1,849 of 1,879, 98.4%
     - 3,148 of 3,194, 98.6%

Verilator counts a line point per block of statements, so the counts are
far below the number of source lines.

Environment models
------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Model
     - Behaviour
   * - command engine
     - 64 tags, random lookup and write mix, releases after a random delay,
       response backpressure
   * - DRAM
     - AXI4 slave with a sparse store, variable or fixed latency, backpressure on
       every channel, reads out of order across IDs, injected SLVERR and DECERR,
       protocol checks on the master's side
   * - APB driver
     - programs the configuration and reads counters through ``include/thb_regs.h``
   * - compressor
     - sizes after a random delay, out of order across tags, drawn from tiny,
       medium and uncompressed sizes
   * - flash
     - refuses to program a unit that was not erased or out of unit order,
       checks every OOB record against the writes it carries, keeps its
       contents across the block's reset, completes commands after random
       delays and out of order, and injects program and erase failures

Test plan
---------

Status is kept in the README's results and known-issues lists; this table is the
plan.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Area
     - Tests
   * - common cells
     - FIFO, skid buffer and arbiter against queue models; SECDED with every
       single-bit position and random double errors; RAM wrappers against an
       array model
   * - front end
     - random lookups, writes, sizes, commits, exclusive requests and background
       lookups against a lock-table model (exclusivity, FIFO order per LB, read
       after write, progress); same-LPN rewrite with a write to another LPN in
       between; sizes in reverse order; tag, range, size and release errors;
       reset in mid-traffic and a request in the first cycle after it
   * - register unit
     - reset values, access types, PSLVERR, write-one-to-clear, counters, the
       configuration lock, reset in mid-access
   * - descriptor cache and AXI master
     - random multi-client traffic against a flat memory model with ECC errors
       injected; dirty eviction with a miss in flight; CAS racing writes; 16 and
       32 byte neighbours in one line; all MSHRs busy; flush-all and
       invalidate-all; AXI errors; reset in mid-traffic; a request accepted in
       every cycle around the write response that releases its line's
       write-back slot; misses and a full-line write with every way pending or
       held while their lines sit in the write-back buffer, and a flush-all
       over held ways; a write and a read of one line in consecutive cycles;
       hit rate, hit latency and miss throughput. The hazard tests of
       ``make test-cache``:

       * ``hz_timing``: hits on one line, bank or set, one to four cycles
         apart and in streams, each acceptance, response and enabled cycle
         against a model of the stall rules
       * ``hz_alloc``: misses and full-line writes into one empty set in
         consecutive cycles take ways in order, one copy each
       * ``hz_evict``: requests one to six cycles behind the miss that evicts
         their line, also behind a stall
       * ``hz_ecc``: single- and double-bit errors with the next request one
         to five cycles behind on the line, its bank or its set, a corrupt
         dirty victim, and an error that cuts parked replays
       * ``hz_fill``: requests to a line from 8 cycles before to 10 after its
         fill arrives, and the clock on until the parked ones have answered
       * ``hz_barrier``: flush-all and invalidate-all between writes and reads
         of one line, and DRAM up to date when a flush answers
       * ``hz_wb_fail``: requests around a refused write response, and a
         failed slot sent again while a request takes its line back
       * ``hz_wb_stall``: requests that take refused lines back in the
         write-back stall, which ends and comes back
       * ``hz_gate``: both clocks off while fills and write-backs wait only
         for DRAM
   * - lookup path (top level)
     - block form, straddle with offset sum m and m - 1, compressed cm0,
       page-mapped runs, runs at nonzero slots, NULL runs, missing descriptors,
       descriptors spanning lines, ppa entries straddling lines, the 6,044-byte
       worst case, run-length maps, each of the four maps plain and at every
       run-length width (forced where the encoder would choose another),
       corrupt descriptors, ECC and AXI errors, tag
       reuse, range errors, backpressure, reset, random mixes, throughput on hits
       and on misses
   * - heap allocator
     - random allocations and frees against a model of every live block
       (alignment, class, bounds, overlap, offset 0, pin); splitting from 8 KiB
       down to 64 B; exhaustion and recovery; init and reset in mid-traffic;
       spill and reload of the DRAM state
   * - update engine
     - random host, GC and scrub groups against the update model with
       byte-exact descriptor images after every run; directed straddle, runs of
       256, plain smaller, tie rule, DR1, DR2, growth to 8 KiB, CAS failure,
       stale GC source, heap exhausted, corrupt old copy, memory errors, reset
       in mid-group; cost per group and clock enable
   * - write packer
     - random traffic on three streams against a batching and packing model;
       every close rule, program failures, the reserve stall, reset; throughput
       and clock enable
   * - block table
     - format, random count operations, bucket moves and victims against a
       table model; DR4, DR7, reserve, bad blocks, erase back to the pool,
       memory errors, reset; a final check of every DRAM entry
   * - flash command unit and format
     - four client models and a sequencer model with out-of-order completions
       and unknown IDs; grant order after reset; format with erase failures
       and reset in mid-format
   * - GC engine
     - victims with OOB records, lookups racing modelled host overwrites, the
       fence, uncorrectable reads, erase failures, poll backoff, reset
   * - write path (top level)
     - write basics, sequential fill to 128-bit descriptors, read after write
       under random traffic, the straddle with offset sum m, runs of 256, plain
       cm0, a descriptor that outgrows its class while lookups wait, heap
       exhausted, memory errors, program and erase failures, the reserve, reset
       in mid-traffic, clock enables at 5% mixed load; the three invariants
       after every write test
   * - scrub, checkpoint, recovery, GC and scrub engines alone
     - scrub: scan rules, lookups and OOB reads out of order, sizes from the
       OOB, lb_last, the fence, the room rule, reset (``make test-scrub``);
       checkpoint: image PB grants, image units, their chain and addresses, the
       record log over the anchors with stepped-over units and anchors, the
       two record copies, the release of replaced and failed images, the
       retry delay, generations per attempt, failures, pending requests,
       format and recovery hand-over
       (``make test-ckpt``); recovery: the anchor-log search, unreadable
       record units and suspect anchors, the image chain, the return of other
       image PBs, placement, merged replay, skips, block-table
       operations, failures (``make test-recover``); registers: the image size
       and free-space check and ``CFG_ERR`` (``make test-regs``); block table:
       image grants, the pool kept for the image, rebuild and BlkRecover in
       every state; GC:
       set-aside victims, releases at commits and failures, hold, scrub
       fence, the scan of a PB that recovery closed part way; checkpoint
       unit: the release of GC's victims (``make test-blocks``, ``make
       test-gc``, ``make test-ckpt``)
   * - scrub at the top level
     - an aged page-mapped LB rewritten to the block form that the reference
       codec predicts from the observed locations (scrub_basic); host
       overwrites during a scrub (scrub_race); an LB with unmapped LUs is no
       candidate (scrub_partial); GC, scrub and host traffic on a small drive
       with the erase-before-program rule throughout (soak_all); the mixed
       trace (``make mixed-trace``, outside CI)
   * - reset and test enable at the top level
     - reset in mid-traffic through the reset synchronizer, every ready and
       valid output low while ``rst_ni`` is low and for the two cycles after,
       a lookup and an APB read offered in the first cycle after ``rst_ni``
       rises (reset); clock gates hold the clock while the block is idle, and
       every one passes it with ``test_en_i`` high (test_enable), which every
       other test ties low; in scan mode, a reset asserted and released with
       the clock stopped, at power-up and again with the block enabled and
       both tokens running, then APB reads with every assertion on
       (``thb_top_scan_reset_tb``, ``make test-top-sv``)
   * - checkpoint and recovery at the top level
     - checkpoint, power cycle (DRAM lost, flash kept, unanswered requests
       dropped), recovery: every answered write resolves, the record's fields
       computed from the configuration (ckpt_basic, ckpt_after); power cut
       during the erase, the image and the record (ckpt_reset_during); a
       checkpoint with GC relocations in flight (ckpt_dr5); DR6 (ckpt_dr6);
       random power cycles in a mixed run with GC, scrub and periodic
       checkpoints (ckpt_random_reset); no valid record (recover_none); a flush
       write-back error fails the checkpoint (ckpt_flush_error); one LPN with
       an answered write, a write refused ``RspErrHeap`` and a programmed
       write not answered at the power loss (recover_err_open); units that
       read uncorrectable at recovery counted in ``READ_UNCORR`` with its
       interrupt (recover_unc_count); the checkpoint after a recovery fails
       on an image program, and the next one commits the generation after it
       (recover_ckpt_fail)
   * - anchor record log (anchor_log)
     - 513 and more records over anchors 0 and 1 with power cut while anchor 1
       is prepared (the cut erase leaves it unreadable), during an image
       program, during copy 0 and during copy 1, each followed by recovery,
       every answered write and the three invariants. A model of the log
       judges every anchor erase, record copy and image release at the flash
       port, and the anchors' erase counts are held to the wear rule
   * - anchor layout soak (anchor_soak)
     - the stimulus of soak_recover under the model of the log: host, GC,
       scrub and periodic checkpoints on 2 LBs and 10 PBs with program and
       erase failures (data and anchor PBs), DRAM read errors, backpressure
       and power losses at random points, then the invariants and the wear
       rule (``+power_cycles`` and ``+span`` as in soak_recover)
   * - failed image program (anchor_image_fail)
     - a two-PB image whose program fails in its second PB, then in its
       first: ``CKPT_FAIL``, the failed PB bad, the other erased and back in
       the pool, the retry commits with the next generation, then recovery.
       Programs of the failed attempt may follow its failed completion at the
       flash port, but not once the write path or the release has moved
   * - failed anchor erase (anchor_erase_fail)
     - the opening of anchor 0 after format and the preparation of anchor 2
       fail: each is marked in ``anchor_bad``, counted in ``BAD_BLOCKS`` and
       passed over, also across recovery; a failed copy 0 and a failed copy
       1 are stepped over
   * - unreadable record units (anchor_unc, anchor_suspect)
     - one copy of the newest record unreadable, recovery loads it; both
       copies unreadable, recovery fails rather than load the record before;
       an unreadable anchor that no record names is ignored, the prepared one
       that the newest record names fails recovery; a format then continues
       the generations 512 above those at the anchor heads
   * - GC's checkpoints at the reserve (anchor_gc_barred, named for the
       erase bar it once tested)
     - the smallest drive with a one-PB image and ``GC_THRESHOLD`` 0,
       overwrites of one LB: the checkpoints GC asks for find their image PB
       while the host waits at the reserve, and every write commits
   * - batches of set-aside victims (anchor_aside_batch)
     - 24 PBs, ``GC_THRESHOLD`` 16, random overwrites of two LBs: GC erases
       nothing itself, every checkpoint releases at least two victims on
       average, ``GC_VICTIMS`` counts the released victims, and recovery
       finds every answered write
   * - the smallest drive with an image program failure (anchor_aside_small)
     - ``RESERVE`` 2, 9 PBs, a one-PB image: one image program fails, the
       retried checkpoint finds its image, the host's rounds all finish, a
       checkpoint's release erases GC's victims, and recovery finds every
       answered write
   * - two image program failures in a row (aside_image_fail,
       aside_image_fail4)
     - one LB on 10 PBs and four LBs on 24 PBs, a one-PB image: the image
       programs of the next two checkpoint attempts fail while GC holds
       set-aside PBs. The host waits through both retries, every write is
       answered ``RspOk``, a later checkpoint commits and ``DRIVE_FULL`` is
       clear at the end
   * - free-space rule of the image (anchor_space_rule)
     - a two-PB image and ``PB_COUNT`` one below ``RESERVE + 5 + 2 * I``:
       format, enable and recover refused with ``PSLVERR`` and ``CFG_ERR``,
       no flash command, no DRAM write; one PB more formats with the image
       held and recovers
   * - the spare lent to GC (anchor_lend)
     - GC programs fail inside victims, each the first program of its PB,
       until the pool holds exactly the next image and the spare and GC holds
       none: GC must take the spare, finish the victim and let the host
       go on, and every write must be answered; the invariants, then a power
       cycle and recovery
   * - drive full (write_reserve)
     - new LPNs fill a legal drive to the reserve while GC has nothing to
       gain: ``DRIVE_FULL`` and its interrupt, one PB from the reserve for
       the writes in flight and those that fit, then every write refused with
       ``RspErrFull`` within 16 cycles while lookups are served and nothing
       is erased; the invariants, and writes again after a reset and a format
   * - GC erase fence (R2)
     - ``make test-gc`` (fence) checks that GC waits for exactly the granted
       tags; ``make test-top`` gc_r2 runs the deadlock sequence
   * - scrub copy from a GC victim (R3)
     - ``make test-top`` (scrub_gc_fence): GC collects a PB that scrub copies
       read; no program with a source in the victim is issued after its
       erase, and unhanded scrub LUs of the victim are dropped
   * - scrub at the free-pool reserve (R4)
     - ``make test-top`` (scrub_reserve): the pool falls to the reserve while
       scrub runs; scrub takes no PB at or below it, GC completes its victim,
       the host resumes
   * - scrub program failure at the reserve (W4, S1)
     - ``make test-top`` (gc_scrub_fail): scrub's spare opens with the pool
       at the reserve and the host waiting, held there by holding scrub's
       programs and GC's OOB reads at the flash port, and its first program
       fails; the rest of the LB is dropped, the copies programmed before
       commit, and GC's fence, the host and scrub go on
   * - writes at the edges of ``STATUS.DRIVE_FULL``
     - ``make test-top`` (full_edge): ``STATUS`` read back to back while the
       drive fills and frees; each write must see the value of the cycle
       before its transfer
   * - requests to one LPN on a full drive
     - ``make test-top`` (full_same_lpn): a lookup, a write and a lookup of
       the same LPN while ``STATUS.DRIVE_FULL`` is set; the write is refused
       and both lookups return the old location
   * - DRAM refusing every write (H6a)
     - ``make test-cache`` (wb_stall) holds each client's requests in the
       stall to their outcome, the block table's wait and the barrier ahead
       of it; ``make test-top`` (cache_wr_refuse_all) drains host writes and
       lookups while DRAM still refuses every write, each answered within
       20,000 cycles, and every write after the stall commits;
       ``make test-top`` (wb_stall_lost) makes the block table wait for good,
       and the requests are answered once its counts are lost (H6b);
       ``make test-blocks`` (mem_err) checks that with the counts lost the
       drive is full while GC is busy and holds set-aside PBs
   * - bad PBs at format (H1a)
     - ``make test-flash`` (format refuse, and every format against its good
       PBs) and ``make test-top`` (format_refuse): the smallest drive with one
       PB failing its erase is refused at the end of its format
   * - uncommitted units in a closed PB at a checkpoint (R1)
     - ``make test-top`` (ckpt_case1): a batch across the end of PB A,
       programmed and uncommitted at the checkpoint, then answered and a power
       cycle; the batch survives and A is not erased before the next
       checkpoint
   * - end offset of the last LU (R5)
     - a PU holding one LU of 1,000 bytes and another holding one uncompressed
       LU; both OOB records have count 1 and offset 0, and their end offsets
       (1,000 and 4,096) tell them apart. Scrub and GC must rewrite the first
       at 1,000 bytes, packed with others.
   * - heap space moving between size classes (R6)
     - ``make test-heap`` (split) frees 8 KiB blocks and then allocates 2,000
       blocks of 64 B once the bump region is used up; none is refused.

Clock-enable duty
-----------------

The power target is checked at the top level by ``power_steady`` and
``power_mix``. Each reads ``CYCLES`` and every ``ACTIVE`` counter over APB at
the end of its window, and every engine's enable must be high on at most 10%
of the cycles. Every run is held to the target, the short 4-LB runs of the
suite as much as the 64-LB run, so a pass on 64 LBs does not make up for a
miss on 4.

``power_steady`` is the acceptance measurement of the target. The drive has
``LB_COUNT`` 4, ``PB_COUNT`` 16, ``RESERVE`` 2 and ``BATCH_TIMEOUT`` 256,
checkpoints and scrub are off, and the other configuration registers keep
their reset values (``GC_THRESHOLD`` and ``TS_PRESCALE`` 0). Every port is
always ready, DRAM answers in 20 cycles and sizes follow their writes within
8 cycles. The LBs are first written in LPN order with the sizes sent in
request order, a tenth of the LUs 4,096 bytes and the rest 500 to 2,800 bytes,
and then 1,024 writes of such sizes go to random LPNs. Next, 400 requests,
lookups and overwrites in turn at random LPNs, are sent back to back, and the
cycles per request between the 50th and the 50th-last answer give the
saturated rate. After ``CTRL.CNT_CLEAR``, 100 more requests of the same mix
are sent, one every N cycles, where N is 20 times the saturated cycles per
request, which is 5% of the saturated rate. The counters are read once every
request has been answered. ``+lbs=N`` sets ``LB_COUNT``, and
``make power-steady`` runs seeds 1 to 3 (``POWER_STEADY_LBS`` sets the LBs).

``power_mix`` takes the load from the mixed trace. It fills LBs in LPN order,
then overwrites a random quarter of their LUs, each once and in random order,
with sizes from zstd and lz4 as the mixed trace has them (a rewrite draws new
data). On that drive it measures the saturated rate of lookups and overwrites
in turn at random LPNs of those LBs (1,000 requests back to back, leaving out
the first and last 150 answers), and then offers 5% of that rate, with the
same mix, at cycles drawn uniformly over a 100,000-cycle window. The drive has
16 PBs more than it has LBs, checkpoints and scrub are off, and every port is
always ready. The run in ``make test-top`` fills 4 LBs, and
``make power-mix-full`` runs the same test on the mixed trace's own 64 LBs
(``+lbs=64``, set by ``POWER_MIX_LBS``).

``power_low`` is the lookup-only version on a preloaded mixed trace, over a
22,000-cycle window.

Cover points
------------

The cover points are SystemVerilog cover properties in
``dv/coverage/thb_cover.sv``, bound into the RTL for the coverage builds only.
Each is counted over every bench that holds its module. A new response status
or interrupt gets a point of its own in ``thb_fe_cover`` or ``thb_regs_cover``.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover points
     - Condition
     - Module
   * - ``offset_sum_m``, ``offset_sum_m_minus_1``
     - a block-form answer whose offset sum is exactly m (the LB straddles two
       PBs and the LU is the first of bp1), and m - 1
     - ``thb_lookup_step``
   * - ``am_absent`` to ``cm1_rl7`` (36 points)
     - each of am, cm0, sm and cm1 read absent, plain and run-length coded at
       every width from 1 to 7
     - ``thb_lookup_step``
   * - ``run_at_slot1`` to ``run_at_slot7``
     - a page-mapped answer whose run starts at that slot of its PU
     - ``thb_lookup_step``
   * - ``ppa_entry_two_lines``
     - a page-mapped answer whose ppa entry spans two cache lines
     - ``thb_lookup_step``
   * - ``run_of_256``
     - a map with a run of exactly 256 equal bits, sized for encoding
     - ``thb_update_size``
   * - ``plain_smaller``
     - the plain form chosen because every run-length width needs more than 32
       words
     - ``thb_update_size``
   * - ``gc_lost_to_host``, ``scrub_lost_to_host``
     - a conditional relocation not applied because a host write moved the LU
       first
     - ``thb_update``
   * - ``outgrow_with_lookups_waiting``
     - the update engine allocates a larger class for an existing descriptor
       while host lookups wait behind its exclusive lock
     - ``thb_top``
   * - ``reset_in_checkpoint``
     - ``rst_ni`` asserted while a checkpoint runs
     - ``thb_top``
   * - ``status_ok`` to ``status_err_full``
     - a response with each of the eight statuses that are sent. The reserved
       ``RspErrWrite`` has an assertion in place of a point, which fails any
       run that answers with it
     - ``thb_fe``
   * - ``irq_req_err`` to ``irq_wb_stall``
     - each of the 17 bits of ``IRQ_STATUS`` set
     - ``thb_regs``
   * - ``alloc_16b`` to ``alloc_8k``
     - an allocation of each of the ten size classes
     - ``thb_heap``
   * - ``lock_table_full``
     - every entry of the lock table in use
     - ``thb_fe_lock_exec``
   * - ``granted_after_marker_commit``
     - a lookup that waited behind a write marker granted after that write's
       commit
     - ``thb_fe_lock_exec``
   * - ``exclusive_granted_over_markers``
     - an exclusive request granted while markers are queued on its LB
     - ``thb_fe_lock_exec``
   * - ``miss_merged_into_mshr``, ``miss_served_from_write_back``
     - a miss merged behind an MSHR of the same line, and a miss installed from
       the write-back buffer
     - ``thb_dcache_decide``
   * - ``slot_released_while_installing``
     - a write-back slot's response arriving while a miss installs from it
     - ``thb_dcache_wb``
   * - ``all_mshrs_busy``
     - all 32 MSHRs in use
     - ``thb_dcache_mshr``
   * - ``ecc_single_error``, ``ecc_double_error``
     - a corrected and an uncorrectable SECDED error on a line read
     - ``thb_dcache_data``
