Protocol models
===============

Two Murphi models check the rules that decide ownership, ordering and data in
the block before the update engine, GC, scrub and the cache are trusted in RTL.
``model/ownership.m`` is a model of the messages between the front end, the
lookup engine, the update engine, GC, scrub, the heap and flash for one LB.
``model/cache_pipeline.m`` is a cycle-by-cycle model of the descriptor cache
pipeline with its tags, MSHRs, park buffer and write-back slots. Both are run
by rumur, and ``make model`` (``model/run.sh``) builds and checks them. It is
not part of CI.

Each model is an explicit-state search of every interleaving at a small size,
chosen so that requests collide on every shared resource. Budgets on the
number of requests keep the search finite. Every scenario that a check relies
on is also a ``cover`` property, and a cover that is never hit fails the run,
so a check cannot pass by never being reached. Deadlock is checked as a state
with no way forward. A livelock (a cycle of states that never answers a
request) is not checked, because rumur's liveness pass took far longer than
five minutes at these sizes.

Running
-------

``model/run.sh`` translates each model with rumur, compiles the verifier with
``gcc -O2 -mcx16`` and runs it, keeping the C source, the binary and the log in
``build/model/``. It prints one PASS or FAIL line per model and exits non-zero
if any verifier reports an error or does not end with "No error found". A name
on the command line runs that model alone.

The results below were measured by ``model/run.sh`` on the project machine
(eight hardware threads, shared with other jobs, so times vary by a factor of
two).

.. list-table::
   :header-rows: 1
   :widths: 25 20 15 40

   * - Model
     - States
     - Time
     - Deadlock check
   * - ``ownership``
     - 3,430,247
     - 81 s
     - no enabled rule, except in the quiescent state
   * - ``cache_pipeline``
     - 20,557,936
     - 134 s
     - a clock that changes nothing with no DRAM event possible, except when
       every request has been answered

Ownership and commit
--------------------

The model holds one LB of two LPNs, three host tags, five PBs and three heap
blocks, with a GC threshold of two free PBs and a reserve of one. It starts in
a steady state: each LPN has its live copy in a PB of its own and the other
three PBs are free. A run may issue three host writes, one host lookup and one
scrub, and GC runs whenever the pool is below the threshold. A PB holds one
unit, and a unit one LU.

The parts follow the plan and the front end as built (:doc:`frontend`):

* The lock table keeps a FIFO of lookups and write markers. A host lookup is
  granted at the head of the FIFO when it is not marked blocked by an
  exclusive request, and it is marked blocked when it arrives while an
  exclusive is held or waiting, or when one is granted. The exclusive grant
  needs no active reader and nothing else, whatever markers are queued. GC and
  scrub lookups wait only for a held exclusive.
* A host lookup reads the directory at its grant, then the descriptor, then
  unlocks and answers. Its tag stays in use until the flash read and the
  release.
* A write places its marker at arrival. Sizes arrive in any order. A write
  whose LPN has an earlier uncommitted write is held until that one commits.
  A batch of up to two LUs closes at any time (this stands for the timeout and
  every other reason), programs its LUs in LPN order and stalls while the pool
  is at the reserve. One host batch is in flight at a time.
* The update engine takes one group at a time (host batch, GC relocation or
  scrub batch), waits for the exclusive lock, applies the group, writes the new
  copy into any free heap block, CASes the directory, frees the old copy and
  releases the lock.
* GC picks the closed PB with the fewest valid units among those with no unit
  waiting for a commit, looks its unit up, relocates it if it still resolves to
  the victim, and commits the relocation only if the LU still resolves there.
  When the update engine reports the relocations resolved, GC takes its fence
  snapshot, waits for it and erases the victim.
* Scrub takes a destination PB for each LU of the LB before it starts, looks
  the LUs up one at a time, hands them to its stream in LPN order and commits
  the programmed ones as one group. Each LU of the group is a conditional
  relocation from the source its lookup found, as GC's is. GC's fence drops
  the scrub LUs from the victim that have not been handed yet, and the erase
  waits until the scrub stream has nothing pending, that is until every LU
  handed has been taken by the update engine.

Flash is modelled per unit with the LPN and version it holds. A copy (GC or
scrub) reads its source when the program command runs, so an erase in between
is seen. The versions are ghost state: every write gets the next version of
its LPN, and the model remembers the latest committed one.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Check
   * - exclusive ownership
     - no reader is active while the exclusive is held
   * - no lost update
     - the directory maps every LPN to a unit that holds its latest committed
       version, and a relocation or scrub commit carries exactly that version
   * - read after write
     - the flash read of a lookup finds the LPN, with a version at least that
       of every write issued before the lookup
   * - descriptor reuse
     - a heap block is never freed or reallocated while a lookup holds it
   * - erase safety
     - at the erase no mapping, no outstanding lookup tag, no lookup in
       progress and no scrub copy points into the victim, and a free PB holds
       nothing in use
   * - one LPN per batch
     - a host batch never holds two writes of one LPN
   * - scrub state
     - no scrub copy exists while the scrub is idle
   * - deadlock
     - every state other than the quiescent one has an enabled rule

The covers include the cases of DR3 (a rewrite of LPN X held while a write of
the other LPN is batched, and a later write batched while an earlier size is
outstanding), a lookup queued behind a marker, the host stalled at the reserve
while GC runs, a relocation that commits and one that loses to a host
overwrite, an erase fence waiting for a lookup tag, a scrub relocation that
commits, one that loses to a host overwrite or GC, and a fence that drops a
scrub LU.

Rules added to the plan
~~~~~~~~~~~~~~~~~~~~~~~

The model checks the plan with three rules added. Without any one of them it
fails, and the counterexamples below are the shortest ones the search found.
Each is a planned directed test in :doc:`verification`.

**Erase fence.** The fence waits only for lookup tags that had been granted
their lock when the relocations were resolved (granted, unlocked, response
pending or waiting for release). A lookup granted later reads the new mapping.
With the fence as first written (every lookup tag in use), the run deadlocks:

#. Tag 1 writes X, tag 2 looks X up and queues behind tag 1's marker, and
   tag 0 writes Y. The batch of X and Y closes and X is programmed.
#. A scrub copies X into another PB and aborts when the copy of Y would need
   the reserve. Its PB is left holding a stale unit.
#. GC picks that PB (no survivor) and resolves at once.
#. The fence snapshot includes tag 2, which waits for tag 1's commit. The
   commit waits for the program of Y, which waits for a PB above the reserve,
   and only this erase can free one.

**Scrub copies from a victim.** At the fence snapshot the scrub LUs from the
victim that have not been handed to the stream are dropped, and the erase
waits until the stream has nothing pending. Without the rule a copy reads the
victim after its erase (GC relocates X out of V, erases V, and the scrub copy
of X, looked up at V before the relocation, then runs).

**Scrub pending until the update engine takes the group.** The design first
let the scrub stream's pending fall once its programs had completed, before
its group reached the update engine. Scrub commits each LU as a conditional
relocation, which compares only the unit the LPN maps to. With that rule the
search found a stale commit:

#. A scrub takes its destinations, looks up X at V (a PB GC had just filled)
   and Y, and programs both copies. They wait for the update engine.
#. GC picks V, relocates X into another PB and commits. The scrub has nothing
   pending, so GC erases V.
#. A host write of X is programmed into V and commits, and the host batch gets
   the update engine ahead of the scrub group.
#. The scrub group commits. X maps to V again, the source of its copy, so the
   relocation goes through and maps X to its old data.

In a drive the same needs the host to write the LPN into the very unit and
slot it had in the erased PB, while the scrub group waits for the update
port, so it is rare, but nothing excludes it. The fix keeps the scrub stream's
``scrub_pending_o`` high until its batch has left on the update port
(:doc:`packer`). The update engine commits groups in the order it takes them,
so the scrub group is decided before any group that can map an LU into the
erased PB again. The packer test ``scrub_pending_port`` covers it.

**Reserve for GC only.** The free-pool reserve belongs to GC. A scrub starts an
LB only when the pool holds a destination for every LU above the reserve and
GC is not needed, and then never waits for a PB inside the LB. With the start
allowed into the reserve, the run deadlocks:

#. A host write of X commits into a free PB, which leaves two.
#. The scrub takes both for X and Y. GC picks the PB of Y, where Y is still
   live, and queues a relocation.
#. The scrub commits both LUs, and the next host batch closes.
#. GC's relocation and the host batch both wait for a PB, which only GC's
   erase could free.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

* A second LB, several LUs per PU, packing, runs and the descriptor coding.
  Every LU takes a whole PB.
* Checkpoints, recovery and replay, and with them DR5 and DR6 (a PB written
  since the last checkpoint is not erased before the next one).
* Errors (program, erase and read failures, bad descriptors, a full heap) and
  reset.
* The batch timeout, a full batch and a waiting request as separate close
  reasons. A batch may close at any time.
* Time inside the update engine. After the exclusive grant the whole commit is
  one step, which is safe because nothing else can touch the LB then, and the
  scrub reads the entry outside the lock only once.
* GC's own batching. Each relocation is a program and a group of its own. A
  scrub batch is all the LUs programmed when the update engine takes it, so
  the model does not close a scrub batch early.

Decisions
~~~~~~~~~

* Scrub commits per LU as a conditional relocation, as the design does, and
  not by one CAS against the directory entry it read first. A scrub of a whole
  LB spans many groups, and the first commit would defeat the next group's
  compare. The heap therefore needs no pin.
* A scrub takes a PB per LU before its first lookup. At five PBs a scrub can
  complete.
* Lookup release and response are one step, as the front end requires the
  unlock before or with the response.
* GC takes its fence snapshot in its own step after the update engine reports
  the relocations resolved, not atomically with the commit.
* With two units per PB and four PBs the model deadlocked because the
  half-filled open blocks of the three streams, plus the PB holding the stalled
  batch's own uncommitted unit, left GC no victim. A drive has far more PBs
  than streams, so this is an artefact of the size, and the model uses
  one-unit PBs instead.

Cache pipeline
--------------

The model holds one set of two ways, three lines that map to it, two MSHRs,
two park entries, three write-back slots and two clients. DRAM answers fills
and takes write-backs after any delay, at most one fill and one write response
per cycle. Each line is two words: word 0 is the CAS word and a masked write
replaces word 1. The cache starts warm, with lines 0 and 1 dirty in ways 0 and
1, holding values that no write uses (DRAM still holds 0), and line 2 only in
DRAM. The clients may raise three requests between them, of any operation
(read, masked write, full-line write, CAS that matches or not, flush-all) on
any line.

One rule is one clock edge. It takes the registered fill and write response,
makes the S0 and S2 decisions on the state at the start of the cycle, reads
the bank in S3, runs S5 and moves the stage registers. There is no bypass
between S3 and S5, and the stalls are exactly those of :doc:`cache`: an S2 read
of a line that the S3 operation will change, an S2 read of a bank that the S4
operation will write, an overwrite or eviction of a line still being read in
place in S3 or S4, and a miss or retry that meets a write-back slot whose data
is not in yet. Acceptance, retries and flush steps follow the cache's counts:
every client request in S1 and S2, plus the new one, has an MSHR and a park
entry, and every client request, retry and flush step there has a write-back
slot.

The third slot is needed to reach a no-way MSHR whose line is still in the
buffer. With two slots, every way pending or held and a line in a slot leave no
slot free, so no further miss is accepted.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Check
   * - read returns the last write
     - every read and CAS returns the line with every write accepted before
       it applied and none after (a ghost memory applies each request when it
       is accepted)
   * - order
     - no response overtakes an earlier accepted request to the same line,
       from any client, and every request gets exactly one response
   * - CAS atomicity
     - ``cas_ok`` and the returned line match the ghost memory
   * - no lost write-back
     - when the cache is idle, each line's latest data is in its valid way,
       in its write-back slot or in DRAM, and at a flush-all answer DRAM holds
       the latest data of every line
   * - one copy of a line
     - no two valid ways hold one line
   * - single-port banks
     - no bank is read and written in one cycle
   * - deadlock
     - outside the idle state, some clock or DRAM event changes the state

Covers: a miss merged into an MSHR with two requests parked, a hit answered
under a miss to another line, a miss and a retry served from a write-back slot,
an MSHR with no way, a full-line write parked on one, each of the four S2
stalls, a flush-all with a dirty line and with a held one, and a CAS that
writes.

Each of these faults, planted in a copy of the model, makes the run fail within
a few seconds:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Fault
     - Shortest failure
   * - no S2 wait for a change of its line in S3
     - a write of a line, then a read or CAS of it accepted in the next cycle,
       which reads the bank before the write (wrong data)
   * - no S2 wait for a bank written by S4
     - a bank read and write in one cycle
   * - slot data read in S3 instead of S2
     - the slot is released before the read (point 1 below)
   * - retry fills from DRAM while its line is in a slot
     - a lost write-back
   * - MSHR freed at its first replay
     - a later replay of the freed MSHR
   * - no retry of no-way MSHRs
     - deadlock
   * - no merge into an existing MSHR
     - two valid ways holding one line

Decisions the cache follows
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model depends on these points, and :doc:`cache` states each of them:

#. A miss served from a write-back slot takes the slot's data in S2. Reading
   it in S3 fails, because the write response can release the slot in the cycle
   between. From the warm start, a masked write of line 0 hits, a read of line
   2 evicts the dirty line 1 into a slot, a CAS of line 1 meets that slot in S2
   and is installed into way 0, and the write response frees the slot while the
   install is in S3. The cache testbench's ``wb_release`` test accepts a
   request in every cycle around that write response.
#. No fill is sent for a line in the write-back buffer, because DRAM may serve
   the read before the write. A no-way MSHR whose line is in a slot when it is
   retried is installed from the slot, like a miss.
#. A full-line write that misses and finds no victim (every way pending or
   held) takes an MSHR in the no-way state and parks. Its retry fetches the
   line.
#. A miss that takes a dirty victim still passes S3 to S5 to carry the victim
   into its slot, although its request is parked.
#. A fill install sets valid and turns its MSHR to replay in S2, and writes the
   bank in S5. Several replays of one MSHR may be in flight, and the MSHR is
   freed and its way's pending mark cleared when the last one passes S2.
#. A flush step is issued only when none is in flight and a slot is free, and
   takes a way that is dirty and not held. Its S2 clears the dirty bit. The
   flush answers once no valid line is dirty, no step is in flight and every
   slot is released.
#. The arbiter keeps its client while that client's request waits and moves
   to the other client after each grant.

The ``no_way`` test covers points 2, 3 and 6 (a flush that waits for held
ways), and ``back_to_back`` the first stall.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

* SECDED errors, AXI error responses, invalidate-all and reset.
* The AXI master's channel registers and ``fill_wake``. A fill request goes
  straight to DRAM.
* More than one set, the bank mapping beyond one bank per way, byte masks
  (a masked write covers word 1), the S1 tag read and its forward (S2 reads
  the tag state directly) and clock gating.
* The grant register's one-cycle delay. When the granted client has no
  request, the model accepts the other client's request at once.
* Six clients, 32 MSHRs, 32 park entries and eight slots. With two or three of
  each, the acceptance rule reserves resources far more often than in the
  cache.
