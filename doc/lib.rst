Library cells
=============

Every synchronizer, FIFO and memory in the design is an instance of one of
the wrappers in ``rtl/lib``. Keeping them in one place lets us swap the
memory implementation for synthesis without touching the units, and puts the
clock-domain crossings where reviewers can find them. The port lists are
fixed in the internal interface document. This page gives the behavior that
a user of the cells relies on.

Synchronizers
-------------

``mgn_sync2`` is two flops per bit, reset to zero. It is only safe for
single-bit levels or for buses where at most one bit changes per source
clock, such as gray-coded pointers.

``mgn_rst_sync`` asserts its output as soon as ``rst_n_in`` falls and
releases it on the second rising edge of ``clk`` after ``rst_n_in`` rises.
Every domain reset in ``mgn_top`` comes out of one of these.

FIFOs
-----

``mgn_fifo_sync`` holds 2^ADDR_W words in flops. The head word is on
``out_data`` while ``out_valid`` is high, so the first word falls through
without a read cycle. ``in_ready`` is low only when the FIFO is full and
``out_valid`` only when it is empty, and neither depends combinationally on
the other side of the FIFO. A word can be written into a full FIFO only in a
later cycle, even when a word is read in the same cycle. ``count`` is the
number of words held.

``mgn_fifo_async`` moves words between two unrelated clocks. The pointers
cross in gray code through ``mgn_sync2``. The read pointer takes two stages
into ``wr_clk`` and the write pointer four into ``rd_clk`` (the reason is
given below), so ``wr_ready`` and ``rd_valid`` are conservative by that
delay. With equal clocks a word written at a steady rate therefore sits in
the FIFO for five to six read cycles.

Each side has its own ``mgn_rst_sync``. The write side's is fed the AND of
``wr_rst_n`` and ``rd_rst_n``, so either reset clears the write side at
once and holds ``wr_ready`` low. The read side's is fed ``rd_rst_n`` alone,
so only the read reset acts on the read side asynchronously. A write-side
reset reaches the read side as a run flag (``wr_run_q``), which is cleared
with the write pointer, set on the first ``wr_clk`` edge after the
release, and crosses through a two-stage ``mgn_sync2``. While the flag is
low on the read side, ``rd_valid`` is low and the read pointer is cleared
on every ``rd_clk`` edge. The read side therefore changes state only on
``rd_clk`` edges, and stops within four ``rd_clk`` edges after the write
side enters reset. Words that were queued are lost, apart from those read
before it stops. Each side leaves reset two of its own clock edges after
its reset input is released, and the read side starts again two or three
``rd_clk`` edges after the flag rises.

The write pointer jumps to zero in a write-side reset, and the read side
may sample that jump half-changed. The jump has two more synchronizer
stages to pass than the flag, so the read side stops first, as long as the
flag arrives within a read period of the jump. The constraints bound the
flag's path to half a core period for that reason. The read pointer is
cleared to zero rather than to the write pointer, so the first word written
after the release is never discarded, whichever of the two reaches the read
side first.

The array's write address is a copy of the low write-pointer bits that
only the read reset clears asynchronously (through a third
``mgn_rst_sync`` on ``wr_clk``). A write-side reset that lands next to a
``wr_clk`` edge can tear the word written in that edge, but only in the
slot at that address, which the read side never sees as written. The copy
is cleared on ``wr_clk`` while the write side is held in reset. Were the
address taken from the pointer itself, which the reset clears at once, the
torn word could land in slot 0 while the read side still holds it unread.

A reset of the write side alone must keep the write side in reset (the
output of its ``mgn_rst_sync`` low) for at least six ``rd_clk`` periods.
The read pointer's clear then reaches the write side before the write
side samples the read pointer again. ``mgn_fe`` meets this with room to
spare (see Front end).

RAMs
----

``mgn_ram_1p`` and ``mgn_ram_2p`` have a read latency of two cycles. The
first cycle is the array (the macro's own output register when a macro is
used) and the second is a register in the wrapper, so a macro output never
feeds logic directly. ``rdata`` changes only two cycles after a read and
holds its value otherwise. The array contents are undefined after power-up.
The wrappers take the unit's reset (``rst_n``) for their control bits only:
the read-valid bit that loads the output register and, in the two-port macro
build, the held write and its forwarding select. The array, the output word
and the held address and data have no reset.

In the two-port RAM a read of the address written in the same cycle returns
the old word. A read in the next cycle returns the new word. The SG13G2
two-port macros do not resolve a collision between their ports, so the
macro build holds every write for one cycle and forwards the held word to a
read of the same address.

Macro mapping
~~~~~~~~~~~~~

The default build is a behavioral array, which synthesis turns into flops.
When ``MGN_SRAM_MACROS`` is defined, every array larger than 4,096 bits is
built from IHP SG13G2 SRAM macros. Smaller arrays stay flops in both builds.
The wrapper picks one macro size from the depth and width below and tiles it
by address (rows) and by data bits (columns). Unused columns of the last
macro are written with zeros.

.. list-table:: Single-port macro choice (``RM_IHPSG13_1P_`` sizes)
   :header-rows: 1

   * - Depth
     - Width up to 8
     - Width 9 to 16
     - Width 17 to 32
     - Width over 32
   * - 8,192 or more
     - ``4096x8_c3_bm_bist``
     - ``4096x16_c3_bm_bist``
     - ``8192x32_c4``
     - ``8192x32_c4``
   * - 4,096 to 8,191
     - ``4096x8_c3_bm_bist``
     - ``4096x16_c3_bm_bist``
     - ``4096x16_c3_bm_bist``
     - ``2048x64_c2_bm_bist``
   * - 2,048 to 4,095
     - ``1024x16_c2_bm_bist``
     - ``1024x16_c2_bm_bist``
     - ``1024x32_c2_bm_bist``
     - ``2048x64_c2_bm_bist``
   * - 1,024 to 2,047
     - ``1024x16_c2_bm_bist``
     - ``1024x16_c2_bm_bist``
     - ``1024x32_c2_bm_bist``
     - ``1024x64_c2_bm_bist``
   * - 512 to 1,023
     - ``512x16_c2_bm_bist``
     - ``512x16_c2_bm_bist``
     - ``512x32_c2_bm_bist``
     - ``512x32_c2_bm_bist``
   * - 256 to 511
     - ``256x16_c2_bm_bist``
     - ``256x16_c2_bm_bist``
     - ``256x32_c2_bm_bist``
     - ``256x32_c2_bm_bist``
   * - below 256
     - ``64x64_c2_bm_bist``
     - ``64x64_c2_bm_bist``
     - ``64x64_c2_bm_bist``
     - ``64x64_c2_bm_bist``

.. list-table:: Two-port macro choice (``RM_IHPSG13_2P_`` sizes)
   :header-rows: 1

   * - Depth
     - Width up to 8
     - Width 9 to 16
     - Width over 16
   * - 1,024 or more
     - ``1024x16_c2_bm_bist``
     - ``1024x16_c2_bm_bist``
     - ``1024x32_c2_bm_bist``
   * - 512 to 1,023
     - ``512x16_c2_bm_bist``
     - ``512x16_c2_bm_bist``
     - ``512x32_c2_bm_bist``
   * - 256 to 511
     - ``256x8_c2_bm_bist``
     - ``256x16_c2_bm_bist``
     - ``256x32_c2_bm_bist``
   * - below 256
     - ``64x32_c2``
     - ``64x32_c2``
     - ``64x32_c2``

The macros with bit masks get a mask of all ones, and their BIST ports are
tied off. ``A_DLY`` and ``B_DLY`` are tied high as the macro datasheets
require. The macro instances are in ``mgn_sram_1p_cell`` and
``mgn_sram_2p_cell``.

A depth and width that no branch of a cell matches must never build. The
last branch of each cell therefore instantiates a module that does not
exist (``mgn_sram_1p_no_macro_of_this_size`` or
``mgn_sram_2p_no_macro_of_this_size``), and every tool stops when it
elaborates that branch. An ``initial`` block with ``$error`` was used before,
but lint passed it. We checked the guard once with a small top, not kept in
the repository, that asks both cells for a 100 x 32 macro with
``MGN_SRAM_MACROS`` defined, and against a 256 x 32 single-port and a
512 x 32 two-port macro as the supported case.

.. list-table::
   :header-rows: 1

   * - Tool
     - 100 x 32, this guard
     - 100 x 32, ``$error`` guard
     - Supported sizes
   * - Verilator 5.052 lint
     - error, module not found, in both cells
     - no error
     - no error
   * - slang 11.0
     - error, unknown module, in both cells
     - no error
     - no error
   * - Synthesis, lint front end and full run
     - error, no such module, in both cells
     - error on the ``$error`` (full run)
     - no error
   * - Simulator
     - error, no such module, in both cells
     - error on the ``$error`` at run time
     - no error

Verilator ran with ``-Wall -Wno-fatal`` and without the project's waivers,
so its style warnings on the macro models and on the test top were left
aside and only errors were counted. The commands are listed in the notes of
the Tools document.

Verification
------------

The bench in ``dv/tests/lib`` runs both FIFOs and both RAMs from cocotb
(``make test-lib``). It runs twice on seeds 1 and 2 in the flop build and once
with ``MGN_SRAM_MACROS`` against simple stand-in models of the
``RM_IHPSG13_1P_256x32_c2_bm_bist`` and ``RM_IHPSG13_2P_512x32_c2_bm_bist``
macros. The two-port stand-in returns inverted data when its ports collide,
so the write forwarding is exercised.

``make test-lib-macro-sizes`` (part of ``make test-lib``) covers every
wrapper size of the shipped build that maps to macros. The script
``dv/tests/lib/macro_sizes.py`` elaborates ``rtl/mgn_top.f`` with
``MGN_SRAM_MACROS`` under Verilator and lists each ``mgn_ram_1p`` and
``mgn_ram_2p`` parameter set whose ``USE_MACRO`` is set. Each set then runs
``test_lib_macro`` in ``mgn_lib_macro_tb`` against the PDK's own macro models
(their ``FUNCTIONAL`` view, read from the PDK install where they lie): 3,000
cycles of random reads and writes, with same-cycle collisions on the
two-port sizes. A missing PDK model or an empty size list fails the target.
The macros that the other wrapper sizes can select are checked by lint
only.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``fifo_sync_random``
     - Order, ``count``, full and empty against a queue model under random
       valid and ready
   * - ``fifo_async_slow_writer``, ``fifo_async_fast_writer``
     - Unrelated clocks (10 ns and 6.13 ns, 4.87 ns and 11.03 ns), random
       valid and ready, six resets of one side alone mid-traffic, write-side
       ones at least six read periods long. Words read must be consecutive.
       After a reset they must have been written after it, except words
       read within three read periods of a write-side reset, which may
       still continue the words from before it.
   * - ``fifo_async_full_empty``
     - Exactly eight words enter with the reader stalled, and all of them
       come out before ``rd_valid`` falls
   * - ``fifo_async_reset_empties``
     - A write-side reset with words queued drops ``rd_valid`` within three
       read clocks, no queued word survives, and the first word written
       after the release comes out
   * - ``ram_1p_random``
     - Random reads and writes on a 300x40 (tiled) and a 64x40 (flop) RAM,
       data two cycles after a read and held otherwise
   * - ``ram_2p_random``
     - Same-cycle and next-cycle reads of a written address on a 600x20
       (tiled) and a 128x20 (flop) RAM
   * - ``macro_random``
     - One wrapper size of the shipped build on the PDK macro models, data
       two cycles after a read and held otherwise
   * - ``ram_powerup``
     - From unknown values (``make test-lib-powerup`` on the stand-ins, and
       every macro size on the PDK models), reset with no clock edge and the
       two-port write enable tied high. Macro write enables and the read
       valid must be known from the first edge, no macro write comes before
       the first requested one, and reads return the written words.

The checkers in ``dv/checkers/mgn_lib_chk.sv`` are bound to every FIFO
and RAM wrapper instance in every bench. They assert that neither FIFO
overflows or underflows, that the gray pointers change in one bit at a time,
that a word offered on the output holds until it is taken, and that the
producer holds its word until it is taken (with the one allowance given in
:doc:`verification`, Assertions). On ``mgn_fifo_async`` they also
check that ``rd_valid``, and ``rd_data`` while ``rd_valid`` is high,
change only on ``rd_clk`` edges while ``rd_rst_n`` is high, and
``wr_ready`` only on ``wr_clk`` edges while the write side is out of
reset. The read-side assertions are off while the run flag holds the read
side empty. On the RAM wrappers they assert
that the array write enable and the read valid are never unknown while
``rst_n`` is high. Verilator takes ``$isunknown`` as 0, so these two only
act in the event-driven simulator.
