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
     - four run-length decode lanes of four entries per cycle
     - ``make test-top`` (perf_rle: cm0 at width 3 with about 130 entries, 7.8
       cycles per lookup)
   * - DR11
     - At 5% load the lookup engine stayed enabled through each lookup's hit
       latency, and the packer while a batch waited.
     - major
     - enables only on cycles with work; timers in the always-clocked part
     - not met: ``make test-top`` (power_mix, listed as known failing) gives
       the update engine 15.7% and the cache 10.8% enabled at 5% of the
       saturated mixed rate, every other engine under 4%; the packer holds a
       waiting batch with its clock off (``make test-packer``, close_timeout)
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
       w4_scrub)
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
       PBs stop victim selection and count towards a full drive. A victim that
       needs more units than GC holds plus the pool still stops the streams,
       which is a known limitation.
     - ``make test-blocks`` (gainless); the limitation is not covered
   * - X8
     - At the minimum reserve the host could take the last free PB, and one
       scrub program failure then deadlocked GC, scrub and host.
     - critical
     - host and scrub grants need two free PBs, so the last one is left for a
       replacement or for GC with no PB. Two demands on it inside one victim
       still stop the streams, a known limitation.
     - ``make test-blocks`` (held: the last PB goes to a replacement, not to
       the host, and to GC only when it holds none); the limitation is not
       covered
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
