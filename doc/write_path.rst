Write path
==========

A host write travels through five units. The front end hands each LU to the
write packer once its compressed size is in. The packer sorts the batch by LPN,
packs it into PUs of its stream's open PB and issues the programs through the
flash command unit. When every program of the batch has completed, it passes
the batch to the update engine one LB group at a time. The update engine takes
the LB's exclusive lock, builds the new descriptor with space from the heap
allocator, swaps it into the directory, and reports the commit of each host tag
back to the front end. The block table counts valid LUs per PB and keeps the
free pool and the bucket lists that GC draws its victims from.

This page fixes the ports between those units. Each unit's own document says
what happens inside it.

Units and their clients
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Unit
     - Module, folder
     - Shared resources it uses
   * - write packer
     - ``thb_packer``, ``rtl/packer``
     - flash client ``FlashClientPacker``, block-table source
       ``BlkSrcPacker``, PB requests of the three streams
   * - update engine
     - ``thb_update``, ``rtl/update``
     - cache client ``ClientUpdate``, block-table source ``BlkSrcUpdate``,
       heap allocator, front-end exclusive and commit ports
   * - heap allocator
     - ``thb_heap``, ``rtl/heap``
     - cache client ``ClientHeap``
   * - block table
     - ``thb_blocks``, ``rtl/blocks``
     - cache client ``ClientBlock``
   * - flash command unit
     - ``thb_flash``, ``rtl/flash``
     - the top's flash command and completion ports
   * - format
     - ``thb_format``, ``rtl/ckpt``
     - cache client ``ClientCkpt``, flash client ``FlashClientCkpt``,
       block-table source ``BlkSrcFormat``, heap initialization
   * - timers
     - ``thb_timers``, ``rtl/regs``
     - always clocked; the timestamp

Every unit but the timers sits behind its own clock gate and reports its
enable on ``clk_en_o``. Every port below is a valid/ready channel with the
rules of :doc:`interface`, unless it is marked as having no ready.

Front end to packer
-------------------

``host_lu`` (``thb_host_lu_t``: tag, LPN, size) carries one host LU whose size
has arrived. ``flush`` is high while a host lookup waits behind a marker whose LU
the packer holds, and makes the packer close its host batch.

Packer to update engine
-----------------------

``upd_lu`` (``thb_upd_lu_t``) carries the LUs of a programmed batch in LPN
order, so the LUs of one LB are consecutive. ``last`` marks the last LU of an LB
group. A group never mixes streams. The packer sends a batch only when all of
its programs have completed, and sends the host stream's batches in the order
they closed. ``pua`` and ``slot`` are the LU's new location. For the GC and
scrub streams ``src_pua`` and ``src_slot`` name the location the LU must still
resolve to for the relocation to apply; for the host stream they are NULL and
0. ``scrub_dir`` is the directory entry a scrub group's CAS expects, and 0 on
the other streams.

Update engine to front end
--------------------------

The update engine asks for the exclusive lock with ``excl_req`` (LBN), is
granted by the one-cycle ``excl_gnt`` pulse, and releases it with
``excl_rel`` (LBN, no ready). It answers each host LU with ``commit``
(``thb_commit_t``: tag, status, slot, PUA). The status is ``RspOk`` with the
new location, or ``RspErrMem``, ``RspErrDesc`` or ``RspErrHeap`` when the
group failed and the old mapping was kept.

Heap allocator
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - Use
   * - ``alloc_req_valid_i``, ``alloc_req_ready_o``, ``alloc_class_i``
     - allocate one block of class ``alloc_class_i`` (16 B << class)
   * - ``alloc_rsp_valid_o``, ``alloc_rsp_o``
     - ``thb_heap_alloc_rsp_t``, no ready; one response per request, in order
   * - ``free_valid_i``, ``free_ready_o``, ``free_i``
     - ``thb_heap_free_t``: return a block (offset and class)
   * - ``pin_valid_i``, ``pin_offset_i``, ``unpin_i``
     - scrub pin: a block freed at the pinned offset is held back until unpinned
   * - ``init_i``
     - one-cycle pulse from format: the heap becomes empty

Offset 0 is never handed out, because a directory entry of 0 means that the LB
has no descriptor.

Block table
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - Use
   * - ``op_valid_i[s]``, ``op_ready_o[s]``, ``op_i[s]``
     - ``thb_blk_op_t`` from source s (``BlkSrcPacker``, ``BlkSrcUpdate``,
       ``BlkSrcGc``, ``BlkSrcFormat``)
   * - ``pb_req_valid_i[t]``, ``pb_req_ready_o[t]``
     - stream t (host, GC, scrub) asks for a free PB to open
   * - ``pb_gnt_valid_o[t]``, ``pb_gnt_o``
     - ``thb_pb_grant_t`` (PBN, block-open serial), no ready
   * - ``victim_req_valid_i``, ``victim_req_ready_o``
     - GC asks for the head of the lowest non-empty bucket list
   * - ``victim_rsp_valid_o``, ``victim_found_o``, ``victim_o``
     - ``thb_victim_t``, no ready; ``victim_found_o`` 0 when every list is empty
   * - ``free_count_o``, ``gc_needed_o``, ``host_stall_o``
     - free pool size, free pool below ``GC_THRESHOLD``, free pool at or below
       ``RESERVE``

A host PB request is granted only while the free pool is above ``RESERVE``;
until then it waits and ``host_stall_o`` is high. A GC request is granted from
any free PB.

The operations count LUs, not PUs: ``maxpgs`` is the number of LUs programmed
into a PB and ``curpgs`` the number of them still referenced. The packer sends
``BlkProgrammed`` when a program completes and ``BlkClose`` when its stream
leaves a PB. The update engine sends ``BlkCommitted`` on the new PB for every
LU of a group it has finished, applied or not, and ``BlkInvalidate`` on the
PB of every location that stopped being referenced: the old location of an
applied LU, and the new location of a relocation that did not apply or of a
group that failed. A PB joins the bucket lists once it is closed and its
pending count is zero.

Flash command unit
------------------

Four clients share the top's flash ports: ``FlashClientPacker``,
``FlashClientGc``, ``FlashClientScrub`` and ``FlashClientCkpt``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - Use
   * - ``cmd_valid_i[c]``, ``cmd_ready_o[c]``, ``cmd_i[c]``
     - ``thb_flash_cmd_t`` from client c; ``id[5:0]`` is the client's local
       tag, ``id[7:6]`` is ignored
   * - ``cpl_valid_o[c]``, ``cpl_ready_i[c]``, ``cpl_o``
     - ``thb_flash_cpl_t`` to client c, with its local tag in ``id[5:0]``

The unit sends a command with ``id = {client, local tag}`` and routes each
completion back by ``id[7:6]``. A client never has two commands outstanding
with one local tag. A completion whose ID is not outstanding is dropped and
counted.
