Common library
==============

The common library in ``rtl/common/`` holds the cells that every unit shares:
a FIFO, a skid buffer, a round-robin arbiter, the SECDED encoder and decoder,
two RAM wrappers, a clock gate, a test mux and a reset synchronizer. ``rtl/common.f`` lists
them (paths from the repository root). ``dv/models.f`` lists the simulation
models of the ASAP7 macros that the RAM wrappers instantiate, and every build
that contains a RAM wrapper needs it in simulation and lint.

All sequential cells run on ``clk_i`` with the active-low asynchronous reset
``rst_ni``. Control state is reset. Payload storage is not, and reads of it are
only defined once something has been written.

Handshake cells
---------------

Valid/ready follows the usual rule: a transfer happens on a rising edge where
both are high.

.. list-table::
   :header-rows: 1
   :widths: 18 32 50

   * - Cell
     - Parameters and ports
     - Behaviour
   * - ``thb_fifo``
     - ``T``, ``Depth``; ``push_valid_i``, ``push_ready_o``, ``push_i``,
       ``pop_valid_o``, ``pop_ready_i``, ``pop_o``, ``level_o``
     - Flop storage in a circular buffer, any ``Depth`` from 1. An entry pushed
       on an edge can be popped from the next cycle. ``pop_o`` is read from the
       storage at the read pointer. ``push_ready_o`` is high when the FIFO is not
       full or when ``pop_ready_i`` is high, so a full FIFO takes a push in a
       cycle that pops. ``level_o`` counts the entries.
   * - ``thb_skid``
     - ``T``; ``in_valid_i``, ``in_ready_o``, ``in_i``, ``out_valid_o``,
       ``out_ready_i``, ``out_o``
     - Two entries. ``in_ready_o`` and ``out_valid_o`` come from flops, so the
       cell cuts both the valid and the ready path at full throughput. An input
       reaches the output one cycle after it is taken.
   * - ``thb_rr_arb``
     - ``N`` (2 or more); ``req_i``, ``grant_o``, ``grant_idx_o``,
       ``advance_i``
     - Combinational one-hot grant to the first requester at or after the
       pointer. ``advance_i`` says the granted requester was served, and moves
       the pointer to the one after it. A requester that holds its request is
       served before any other is served twice, so it waits for at most
       ``N - 1`` services.

Note that ``push_ready_o`` of the FIFO depends combinationally on
``pop_ready_i`` when the FIFO is full. Where that path matters, a skid buffer
goes in front. No valid output depends on a valid input in the same cycle.

SECDED code
-----------

``thb_secded_enc`` computes 11 check bits over a 512-bit line, and
``thb_secded_dec`` corrects any single flipped bit among the 523 stored bits and
detects any two. Both are combinational. The user places the pipeline registers
around them (the decoder is some 15 gate levels deep).

The code is an extended Hamming code. The codeword positions 1 to 522 hold the
10 Hamming check bits at the powers of two (check bit j at position 2^j) and the
data bits in order at the other positions, so data bit 0 sits at position 3,
data bits 1 to 3 at positions 5 to 7, and so on:

.. list-table::
   :header-rows: 1
   :widths: 30 30

   * - Positions
     - Data bits
   * - 3
     - 0
   * - 5 to 7
     - 1 to 3
   * - 9 to 15
     - 4 to 10
   * - 17 to 31
     - 11 to 25
   * - 33 to 63
     - 26 to 56
   * - 65 to 127
     - 57 to 119
   * - 129 to 255
     - 120 to 246
   * - 257 to 511
     - 247 to 501
   * - 513 to 522
     - 502 to 511

Check bit j (j = 0 to 9) is the XOR of the data bits whose position has bit j
set. Check bit 9, for example, covers only data bits 502 to 511. Check bit 10 is
the XOR of all 512 data bits and check bits 0 to 9, which makes the parity of
the whole 523-bit word even.

The decoder recomputes the 10 Hamming bits, XORs them with the stored ones into
a syndrome, and recomputes the overall parity:

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Parity
     - Syndrome
     - Outcome
   * - even
     - 0
     - clean
   * - odd
     - 0 or a power of two
     - a check bit flipped: ``single_o``, data unchanged
   * - odd
     - a data position (up to 522)
     - that data bit flipped: ``single_o``, bit corrected
   * - odd
     - above 522
     - ``double_o`` (three or more flips)
   * - even
     - not 0
     - ``double_o``

``data_o`` is only meaningful when ``double_o`` is low.

RAM wrappers
------------

.. list-table::
   :header-rows: 1
   :widths: 18 32 50

   * - Cell
     - Ports
     - Timing
   * - ``thb_ram_sp``
     - ``clk_i``, ``en_i``, ``we_i``, ``addr_i``, ``wdata_i``, ``rdata_o``
     - ``rdata_o`` holds the addressed word from the cycle after ``en_i`` with
       ``we_i`` low, and keeps it until the next enabled cycle. After a write
       cycle ``rdata_o`` is undefined.
   * - ``thb_ram_1r1w``
     - ``clk_i``, ``re_i``, ``raddr_i``, ``rdata_o``, ``we_i``, ``waddr_i``,
       ``wdata_i``
     - ``rdata_o`` holds the addressed word from the cycle after ``re_i`` and
       keeps it until the next read. A read of the address written in the same
       cycle returns the old data.

Both take ``Depth`` (2 or more) and ``Width``, and ``addr_i`` has
``$clog2(Depth)`` bits. There is no reset, no write mask and no bypass.
Addresses at or above ``Depth`` are not allowed.

An array of up to 4,096 bits is built from flops. A larger one is tiled from
ASAP7 macros: ``thb_ram_sp`` uses the fakeram7 single-port macros and
``thb_ram_1r1w`` the fakeregfile macros (read and write clocks both on
``clk_i``, write mask tied high). Rows of macros split the depth by the upper
address bits, and only the addressed row has its enable high, except that
``thb_ram_1r1w`` with ``ReadAllRows`` set enables every row on a read and picks
the row at the output, to keep a late read address off the enables (the
cache's tags). Columns split the
width, and unused top bits of the last column are written with zero. We pick
the macro whose tiling takes the least area after each footprint is grown by
5 um on every side. The margin stands for the halo and the routing around a
macro, and it keeps a large array from being split into many small macros. A
tiling that leaves more than three quarters of its macro bits unused stops
elaboration with an error that names the shape. Such an array should be
reshaped.

.. list-table::
   :header-rows: 1
   :widths: 28 40 32

   * - Shape (depth x width)
     - Built from
     - Macros
   * - 64 x 32
     - flops
     -
   * - 256 x 512
     - fakeram7_256x256, 1 row x 2 columns
     - 2
   * - 512 x 216
     - fakeram7_256x256, 2 rows
     - 2
   * - 300 x 40
     - fakeram7_128x64, 3 rows
     - 3
   * - 4096 x 11
     - fakeram7_2048x39, 2 rows
     - 2
   * - 1024 x 32
     - fakeram7_256x32, 4 rows
     - 4
   * - 256 x 34
     - fakeram7_256x34
     - 1
   * - 64 x 256
     - fakeram7_64x256
     - 1
   * - 64 x 75
     - fakeram7_64x25, 3 columns
     - 3
   * - 64 x 84
     - fakeram7_64x28, 3 columns
     - 3
   * - 320 x 21
     - fakeram7_64x21, 5 rows
     - 5
   * - 8192 x 1
     - refused (2.5% of the bits used)
     -
   * - 32 x 64 (1R1W)
     - flops
     -
   * - 128 x 64 (1R1W)
     - fakeregfile_128x64
     - 1
   * - 512 x 200 (1R1W)
     - fakeregfile_128x64, 4 rows x 4 columns
     - 16
   * - 64 x 100 (1R1W)
     - fakeregfile_64x64, 2 columns
     - 2
   * - 32 x 138 (1R1W)
     - fakeregfile_32x46, 3 columns
     - 3

A testbench that injects errors reaches the stored words through hierarchical
names below the wrapper instance. Flop arrays are ``g_flops.mem_q[a]``. Macro
word ``a`` is ``g_macros.g_row[a / D].g_col[c].g_<shape>.u_macro.mem[a % D]``,
where ``D`` is the macro depth, ``<shape>`` is the macro size (for example
``256x256``) and column ``c`` holds data bits ``c * W`` up for macro width
``W``.

Macro models
------------

``dv/models/`` holds one behavioural model per macro, with the port names and
widths of its LEF. Read data is registered: it appears on the output one cycle
after the read and holds until the next read. Every model starts with random
contents and random read data in simulation, and a write cycle of a fakeram7
model leaves random read data, so that nothing can come to rely on an initial
value or on read data after a write. A fakeregfile model returns the old word
when the row read is written on the same edge. Under ``SYNTHESIS`` the models
keep only their storage and registered read.

Clock gate, test mux and reset synchronizer
-------------------------------------------

``thb_clock_gate`` (``clk_i``, ``en_i``, ``test_en_i``, ``clk_o``) passes the
clock while ``en_i`` or ``test_en_i`` is high. In simulation the enable goes
through a latch that is open while ``clk_i`` is low, so a change of ``en_i``
made after a rising edge takes effect on the next one. Under ``SYNTHESIS`` it
is the ASAP7 integrated clock gate ``ICGx1_ASAP7_75t_R`` (``CLK``, ``ENA``,
``SE``, ``GCLK``). The elaboration check treats the module as a black box.

``thb_test_mux`` (``func_i``, ``test_i``, ``test_en_i``, ``out_o``) gives
``test_i`` while ``test_en_i`` is high and ``func_i`` otherwise. It is meant for
reset and clock nets that scan mode must take from a pin. Under ``SYNTHESIS``
it is built by hand from ``INVx1_ASAP7_75t_R`` and ``AO22x1_ASAP7_75t_R``
(ASAP7 has no mux cell), so that synthesis keeps the select apart from the
logic around it.

``thb_reset_sync`` (``clk_i``, ``rst_ni``, ``test_en_i``, ``rst_no``) drives
``rst_no`` low as soon as ``rst_ni`` falls. With ``test_en_i`` low it releases
``rst_no`` on the second rising edge of ``clk_i`` after ``rst_ni`` rises. With
``test_en_i`` high a ``thb_test_mux`` behind the two flops passes ``rst_ni``
straight to ``rst_no``, so the tester holds and releases reset from the pin.
The two flops run in either mode, and since ``rst_ni`` clears them, they hold
the release once scan mode ends with ``rst_ni`` high for two edges. The top
has one, and every unit takes its ``rst_no`` as its own ``rst_ni``. Every
clock gate's ``test_en_i``, and the synchronizer's, comes from the top's
``test_en_i``.

Testbenches
-----------

Each bench in ``dv/common/`` checks itself, stops at a cycle limit, and ends
with ``PASS`` or a fatal error. Expected values come from models in the
bench.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Bench
     - What it checks
   * - ``thb_fifo_tb``
     - Depths 1, 2, 3, 4, 5 and 8 under random push and pop rates against a
       queue model: data order, ``level_o``, ``pop_valid_o``, ``push_ready_o``,
       push and pop together when full, and a reset in mid-traffic.
   * - ``thb_skid_tb``
     - Random traffic against a two-entry queue: data order, ready and valid
       against the occupancy, streaming at one transfer per cycle, and a reset
       in mid-traffic.
   * - ``thb_rr_arb_tb``
     - ``N`` = 2, 4 and 5 against a pointer model, grant and index exactly, and
       the fairness bound of ``N - 1`` services while a request waits.
   * - ``thb_secded_tb``
     - The check bits against a reference encoder written from this page; 406
       lines (all zeros, all ones and random) clean; every one of the 523 single
       flips on six lines and random ones on the rest; eight random double flips
       per line.
   * - ``thb_reset_sync_tb``
     - Random reset pulses against a model of the release edge, each checked
       one step after every change of ``clk_i``, ``rst_ni`` or ``test_en_i``.
       In functional mode, pulses of a few cycles and pulses between two
       edges, with assertions that ``rst_no`` stays low on the first edge after
       ``rst_ni`` rises and is high after the second. In scan mode,
       ``rst_no`` equals ``rst_ni`` at every edge and at every change of the
       pin, with the clock running and with it stopped. Scan mode ends with
       ``rst_ni`` high and the flops already released. The bench fails with
       fewer than 100 releases of each kind.
   * - ``thb_ram_tb``
     - Every shape of the mapping table that is built, against an array model:
       read data, its hold, and old data on a same-row read and write; the
       hierarchical names above are referenced, so a change of tiling fails to
       compile.
