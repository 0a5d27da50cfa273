Design review
=============

The plan was reviewed before design by reviewers who had no part in it and saw
only the requirements and the plan. They worked concrete cases through it
(operations meeting on the same state, full queues, errors and resets in
mid-operation) and recomputed its budgets. A second review of the plan added
rows R1 to R6. Every row below held against the plan and changed it; the last
column names the test or run that covers it, or says that it is not covered yet.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - LPNs 10 to 12 share a PU at slots 0 to 2. Overwriting 11 cuts the run,
       and the re-created run at 12 resolved to slot 0, which holds LPN 10. GC
       then judged 12 stale.
     - critical
     - ppa entries are 43 bits and carry the run's start slot
     - ``make test-top`` (nonzero_slot: a shared PU cut in the middle, every
       remnant looked up); ``make test-update`` (cut_pu: the cut written by the
       update engine, the remnant keeps slot 2); ``make test-top`` (gc_dr1: GC of
       that PB keeps every remnant, sources at slots 0 and 2)
   * - DR2
     - A full-line write of a new 16 B copy overwrote three neighbouring 16 B
       descriptors in the same line.
     - critical
     - full-line writes without fill only for lines the copy covers whole; 16
       and 32 B classes use masked writes
     - ``make test-cache`` (dr2_neighbours) and ``make test-top``
       (dr2_neighbours); commit side: ``make test-update`` (neighbours: 16 and
       32 B copies committed beside others in one line, neighbours unchanged)
   * - DR3
     - Tag 1 writes X, tag 2 rewrites X, tag 3 writes Y in the same LB. The
       exclusive grant waited for the marker at the head, so the host stream
       deadlocked; sizes arriving out of order did the same.
     - critical
     - the exclusive grant needs no active reader and no other exclusive,
       whatever markers are queued; markers gate only the lookups behind them
     - ``make test-fe`` (fe_dr3: rewrite with a write between, sizes in reverse
       order); ``make model`` (ownership model)
   * - DR4
     - A host batch programmed its first units into the end of PB 7 and stalled
       at the reserve. PB 7 closed, became the victim, and was erased before
       the batch committed.
     - critical
     - per-PB count of programmed units waiting for a commit; a PB joins the
       bucket lists only at zero
     - ``make test-blocks`` (dr4: a closed PB with pending units never becomes
       a victim); ``make test-packer`` (BlkProgrammed per completed program);
       ``make model`` checks erase safety with the host stalled at the reserve;
       ``make test-top`` (gc_dr4: batches across PB ends, host stalled, GC
       erasing, no programmed and unanswered unit erased)
   * - DR5
     - A checkpoint stored the open block's write pointer while GC copies below
       it were uncommitted; recovery lost them.
     - critical
     - the checkpoint records per stream the oldest uncommitted unit as the
       replay start
     - ``make test-packer`` (snapshot_mid, snapshot_retry, snapshot_switch:
       the start against the bench's model); ``make test-recover`` (skips
       below the start, slot of the start unit); ``make test-top`` (ckpt_dr5:
       a checkpoint with GC relocations in flight, power cycle, recovery)
   * - DR6
     - X written after a checkpoint into PB P, P collected and erased, then a
       reset: recovery could not replay X's copy, so X came back old.
     - critical
     - a PB with units programmed since the last checkpoint is not erased until
       the next checkpoint commits; GC asks for a checkpoint when its victim is
       barred (serials counted per stream, one floor per stream)
     - ``make test-gc`` (erase_bar); ``make test-top`` (ckpt_dr6: that
       sequence with a power cycle and recovery, and no erase of a PB at or
       above its floor throughout every checkpoint test)
   * - DR7
     - The bucket index takes 1,025 values; a full PB wrapped to list 0 and GC
       copied full blocks forever.
     - major
     - list = max(index, 1) - 1
     - ``make test-blocks`` (dr7: curpgs = maxpgs and maxpgs - 1 at maxpgs
       8,000)
   * - DR8
     - A lookup released its lock but its response was held by backpressure; GC
       erased the victim and the response pointed at erased flash.
     - major
     - the erase fence waits for lookup tags, not locks
     - ``make test-gc`` (fence: the erase waits for every tag of the snapshot
       taken when the relocations resolved); ``make test-top`` (gc_dr8:
       response backpressure and late releases, no erase under a held
       translation)
   * - DR9
     - Relocated survivors that were not consecutive each took their own PU, so
       a victim needed two PBs to free one.
     - critical
     - LUs of one batch share a PU whenever they fit
     - ``make test-packer`` (random: every PU checked against the packing
       model, across runs and LBs); ``make test-top`` (gc_dr9: 0.497 PB gained
       per victim whose PUs keep two of four LUs, against 0.5 by the rule)
   * - DR10
     - A run-length cm0 of 128 runs took 32 cycles in one decoder, half the
       cached lookup rate.
     - major
     - four run-length decode lanes, each decoding a map of its own at four
       entries per cycle, or eight at widths up to 3
     - ``make test-top`` (perf_rle: cm0 at width 3 with about 130 entries, 3.7
       cycles per lookup)
   * - DR11
     - At 5% load the lookup engine stayed enabled through each lookup's hit
       latency, and the packer while a batch waited.
     - major
     - enables only on cycles with work; timers in the always-clocked part
     - ``make power-mix-full`` gives the update engine 4.7% and the cache
       5.5% enabled at 5% of the saturated mixed rate (57.0 cycles per
       request) on the mixed trace's 64 LBs after its random overwrites,
       every other engine under 2%; ``make test-top`` (power_mix, 4 LBs,
       known failing) gives 12.3% and 14.3%; the update engine holds
       its clock while it waits for the cache; the packer holds a waiting batch with its clock off
       (``make test-packer``, close_timeout). The lookup-only proxy
       (``make test-top``, power_low, known failing) still misses: the lookup
       engine is enabled on 31% of cycles, 35 cycles per lookup, at 5% of a
       saturated rate of 5.7 cycles per lookup (32% and 42 cycles at 6.6
       before); cached lookups take 5.7 cycles on the mixed trace (perf_hit),
       3.7 with a run-length cm0 (perf_rle) and 6.8 with run-length am, sm and
       cm1 (perf_rle_page), and 29.3 when every access misses (perf_miss)
   * - DR12
     - 32 banks of 8 KiB with 512-bit rows cannot be built from 256x256
       macros.
     - minor
     - 16 banks of 16 KiB, two macros each
     - ``make synth-dcache`` (32 fakeram7_256x256 data macros)
   * - DR13
     - The 32-bit offset in 16 B granules reaches 64 GiB only.
     - minor
     - the 64 GiB limit and the heap-exhausted outcome are specified
     - ``make test-heap`` (exhaust), ``make test-update`` (heap_full) and
       ``make test-top`` (write_heap_full: ``RspErrHeap``, old mapping kept)
   * - R1
     - A batch closed PB A with uncommitted units, a checkpoint was taken before
       the commit, and the batch was then acknowledged. Recovery replayed only
       PBs written after the checkpoint and open blocks, so the acknowledged
       write came back old; GC could even erase A first.
     - critical
     - the replay start is the oldest uncommitted unit across all PBs of the
       stream, closed ones included, and such PBs are not erased until the next
       checkpoint commits
     - ``make test-top`` (ckpt_case1: the batch survives a power cycle and A
       is not erased before the next checkpoint); ``make test-recover``
       (erased_pbs: a PB erased after the checkpoint is freed, not listed)
   * - R2
     - The free pool is at the reserve, host write W waits for a PB, lookup R to
       the same LPN waits behind W's marker with its tag in use. The erase fence
       waited for R's tag, R for W, W for the erased PB: deadlock.
     - critical
     - the fence waits only for tags already granted their lock
     - ``make model`` (ownership model deadlocks without the rule); the front
       end's ``fence_tags_o`` gives the granted set and ``make test-gc`` (fence)
       checks that GC waits for exactly that set; ``make test-top`` (gc_r2, known
       failing: with 4 PBs and a reserve of one the GC stream's spare PB holds
       the last free PB, so the host stays stalled; with 5 PBs it passes)
   * - R3
     - A scrub copy from victim V waited in a busy channel while GC relocated the
       same LU and erased V. The copy then programmed garbage with a valid OOB
       record, which recovery replayed first.
     - critical
     - V's erase waits for issued scrub copies from it; unissued ones are
       cancelled (scrub drops its LUs from V and hands nothing under the
       fence, GC closes the scrub batch and waits until its programs are done)
     - ``make model`` (ownership model); ``make test-scrub`` (fence);
       ``make test-gc`` (scrub_fence); ``make test-top`` (scrub_gc_fence: no
       program with a source in the victim after its erase)
   * - R4
     - Scrub took the last free PB after GC had started a victim, so GC could
       not place the survivors and no PB was ever freed.
     - critical
     - the reserve is for GC alone; scrub starts an LB only while its stream
       holds a spare PB and has nothing left to program, so it never needs a
       PB mid-LB and never waits at the reserve (instead of aborting)
     - ``make model`` (ownership model deadlocks without the rule); ``make
       test-scrub`` (room); ``make test-top`` (scrub_reserve: no scrub PB at
       or below the reserve, GC finishes, the host resumes)
   * - R5
     - The OOB record gave only start offsets, so the last LU of a PU could not
       be told from an uncompressed one and grew to a whole PU at every
       rewrite.
     - major
     - the OOB record carries the end offset of the last LU (13 bits)
     - format fixed in the package and :doc:`interface`; ``make test-packer``
       checks every end offset, ``make test-gc`` and ``make test-scrub`` the
       sizes GC and scrub take from it
   * - R6
     - Freed heap space never moved between size classes, so first writes
       failed as heap exhausted with most of the heap free.
     - major
     - the allocator splits larger free blocks and merges free buddies; buddy
       state in DRAM and in the checkpoint
     - ``make test-heap`` (split: 8 KiB blocks freed, then 2,000 allocations
       of 64 B after the bump region is used up, none refused)
   * - W3
     - A program to unit 40 of PB X failed while units 41 to 60 completed, and
       the batch was answered. After a power loss recovery's walk of X ended
       at unit 40, so 41 to 60 went back to their checkpointed mappings. A
       single retention error cut off a PB the same way.
     - critical
     - the walk ends only at an erased unit or after unit 1,023 and steps over
       every other unreadable unit; a PB whose unit 0 is unreadable is placed
       by its first readable unit
     - ``make test-recover`` (w3_gap: failed programs in mid-PB with later
       units completing, single uncorrectable units; unit0_unreadable);
       ``make test-top`` (recover_w3_gap, recover_w3_unc, recover_w3_unc0)
   * - F1
     - PU 0 of a host batch failed and its retry was issued after PUs 1 to 4.
       The retry's sequence number lay above theirs, so a checkpoint whose
       start named the retry made recovery drop PUs 1 to 4 and place no PB
       below the retry's, although their LUs were answered.
     - critical
     - every OOB carries ``first_seq``, the sequence number of its PU's first
       program; the snapshot's start names that program, and recovery filters
       by ``first_seq``
     - ``make test-packer`` (snapshot_retry_order, snapshot_retry, every
       retry's ``first_seq``); ``make test-recover`` (retry_order); ``make
       test-top`` (ckpt_retry_order)
   * - F2
     - A host write answered ``RspErrHeap`` had its units on flash, so
       recovery replayed it and it could succeed, which nothing specified.
     - major
     - the outcome is specified: after recovery such an LPN shows the newest
       ``RspOk`` write or a later one that was not answered or answered with
       a commit error; the top bench accepts exactly that set
     - ``make test-top`` (recover_err_write; near a full heap the replay can
       still drop a group in the cases of F5 and F6)
   * - X3
     - Nothing said what a unit whose program failed reads. If it read
       erased, the walk would end there and lose the answered units behind
       it; if it read OK, replay could map an LPN to it.
     - critical
     - such a unit must read uncorrectable until its PB is erased, which the
       flash model does
     - ``make test-recover`` (w3_gap, retry_order); ``make test-top``
       (recover_w3_gap, ckpt_retry_order)
   * - X6
     - A unit that read uncorrectable at recovery was skipped, and the
       answered writes in it went back to older data with no event.
     - minor
     - the loss is specified, and recovery pulses ``read_uncorrectable`` for
       every unit it steps over, so ``READ_UNCORR`` counts it
     - ``make test-recover`` (every test checks the count of events against
       the model's unreadable units)
   * - W1
     - GC's victim is barred and GC asks for a checkpoint, which fails (an
       area erase or an image program fails, or the flush answers an error).
       The checkpoint unit signalled only a commit, so GC waited for good and
       the host stopped at the reserve. One bad area PB failed every later
       checkpoint, and an image larger than its area failed every time.
     - critical
     - ``end_o`` ends every checkpoint, committed or failed, with
       ``CKPT_FAIL`` on a failure, and GC asks again; a retry delay of 2^10 to
       2^24 timestamp steps after each failure; a skip list of up to four bad
       PBs per area, with a spare PB required; the image size is checked when
       the configuration is used (``CFG_ERR``); the area wear is stated
     - ``make test-ckpt`` (end_on_fail, retry, skip, fit); ``make test-regs``
       (regs_fit); ``make test-top`` (ckpt_w1_erase, ckpt_w1_program,
       ckpt_w1_flush, ckpt_w1_size)
   * - W5
     - Checkpoint 2 commits in area B, and GC then erases a PB that only
       checkpoint 1's floors protect. At recovery B's only record copy reads
       uncorrectable, recovery falls back to area A and replays from its
       floors, and an LPN relocated from the erased PB comes back stale while
       recovery reports success.
     - critical
     - the record is written twice, copy 1 only after copy 0 completed;
       recovery reads both copies in every candidate PB and fails with
       ``RECOVER_FAIL`` when an unreadable read could be a newer record, so
       it falls back only past a record that was cut before commit or whose
       image a later attempt overwrote
     - ``make test-recover`` (record_copies, records); ``make test-ckpt``
       (copies); ``make test-top`` (recover_w5_record: one copy unreadable;
       recover_w5_both: both unreadable, recovery fails)
   * - X11
     - Copy 0 of checkpoint g3 completes, copy 1 fails and its PB goes on the
       skip list. The retry g4 overwrites g3's image, and a reset during g4
       leaves g3's copy as the newest valid one, so recovery failed although
       the older area's record was intact and was the one GC kept to.
     - critical
     - every attempt takes its own generation; an image read that is erased
       or carries a higher generation sends recovery once to the other area's
       copy. A bad PB found by a failed attempt still makes recovery fail
       until the area commits again, which the recovery page states
     - ``make test-recover`` (record_copies: later generation in the image,
       uncorrectable image unit, erased image unit with no other copy);
       ``make test-ckpt`` (generations)
   * - X12
     - Area PBs wear out after about four days at one checkpoint a minute,
       faster with GC's requests. Every checkpoint then fails, the floors
       never move, GC waits on its barred victim and the host stops at the
       reserve.
     - critical
     - the wear figure now counts GC's requests and the hang at the end of
       the areas' life is stated as a known issue; rotating the area PBs
       through the free pool, or GC giving a barred victim back, is left
       open. Superseded by W6, which retires the areas.
     - W6
   * - X13
     - The record's ``copy`` and ``skip`` fields had no place in the OOB
       layout, so a model and the RTL could put them in different slots.
     - minor
     - the record has its own layout over the OOB (``thb_ckpt_record_t``),
       with ``copy`` and ``skip`` as fields, given in :doc:`write_path`
     - ``make test-ckpt`` (every copy's OOB compared whole); ``make
       test-recover`` (record_copies)
   * - W2
     - Sequence numbers (32 bits) wrapped after 2^32 programs, a small part of
       one fill of a 1 PiB drive, and block-open serials after a few drive
       writes. After a wrap recovery dropped or misordered committed units,
       pending counts underflowed, sequence numbers came back and GC's erase
       bar let a new PB be erased before the next checkpoint.
     - critical
     - ``SeqW`` and ``SerialW`` are 64 bits (a 62-bit count per stream), more
       than 2^10 times the life of the largest drive, and every compare is a
       plain compare of the whole value; a test presets the counters through
       the commit record
     - ``make test-recover`` (wrap: counters just below 2^32 and 2^30 and far
       beyond); ``make test-packer`` (seq_load past 2^32); ``make test-gc``
       (erase_bar with 64-bit floors); ``make test-blocks`` (grants and
       rebuild with 64-bit serials); ``make test-top`` (recover_w2_wrap)
   * - X1
     - The commit record kept ``start[s].seq``, ``seq_next`` and the serials
       in 40-bit slot fields, so a 64-bit serial lost its upper bits and the
       floor fell far below the PBs written since the checkpoint.
     - critical
     - the record has its own full-width layout over the OOB bits
       (``thb_ckpt_record_t``)
     - ``make test-recover`` (wrap, records); ``make test-ckpt``
   * - X2
     - The block table and GC still kept 30-bit counts and a 32-bit serial,
       so a preset near 2^30 made the counter wrap and GC read a victim serial
       below the floor and erase a PB written since the checkpoint.
     - critical
     - entry words 2 and 5 hold the 64-bit serial, the counters and GC's
       compare take 62 bits
     - ``make test-blocks`` (every grant, rebuild and DRAM entry with 64-bit
       serials); ``make test-gc`` (erase_bar)
   * - X4
     - With unit 0 unreadable, recovery placed a PB by a later unit written
       after the checkpoint and sent ``BlkRecover``, which cleared the counts
       the image held for the units before it. GC could later erase the PB
       under live LUs.
     - major
     - ``BlkRecover`` of a PB already open with the same serial keeps its
       counts
     - ``make test-blocks`` (recover: an open PB recovered with its own
       serial); ``make test-recover`` (unit0_unreadable)
   * - X16
     - After the record moved to its own layout, the block table's document
       still listed word 5 as always 0 and nothing gave the record's bits at
       the flash port, so a model could not decode it or would zero the upper
       serial.
     - major
     - word 5 is listed once, as serial bits 63:32, and the record's bit
       layout is given next to the OOB record
     - ``make test-blocks`` (every DRAM entry checked with both serial words);
       ``make test-recover`` (records written by the bench from that layout)
   * - X17
     - ``READ_UNCORR`` after recovery also counted units whose program had
       failed, although their retry was replayed and nothing was lost.
     - minor
     - the count is specified as an upper bound that includes such units
     - ``make test-recover`` (w3_gap and retry_order count failed programs
       among the expected events)
   * - W4
     - Scrub's spare PB opens, host writes drain the pool to the reserve and a
       scrub program fails. The retry needs a PB the scrub stream cannot get
       above the reserve, scrub stays pending, GC waits for it at its fence, and
       GC, scrub and host all stop.
     - critical
     - the first request after a failure in a stream's open PB is a
       replacement, served from the reserve while the pool holds any PB, and
       host and scrub leave the last free PB for it
     - ``make test-packer`` (reserve_fail: every stream at the reserve with
       failures, only replacements granted, every batch done; reserve_scrub:
       the scrub case); ``make test-blocks`` (held: replacements of every
       stream served from the reserve); ``make test-top`` (w4_host, w4_gc,
       w4_scrub, gc_scrub_fail)
   * - H1
     - With 4 PBs and a reserve of one, GC's spare holds the last free PB while
       the host waits at the reserve, and the write never completes.
     - critical
     - the PBs GC holds count against the reserve, GC also runs while a host
       request waits, and format refuses a reserve below 2 or fewer than
       ``RESERVE + 4`` PBs
     - ``make test-blocks`` (held); ``make test-flash`` (format refuse);
       ``make test-top`` (gc_r2, which passes with 6 PBs at a reserve of 2
       and is known failing until it moves there; format_refuse)
   * - H1a
     - Format checked ``PB_COUNT`` against the minimum, not the PBs left good
       after the erases it runs, so a drive whose bad PBs took it below
       ``RESERVE + 4 + 2 * I`` was formatted and brought back the case of H1.
     - major
     - once the block table is idle after the last format operation, format
       checks its free pool against the same rule and ends refused
       (``STATUS.CFG_ERR``, no first checkpoint) when it falls short.
       Enabling the block after such a format is not refused by the register
       unit.
     - ``make test-flash`` (format refuse: 6 PBs with one bad refused, 7 not,
       a failed anchor erase not counted; every format checked against its
       good PBs); ``make test-top`` (format_refuse)
   * - H2
     - GC takes a victim whose every LU is live when nothing better is listed,
       so a drive whose closed PBs are all full relocates whole PBs forever.
     - major
     - no victim from list 1,023; a full drive sets ``STATUS.DRIVE_FULL`` and
       its interrupt, gives the host one PB from the reserve, and answers
       later writes ``RspErrFull`` while the host holds fewer than 128 units
     - ``make test-blocks`` (dr7, full); ``make test-fe`` (fe_full);
       ``make test-regs`` (status and interrupt bits); ``make test-top``
       (drive_full)
   * - H2a
     - A write taken in the cycle in which ``STATUS.DRIVE_FULL`` set or
       cleared saw the new value, one cycle ahead of the interface's rule, so
       software that read the status could not tell which writes would be
       refused.
     - minor
     - the front end registers ``drive_full_i``, so a write sees the value
       ``STATUS`` showed in the cycle before its transfer
     - ``make test-fe`` (fe_full, whose model takes the registered value);
       ``make test-top`` (full_edge)
   * - H3
     - A GC victim whose OOB read is uncorrectable left the lists and the pool
       until the next format, unseen.
     - major
     - the victim is retired with ``BlkBad``, counted in ``BAD_BLOCKS`` with
       ``FLASH_ERR``, and its readable LUs stay mapped
     - ``make test-gc`` (uncorrectable); ``make test-top`` (gc_oob_unc)
   * - X7
     - The lists count LUs, but survivors repack in LPN order and can need as
       many units as they held or more, so a victim below list 1,023 can free
       nothing or cost space while the host waits.
     - critical
     - while the host waits, five GC erases with no rise of the pool plus GC's
       PBs stop victim selection and count towards a full drive. A victim is
       handed out only if one unit per live LU fits GC's units and the pool
       with one PB to spare, and the pool keeps what GC may still take (row
       S2).
     - ``make test-blocks`` (gainless, fit, claim)
   * - X8
     - At the minimum reserve the host could take the last free PB, and one
       scrub program failure then deadlocked GC, scrub and host.
     - critical
     - host and scrub grants need two free PBs, so the last one is left for a
       replacement or for GC with no PB. Scrub copies that cannot be
       programmed are dropped (row S1).
     - ``make test-blocks`` (held); ``make test-packer`` (reserve_scrub)
   * - X9
     - Once set, the full state refused every write, so no overwrite could free
       space and only a format ended it, and it was set while the host still
       held a fresh PB.
     - critical
     - the drive is full only while the host holds fewer than 128 units, and
       writes are refused only then, so writes after the reserve grant can
       overwrite and free space
     - ``make test-blocks`` (full: no full state while the host holds room);
       ``make test-fe`` (fe_full)
   * - X10
     - ``gc_held`` reached the block table a cycle after a GC grant, so GC's
       spare could be judged as if GC held nothing and take the last PB.
     - minor
     - the grant pulse counts as a PB held
     - not covered by a test yet
   * - H4
     - A token right after a rewrite read the LB's header before the update
       engine had committed the rewrite. The header was still page-mapped and
       older than ``scrub_age``, so the LB was rewritten a second time.
     - major
     - the scan passes over the last two LBs rewritten until their headers
       are dated at or after the end of the rewrite
     - ``make test-scrub`` (rewrite, basic); ``make test-top`` (scrub_basic:
       ``SCRUB_LBS`` 1)
   * - H5
     - GC's fence dropped the held LU after the LU before it had been offered
       without ``lb_last``, so the LB ended without its marker and the next
       scrubbed LB shared its first PU.
     - major
     - a held LU of the victim is handed with ``lb_last`` before the
       acknowledgement instead of being dropped
     - ``make test-scrub`` (fence_tail; fence and every other test check that
       the last LU of each LB carries ``lb_last``)
   * - H6
     - With DRAM refusing every write, all eight write-back slots held failed
       lines and the cache took no request that might need a slot, so every
       client waited for good.
     - critical
     - write-back stall: ``STATUS.WB_STALL`` and its interrupt, lookups and
       scan reads that need a slot answer ``CacheErrAxi``, a flush ends with
       its error, failed slots are resent until DRAM takes one
     - ``make test-cache`` (wb_stall, err_bursts); ``make test-regs``
       (regs_cmd, regs_map)
   * - X14
     - The last group of a rewrite failed, so the header never showed the
       rewrite and a probe of that LB before every scan stopped scrub for good.
     - major
     - no probe. The scan only passes over a marked LB, and a mark is dropped
       when two later LBs have been rewritten, so a failed rewrite is picked
       again.
     - ``make test-scrub`` (rewrite: a rewrite never committed is passed over,
       then scrubbed again once two more LBs have been rewritten)
   * - X15
     - During the stall the block table's count operations were answered with
       errors and dropped, so a PB's count missed live LUs and GC erased them.
     - critical
     - the block table is never answered with an error for the stall. It
       waits for a slot and gives up the grant meanwhile, and an MSHR with
       one of its requests parked is never answered with errors (H6a extends
       the errors to every other client).
     - ``make test-cache`` (wb_stall: a block-table read waits through the
       stall and answers ``CacheOk`` after it; every test accepts stall errors
       for every client but the block table)
   * - H6a
     - During the stall the update engine, the heap and the checkpoint client
       also waited for a slot, so a host write whose group needed a line
       with a dirty victim, and every request behind it, waited until DRAM
       took a write again.
     - critical
     - every client but the block table is answered ``CacheErrAxi`` when it
       needs a slot during the stall, and takes it as a DRAM error. The
       update engine fails the group and keeps the old mapping, so its host
       writes are answered ``RspErrMem``. Block-table requests are taken in
       the stall too, and one that needs a slot parks on an MSHR with no way
       until a slot is released, with the block table's later requests
       waiting at the port and barriers not waiting for it. Such a request
       can still hold up the write path, which ``doc/interface.rst`` ("DRAM
       refusing writes") states.
     - ``make test-cache`` (wb_stall: update-engine, heap and checkpoint
       requests that need a slot answer ``CacheErrAxi`` within 200 cycles,
       also when parked on a no-way MSHR); ``make test-top``
       (cache_wr_refuse: every host request taken during the stall answered
       within 20,000 cycles with ``RspOk``, ``RspUnmapped`` or
       ``RspErrMem``, and every write after it committed)
   * - H6b
     - With DRAM refusing every write for good, a block-table access that
       missed on a cache set of eight dirty lines waited on its MSHR for as
       long as the refusals lasted, and the update engine and the host's
       writes waited behind it. Giving up the access instead would drop a
       count, and GC could then erase live LUs.
     - critical
     - the wait is bounded (``SlotWaitCycles``). Then, and on any dropped
       operation or failed entry write, the block table declares its counts
       lost (``STATUS.COUNTS_LOST`` and its interrupt) until a format or a
       recovery. Meanwhile the cache answers its requests with errors, it
       drops every operation but format's, GC takes and erases no victim,
       every checkpoint fails so no image carries the counts, the drive-full
       rule follows the host alone, and a grant that cannot read the pool's
       head grants it unread and gives up the rest of the pool. A flush-all
       that answers ahead of the waiting access answers with an error, so
       its checkpoint fails, and only recovery sends an invalidate-all.
     - ``make test-top`` (wb_stall_lost, seeds 1 and 2: every request taken
       after DRAM starts refusing answered within 299,552 cycles, the counts
       lost and the interrupt raised, writes answered ``RspErrFull`` once the
       pool is gone, no PB erased after the loss but image PBs and victims
       read before it, and the invariants after a power cycle and a
       recovery); ``make test-blocks`` (mem_err); ``make test-gc`` (lost);
       ``make test-regs`` (regs_cmd, regs_map)
   * - F3
     - A reset cut unit 6 of an open PB while units 7 to 9 of the same PB,
       issued behind it, completed. The replay walk ended at unit 6, so the
       packer was loaded below the sequence numbers of units 7 to 9 and
       handed them out again.
     - critical
     - the walk reads up to 31 units past the first erased unit it sees and
       replays the units that read OK there, so the sequence load and
       ``maxpgs`` cover them
     - ``make test-recover`` (cut_programs); ``make test-top``
       (recover_w2_wrap, whose last power cycle cuts 17 programs)
   * - F4
     - The packer issued unit 1 of a new PB while unit 0 was in flight. A
       reset cut unit 0 after unit 1 completed, so recovery read unit 0
       erased, sent ``BlkErased`` and never saw unit 1. The PB was granted
       again over a programmed unit, and unit 1's sequence number was reused.
     - critical
     - unit 1 of a PB waits until unit 0 has completed
     - ``make test-packer`` (every test checks that unit 1 of a PB is issued
       only after unit 0 completed)
   * - M1
     - Scrub copies X from unit V, its programs complete and its batch waits
       for the update port. GC relocates X out of V, sees no scrub copy
       pending and erases V. The host writes X into V at the same unit and
       slot, and its group commits before the scrub group, whose relocation
       then finds X at its source and maps it to the old data. Found by the
       ownership model once scrub commits per LU.
     - critical
     - ``scrub_pending_o`` stays high until the scrub batch has left on the
       update port, so GC erases only after the update engine has taken it
     - ``make model`` (ownership); ``make test-packer``
       (scrub_pending_port: pending stays high while the update port refuses
       a completed scrub batch)
   * - F5
     - Near a full 16 KiB heap, 335 host writes were answered ``RspOk`` and
       864 ``RspErrHeap``. Recovery sent the LUs of each unit as groups of
       their own, so an LB group that spanned two units was committed in two
       steps. The extra allocations and frees left the same 32 descriptors
       (7,680 bytes) at other offsets, with no free 256-byte block where
       there had been one, and the groups of three answered writes failed
       with ``RspErrHeap`` at the replay.
     - critical
     - replayed LUs go out in the LB groups of their batches, which the
       flash shows by stream, LB, rising LPNs and PUs full for the next LU,
       up to 64 LUs. An open host group takes the host stream's next unit
       ahead of GC and scrub units, so GC programs between its units do not
       split it. The cases where the groups or the heap can still differ
       (:doc:`recovery`, "Replay groups") remain a known limitation.
     - ``make test-recover`` (groups: runs across units, batch ends told by
       a PU that is not full, 64-LU groups, host groups across GC and scrub
       units, falling LPNs); ``make test-top`` (recover_err_write); the
       limitation is not covered
   * - F6
     - Near a full heap, a host batch stalled at the reserve while GC
       relocated LPN x from victim V, committed and erased V, and V went back
       to the host. At replay the stalled batch committed first and took the
       last block, the relocation was dropped for want of heap, and x stayed
       mapped to a unit of V that held other data.
     - critical
     - GC sets every emptied victim aside (``BlkAside``, state aside in the
       block table) and the checkpoint unit erases it in the release of the
       first checkpoint that ends after it was set aside and commits, so the
       image recovery loads never maps an LPN to an erased victim. GC asks for
       that checkpoint once 16 victims wait, its list of 32 is full, or the
       host waits with no victim left. The erase bar is gone, since the rule
       also covers DR5 and DR6 (:doc:`gc`, "Set-aside victims").
     - ``make test-top`` (recover_gc_heap: ``HEAP_EXHAUSTED`` 10 during
       recovery on seed 1, and every LPN of the LB reads its data from the
       victim that was not erased; anchor_aside_batch, known failing); ``make test-gc``
       (aside, aside_stall, hold, ckpt_random); ``make test-blocks`` (aside)
   * - F7
     - Near a full heap the power-loss contract excuses answered writes lost
       in the listed cases, and ``HEAP_EXHAUSTED`` counts those groups
       together with the groups of writes answered ``RspErrHeap`` that fail
       again, so neither software nor a testbench can tell a listed case
       from a fault of the update engine.
     - major
     - none yet: a count of the replayed groups that held a relocation or an
       LU of an answered write needs the register unit and a way to know
       which writes were answered, which recovery does not have. The count
       is stated as not telling the two apart in :doc:`interface`.
     - ``make test-top`` (recover_err_write checks every answered write on
       its seeds, so a loss there fails it)
   * - F6a
     - With the image wait, ``I`` 1 and a pool at the kept PB after a power
       loss, GC's victim took the lent image PB. Its relocations committed and
       GC asked for a checkpoint, which found no PB and failed, again and
       again, while only the victim's erase could return one. GC and the
       host waited for good.
     - critical
     - the pool keeps a spare beyond the ``I`` PBs of the next image and
       lends only the spare, while ``free = I + 1``. Format and the register
       unit refuse ``PB_COUNT`` below ``RESERVE + 5 + 2 * I``.
     - ``make test-blocks`` (lend, aside); ``make test-top`` (anchor_lend,
       anchor_aside_small, anchor_space_rule); ``make test-regs`` (regs_fit);
       ``make test-flash`` (format refuse)
   * - F6b
     - With the image wait, host programs move the snapshot, so nearly every
       victim cost a full checkpoint with the write path held. With ``I`` 275
       that is about 9.3 s of hold for 0.1 s of relocation, and random
       overwrites on a full drive fell from about 8 MiB/s to below 0.1 MiB/s.
     - major
     - one checkpoint releases every victim set aside before it. GC asks at
       16 victims, and on a host wait only once no victim fits. At the
       reserve a batch is still only about ``RESERVE - 1`` full victims,
       which :doc:`checkpoint` ("Wear") states.
     - ``make test-gc`` (aside: two requests for 40 victims); ``make
       test-top`` (anchor_aside_batch, known failing)
   * - F6c
     - With the image wait, each anchor PB was erased once per 2,048 victims,
       so the record log wore out after about 6.1 million victims, whatever
       the drive's size, and every later checkpoint failed with GC waiting.
     - critical
     - batches of 16 give one anchor erase per 32,768 victims, and periodic
       checkpoints release the list too. GC's share of the wear is in
       :doc:`checkpoint` ("Wear").
     - not covered at the top level (anchor_aside_batch, known failing)
   * - F6d
     - GC saw a checkpoint's end only while its gated clock ran, so an end
       during the fence was missed and GC asked for a second full checkpoint,
       as it did when a request met a checkpoint past its quiet point.
     - major
     - a checkpoint's end opens GC's gate in every state, and GC asks only
       while ``hold_i`` is low and once per end
     - ``make test-gc`` (aside, hold, ckpt_random: a request is never
       computed in hold nor repeated before an end)
   * - F6e
     - Software clears ``ENABLE`` while GC waits for the checkpoint of a
       barred victim, then writes ``CKPT_ON`` 0. The checkpoint unit drops the
       pending request without ``end_o``, and GC waits for good.
     - major
     - GC no longer waits for a checkpoint. When ``CKPT_ON`` falls, GC
       releases its list, erases it itself and forgets its request. Every
       request the checkpoint unit drops ends with ``end_o``, also one
       refused on arrival, without ``ckpt_fail``, because no checkpoint ran
       (:doc:`checkpoint`, "Dropped requests").
     - ``make test-gc`` (aside_off); ``make test-ckpt`` (drop: a request in
       a retry delay and one during a release; off and unknown: every
       refused source, one end each); ``make test-top`` (ckpt_off_gc_wait)
   * - F6f
     - The never-exhausted heap size was first stated as broken only by a
       give-up of the lists. With ``LB_COUNT`` 4 and 72 KiB, four 16-byte
       blocks in chunks 5 to 8 whose spills met a buddy-line read error leak
       for good with the lists kept, and LB 0's next 8 KiB group is answered
       exhausted.
     - major
     - :doc:`heap` states that each failed spill read leaks one block until
       the format and needs one more chunk, and that the documented size
       has three spare
     - ``make test-heap`` (per_lb_leak: one leak at ``LB_COUNT + 1`` chunks
       ends in an exhausted answer)
   * - F6g
     - Errors that only the cache sees (an uncorrectable line shared with a
       listed block, a lost dirty line) cut or corrupt a list unseen, and a
       give-up of the lists lasts until init, so every later image has no
       marker and every replayed group is answered exhausted.
     - major
     - :doc:`interface` gives the rule as holding while ``MEM_ERR``,
       ``ECC_UNCORR``, ``AXI_ERR`` and ``DIRTY_LOSS`` have stayed 0 since the
       format, kept by software across resets
     - not covered
   * - F6h
     - At ``8,192 * (LB_COUNT + 5)`` bytes the heap takes ``2 * (LB_COUNT +
       5)`` image units, so with checkpoints on ``I`` passes 1,024 above
       ``LB_COUNT`` 519,958 at the smallest ``PB_COUNT``, and the limit of
       8,388,603 first given held only with checkpoints off. Nothing checks
       the rule, and ``LB_COUNT`` can change within its 1,024 rounding at a
       recovery.
     - minor
     - the checkpoint limit is given, and that ``LB_COUNT`` and ``HEAP_SIZE``
       stay those of the format and nothing checks the rule
     - not covered
   * - F6i
     - The argument claimed every head cache empty at the answer and three
       frees in flight. A client free pushed while its own request waits
       stays in a head cache, and in the block no free is in flight then,
       because the update engine waits for its answer.
     - minor
     - the bound is ``LB_COUNT + 1`` chunks without errors, and the
       documented size keeps three spare
     - ``make test-heap`` (per_lb at ``LB_COUNT + 1`` chunks; the same test
       fails at ``LB_COUNT``)
   * - F6j
     - ``recover_gc_heap_sized`` passes with the bound several chunks off,
       since its descriptors use little of the heap.
     - minor
     - the bound is tested at the heap's own port (per_lb, per_lb_leak); the
       top-level test stays as the replay case at the documented size
     - ``make test-heap`` (per_lb, per_lb_leak)
   * - F6k
     - With set-aside victims erased by GC only between victims, and a request
       on every host wait, each victim at the reserve cost its own checkpoint
       and its PB reached the host two checkpoints later.
     - critical
     - the checkpoint unit erases released victims in the release right after
       the end, whatever GC does, and GC asks on a host wait only when no
       victim fits
     - ``make test-ckpt`` (aside); ``make test-gc`` (aside_stall)
   * - F6l
     - At the smallest configuration a released victim waited behind GC's
       next victim, whose relocations then met a program failure in the lent
       spare, and GC and the host waited for good.
     - critical
     - as F6k: released PBs no longer wait for GC
     - ``make test-top`` (anchor_aside_small)
   * - F6m
     - With the spare lent, one image program failure left the pool below
       ``I``. Every checkpoint failed for want of a PB and no set-aside
       victim ever came back.
     - critical
     - a failed checkpoint releases the set-aside victims that were below
       their floors when GC took them, which no record replays. Only in that
       state can a dropped group map an erased victim again, and
       ``CKPT_FAIL`` reports it.
     - ``make test-gc`` (aside_fail); ``make test-ckpt`` (aside); ``make
       test-top`` (anchor_aside_small)
   * - F6n
     - While checkpoints kept failing, ``gc_aside_i`` held ``full_o`` low, so
       new writes waited unanswered instead of ``RspErrFull``.
     - major
     - ``aside_o`` falls after eight failed checkpoints in a row until the
       next commit (F6r gives the rule that replaced the fall at the first
       failure)
     - ``make test-gc`` (aside_fail); ``make test-blocks`` (aside:
       ``full_o`` held low and rising once GC holds none)
   * - F6o
     - GC's list outlived a format or a recovery without a reset, so a later
       commit erased PBNs of the new table.
     - minor
     - format and recovery clear the list and GC's request; the write
       streams drop their PBs and the block table holds PB requests off
       while either runs, recovery reloads the heap's state, and both are
       refused until GC, scrub and the write path are at rest
     - ``make test-top`` (refill_recover_live: CMD.RECOVER without a reset
       with PBs 3 and 4 set aside, no PB erased with nothing in it and none
       aside after two commits, seeds 1 and 2, and the same through a reset
       with ``+with_reset``; refill_format_live: CMD.FORMAT without a reset
       while the streams hold PBs 6, 7 and 8 and PBs 3 and 4 are set aside);
       ``make test-heap`` (reload); ``make test-regs`` (regs_cmd: each busy
       engine refuses both commands)
   * - F6p
     - A refill whose buddy-line read failed was dropped and tried again. With
       a DRAM error that repeats on that line, the refill of a waiting
       request retried for good, and the update engine and the host's writes
       behind it waited with it.
     - major
     - after four refills in a row whose buddy-line read failed
       (``RefillErrLimit``) the heap gives its lists up as for other list
       errors, and the request is answered from a split, the bump region or
       exhausted
     - ``make test-heap`` (refill_err: three failures retried with the lists
       kept, a lasting one answered exhausted after four); ``make test-top``
       (heap_refill_err: every buddy line failing after a recovery, the
       writes answered)
   * - F6q
     - Two failed image programs in a row after GC asked for its checkpoint.
       With ``I`` 1 and four LBs on 24 PBs, GC had drained ``avail`` into
       set-aside PBs, the two attempts took the image PB and the spare, and
       every later attempt failed for want of a PB. GC held a victim whose
       relocations waited for a PB, so it was never starved and asked for no
       checkpoint, and with one LB on 10 PBs the full period lent the spare to
       the host.
     - critical
     - GC also asks when the pool has no PB for the streams (``pool_dry_o``:
       ``avail`` 0, no image release). While GC holds set-aside PBs the pool
       keeps a retry PB beyond the spare and lends nothing, so its checkpoint
       starts with ``I + 2`` PBs. Three failed image programs before a commit
       remain a listed case (:doc:`interface`, "Remaining cases").
     - ``make test-top`` (aside_image_fail, aside_image_fail4); ``make
       test-gc`` (aside_dry); ``make test-blocks`` (lend, aside)
   * - F6r
     - A failed checkpoint dropped ``aside_o``, so during the retry delay the
       drive was declared full and writes were answered ``RspErrFull``
       although the retry would return the set-aside PBs. Below the image, a
       GC busy with a victim that waited for a PB kept ``full_o`` low for
       good.
     - major
     - ``aside_o`` stays high through failures, up to eight in a row. The
       block table lets it hold the drive-full rule off while the pool holds
       what the next attempt needs or an image release runs, and the hold
       ends a full period. A busy GC in a dry pool with nothing to lend no
       longer keeps ``full_o`` low.
     - ``make test-top`` (ckpt_w1_program, ckpt_w1_flush, aside_image_fail);
       ``make test-blocks`` (aside); ``make test-gc`` (aside_fail)
   * - F6s
     - After a recovery, a victim entry of the image (state victim, curpgs 0,
       bucket 575) was listed on list 575, the list GC had taken it from,
       so the empty PB was collected only after fuller ones.
     - minor
     - the rebuild lists a victim entry on the list of its counts. A listed
       entry keeps its bucket, since a parked victim sits on 1,023.
     - ``make test-blocks`` (rebuild: victims with a bucket above that of
       their counts); ``make test-top`` (aside_rebuild_list)
   * - F6t
     - One heap write whose line fill failed made the heap give its free lists
       up until the next format, and so did one failed link read of a refill.
       From then on every checkpoint spill dropped the head caches, the bump
       region ran out and every group failed with ``RspErrHeap``, GC's
       relocations included. GC's victim never emptied, and after two host
       program failures the host waited for a PB for good with the pool at
       its kept PB (soak_recover seed 5).
     - critical
     - the heap's cache port keeps every write in a log until all requests
       in flight are answered, sends the whole log again after a failed
       write, up to four times, and lets no read pass a logged write of its
       line. A failed link read of a refill is retried like a failed
       buddy-line read. The lists are given up only for a lasting error
     - ``make test-heap`` (write_err: four failed fills retried with the
       lists exact in DRAM, a lasting one given up after five); ``make
       test-top`` (heap_write_err: a heap write refused after a recovery,
       then checkpoints, a power loss and no write refused; soak_recover
       seed 5)
   * - W6
     - The fixed checkpoint areas were erased at every second checkpoint,
       262,800 times a year at one a minute, and wore out within days. Then
       every checkpoint failed, GC waited for good on a barred victim and the
       host stopped at the reserve, and the two areas kept twice the image
       out of use.
     - critical
     - the image goes into PBs granted from the free pool and chained through
       their OOB, and is held until the next record commits, then erased
       back into the pool. The records go into a log of four anchor PBs, two
       copies each, 512 records per anchor. The pool keeps ``I`` PBs for the
       next image beyond the reserve, and format refuses ``PB_COUNT`` below
       ``RESERVE + 4 + 2 * I`` (now ``RESERVE + 5 + 2 * I``, F6a). Wear
       figures in :doc:`checkpoint`.
     - ``make test-ckpt`` (basic, anchors, copies, release, image_size,
       end_on_fail, format_recover); ``make test-blocks`` (image); ``make
       test-regs`` (regs_fit); ``make test-flash`` (format anchors, format
       refuse); ``make test-top`` (ckpt_basic, ckpt_reset_during,
       ckpt_w1_erase, ckpt_w1_program, ckpt_w1_size rewritten for the pool
       and the log)
   * - W6a
     - A reset during the erase of the next anchor, or a failed anchor erase,
       left an anchor reading uncorrectable that recovery took for a newer
       record whose copies had both gone bad, so recovery failed. After every
       recovery the log opened a fresh anchor, so a second power loss during
       bring-up had the same effect.
     - critical
     - the log erases an anchor only while no committed record names it: it
       prepares the next anchor once the active one is half full and names
       it in every record, recovery fails only on a suspect anchor that the
       newest record names, and after recovery the log goes on at the first
       erased unit of its anchor
     - ``make test-ckpt`` (anchors: preparing, moving on, a failed prepare);
       ``make test-recover`` (record_copies: suspect anchors named and not
       named)
   * - W6b
     - Image units went out up to 64 at a time in any order. A reset that cut
       unit 0 of an image PB after later units completed left a PB whose
       unit 0 read erased, which recovery returned to the pool with
       programmed units in it.
     - critical
     - unit 1 of an image PB waits until unit 0 has completed, as for data
       PBs
     - ``make test-ckpt`` (every test checks the order of the units of a PB)
   * - W6c
     - An anchor that failed its erase at format kept the earlier life's
       records, whose generations were far above the new ones, so recovery
       picked the earlier life's record for up to 1,024 checkpoints.
     - critical
     - format reads the anchor heads first and the generations go on 512
       above the largest it finds
     - ``make test-flash`` (format anchors); ``make test-ckpt``
       (format_recover)
   * - W6d
     - An idle drive still took a checkpoint every period, each erasing ``I``
       of the few PBs that circulate through the pool of a full drive, which
       wore those out in weeks.
     - major
     - a timer or GC checkpoint with no program and no floor change since the
       newest commit is skipped; the pool figure counts the PBs that
       circulate, and the period is bounded from it in :doc:`checkpoint`
     - ``make test-ckpt`` (skip)
   * - W6e
     - Under hot rewrites every victim can be barred, and each barred victim
       costs a checkpoint of ``I`` pool erases during which the host waits at
       the reserve, for the largest image about 33 s.
     - major
     - none in this change: GC waits on a barred victim, and taking another
       victim instead belongs to GC. The figures are stated in
       :doc:`checkpoint` as a known issue.
     - not covered
   * - W6f
     - Bad anchors raised no event, and a drive with one good anchor left
       failed every checkpoint. An attempt whose copy 1 found no anchor
       released an image that its copy 0 still named, so recovery of that
       record failed.
     - major
     - an anchor marked bad counts in ``BAD_BLOCKS`` with ``FLASH_ERR``, the
       one-good-anchor end is stated, and an attempt whose copy 0 completed
       keeps its image in place of the previous one
     - ``make test-ckpt`` (anchors, end_on_fail)
   * - W6g
     - A PB granted after a release whose unit 0 program failed, with the
       ``BlkBad`` lost at a reset, stayed an image PB in the rebuilt table
       for good.
     - minor
     - recovery sends ``BlkBad`` for a data PB with no readable unit whose
       unit 0 is not erased
     - ``make test-recover`` (unit0_unreadable)
   * - W6h
     - With ``PB_COUNT`` above ``2^30 - 4`` the anchors' PBNs wrapped onto
       data PBs, and the log erased PB 0.
     - major
     - the register unit and format refuse it with checkpoints on
     - ``make test-regs`` (regs_fit); ``make test-flash`` (format refuse)
   * - W6i
     - An image PB whose release erase failed was retired, and a reset before
       the next commit brought back the block table that still held it as an
       image PB. Recovery read it as erased, returned it to the pool, and a
       later checkpoint programmed the bad PB. A GC victim whose erase fails
       met the same.
     - major
     - a PB whose erase failed reads uncorrectable in every unit until it is
       erased again (:doc:`interface`), and recovery retires a PB with no
       readable unit whose unit 0 is not erased; the flash model of the
       testbench follows the rule
     - ``make test-top`` (soak_recover seed 1)
   * - S1
     - GC took the last free PB after filling its open PB, or a first
       replacement took it, and then a scrub program failed. The scrub retry
       waited for a PB while GC waited at its erase fence for that retry.
     - critical
     - the scrub stream takes no replacement. A failed scrub PU is dropped,
       and so is a PU that finds no PB, with the rest of its batch. Dropped
       LUs stay where they were and are left out of the groups.
     - ``make test-packer`` (reserve_scrub, reserve_fail); ``make test-top``
       (w4_scrub, gc_scrub_fail)
   * - S2
     - A victim whose survivors, packed again in LPN order, need more units
       than GC holds plus the pool made GC wait for a PB in mid-victim, and so
       did the full period's grant taking the last free PB before a victim.
     - critical
     - the fit check ``curpgs <= gc_units + 1024 * avail`` and GC's claim,
       which every grant but GC's own leaves in the pool, with one PB for a
       GC program failure when the pool has it
     - ``make test-blocks`` (fit, claim); not covered at the top level yet
   * - S3
     - A scrub program failure at the reserve left the pool below
       ``GC_THRESHOLD`` for good (the failed PB and the PBs the streams hold),
       and the scrub engine waited with its LB armed, busy and holding the
       scrub stream's PBs.
     - major
     - scrub gives up an LB it has checked or is checking as soon as GC is
       wanted, and finds it again when the cursor comes round
     - ``make test-scrub`` (gc_needed); ``make test-top`` (w4_scrub)
   * - S4
     - GC's erase fence waited for every scrub copy in flight. With a batch
       timeout of 0 a scrub LU handed after GC's close pulse sat in an open
       batch, and GC's own last relocations did too, so the erase never came.
     - major
     - GC waits only for scrub batches closed or closing, which hold every
       copy of the victim. GC closes its batch at the end of each scan, and an
       LU with ``lb_last`` closes the scrub batch.
     - ``make test-top`` (scrub_fence_open)
   * - S5
     - A GC victim given up after a failed lookup stayed a victim until
       format, so its PB was lost even once its LUs were dead.
     - major
     - a failed lookup skips its LU. The victim is erased at a ``curpgs`` of
       0, scanned once more after its relocations left the packer, and parked
       on list 1,023 with ``BlkClose`` when the failure lasts, from where its
       next count operation brings it back.
     - ``make test-gc`` (lookup_err, lookup_err_once); ``make test-blocks``
       (park); ``make test-top`` (gc_lookup_err)
   * - S6
     - A GC program failure in a victim that needs every free PB, two
       program failures before GC returns a PB (a host replacement between
       victims and then a GC failure), or a host failure in the full period's
       PB leave a stream waiting with nothing to free a PB.
     - critical
     - none: keeping a failure PB out of every victim's reach made the
       smallest configuration report itself full where GC could still free
       PBs (w4_gc and drive_full failed that way). Listed in
       ``doc/interface.rst`` ("Remaining cases").
     - not covered
   * - S7
     - The fit check counts one unit per live LU, so near the reserve it
       refuses compressed victims whose survivors would fit and reports the
       drive full with dead LUs in it.
     - major
     - none yet: a tighter bound needs the live bytes of each PB in the
       block table. A larger ``RESERVE`` or ``GC_THRESHOLD`` keeps GC ahead.
     - not covered
   * - S8
     - The fit check and GC's claim counted every free PB, also the PBs the
       pool keeps for the next checkpoint image. A victim could then be
       handed out whose claim only the image PBs covered, so GC waited in
       mid-victim, or the checkpoint's grant took a claimed PB. A victim
       refused while a commit's release lowered ``avail`` raised a false
       ``DRIVE_FULL``.
     - critical
     - the fit check, the claim and every stream rule count ``avail``, the
       pool less the kept image PBs, and only the checkpoint's grant draws on
       those. A refusal while the checkpoint releases its previous image
       does not count towards a full drive.
     - ``make test-blocks`` (fit_image)
   * - S9
     - ``I`` 1, ``RESERVE`` 2, 10 PBs. Program failures retire GC's PBs one
       by one inside a victim until ``FREE_PBS`` reads 1, the PB kept for the
       next image, and GC holds none. GC waits for a PB with 266 LUs of its
       victim still to relocate, the host waits at the reserve, and each
       checkpoint takes the kept PB while its release returns one. After a
       power loss the same pool (1 free, 1 kept, GC holding none) refuses
       every victim, and the host's full-period grant finds ``avail`` 0.
     - critical
     - one kept PB is lent to GC holding none, or to the host's full-period
       grant while GC holds no victim, and the fit counts it
       (``doc/blocks.rst``, "Image PBs")
     - ``make test-blocks`` (lend); ``make test-top`` (anchor_lend);
       anchor_soak and soak_recover at seed 5
       with ``+power_cycles=4``
   * - S10
     - The lend needed ``free = need``. A lent PB that was lost (a program
       failure in it, a failed erase of its victim, or a power loss before
       that erase) left ``free`` below ``need`` for good, so nothing was lent
       again and every checkpoint failed.
     - critical
     - the lend needs ``1 <= free <= need = I`` and no lend since a PB last
       joined the pool. With ``I`` 1 and the pool empty nothing is left to
       lend, which ``doc/interface.rst`` ("Remaining cases") states.
     - ``make test-blocks`` (lend, two kept PBs); the empty pool is not
       covered
   * - S11
     - Every checkpoint that started while a PB was lent failed for want of a
       PB and grew the retry delay towards 16.8 s, which the next checkpoint
       then waited out after the PB was back.
     - major
     - a failure for want of a PB keeps the first delay (``e`` 10)
     - ``make test-ckpt`` (its model of the delay); not covered by a test of
       its own
   * - S12
     - The host's full-period lend can leave the drive full for good while a
       listed PB holds dead LUs: with ``I`` 1 the pool is then empty, and no
       victim with live LUs fits.
     - major
     - none: without that grant the writes already taken would wait for
       good. The case is stated in ``doc/interface.rst`` ("Remaining cases")
     - not covered
   * - S13
     - The lend condition read as true with checkpoints off, and the time a
       host's lent PB stays out was not stated.
     - minor
     - nothing is lent with checkpoints off, and the host's PB stays out until
       it is filled, closed and collected (``doc/interface.rst``)
     - text only
   * - M1a
     - GC's erase fence on ``scrub_drain_o`` fell once the scrub batch's
       programs completed, before its group left on the update port, which
       reopened the case of M1.
     - critical
     - a scrub bank counts towards ``scrub_drain_o`` until it is no longer
       busy and no beat of it is in the output pipeline, like
       ``scrub_pending_o``
     - ``make test-packer`` (scrub_pending_port checks ``scrub_drain_o`` too)
