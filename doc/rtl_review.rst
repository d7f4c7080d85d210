RTL review
==========

This review read every Verilog file under ``rtl/`` as of commit ``1c1fb5e``,
which includes the change that resets the write-pending, bypass and read-valid
bits of the RAM wrappers. It looked for two things: registers that have no
reset, and the design rules of the project. Nothing under ``rtl/`` was changed.
Where a change looks needed it is listed here for the designers.

Registers without reset are found by a script, ``dv/review/unreset_regs.py``.
It lists every register written in an ``always @(posedge ...)`` block whose
sensitivity list has no reset edge, also in generate branches that the
default build does not elaborate. It finds 148 such blocks with 797
registers. We read each block and then followed every reader of each
register until we reached either a reset valid or state, a data path, or a
port. The result is kept in ``dv/review/unreset_classes.txt``.
``dv/review/unreset_table.py`` checks that this file covers every register
the scan finds, exactly once, and writes the full table in
``doc/review/unreset.rst``. We cross-checked the scan with Yosys (read,
``hierarchy``, ``proc``) on ``rtl/mgn_top.f``. In the default build every
flop without a reset comes from one of the 148 blocks, apart from loop
indices and function locals that Yosys keeps as constant flops. Every
register written in a block with a reset also gets a value in the reset
branch. ``make lint`` (Verilator and slang) and ``make elab`` (the synthesis
front end with latches refused) both pass on this commit.

Registers without reset
-----------------------

We sorted the registers into four classes. A register counts as control
state when it can decide a write, a handshake, a state change, an interrupt
or a port value by itself. For every register we asked what it does when
reset is released without any clock edge during reset, so that it still
holds its power-up value.

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - Class
     - Registers
     - Meaning
   * - data
     - 459
     - Data path values, RAM and FIFO contents, multiplier operands and
       store addresses that only travel with data.
   * - tag
     - 300
     - Side-band flags, indices and addresses (sof, eof, first, last,
       clip, write index) that are read only together with a reset valid
       bit or a reset state. The table names that valid and the expression
       that uses it.
   * - setting
     - 28
     - Job fields copied from the descriptor at job start and never changed
       during the job. Every reader is gated by a reset busy state that
       leaves idle on the same clock edge that loads them.
   * - finding
     - 10
     - Control state without reset. These break the house rule, although
       none of them has an effect after power-up.

Findings
~~~~~~~~

All ten are in the carrier wipe. They count blocks or code steps within a
job and are started by ``ctl_job_start`` instead of the reset. The reset
state of the wipe's own sequencers keeps them from being read before that,
so no write, handshake, interrupt or port value can come from their power-up
value. They still rely on that ordering, and the rule asks for a reset.

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Registers
     - File
     - Effect after power-up
   * - ``blk_pass_q``, ``blk_plane_q``, ``blk_sub_q``
     - ``wipe/mgn_wipe_setup.v`` 364
     - None seen. They decide ``block_last`` and so the step from
       ``SU_HOLD`` to ``SU_DONE``, and the pass, plane and sub-offset of
       every block. ``su_state_q`` (reset) leaves ``SU_IDLE`` only on
       ``ctl_job_start``, the edge that also clears them, and the fill side
       takes a block only while ``prm_valid``.
   * - ``seg_code_q``, ``seg_j_q``, ``seg_q_q``, ``seg_rho_q``,
       ``seg_bin_q``
     - ``wipe/mgn_wipe_setup.v`` 405
     - None seen. They set the segmented block order and so
       ``prm_code``, ``prm_code_load``, ``prm_code_restore`` and
       ``prm_code_mark``. Each of those is ANDed with ``job_segment_q``,
       which is reset to zero, and is taken only with ``prm_valid``.
   * - ``pending_steps_q``, ``book_steps_q``
     - ``wipe/mgn_wipe_fill.v`` 430
     - None seen. They load ``steps_left_q``, which drives
       ``wipe_gen_step`` into the code generator. The first code block of
       every job loads the generator instead, and a restore that reads
       ``book_steps_q`` comes after the marked block of pass 0 of the same
       job.

The fix is an asynchronous reset on these ten registers. Zero will do,
because each of them is still loaded before its first use in a job.
``job_segment_q`` and ``job_code_planes_q`` beside them are already reset
for the same reason. The reset was added after the review (see Changes
after the review).

The settings are the descriptor copies in ``mgn_wipe_setup.v`` (lines 221
and 266) and ``blk_point_rate_q`` in ``mgn_wipe_fill.v``. We did not count
them as findings because they never change during a job. A stricter reading
of the rule would put the ones that steer the block order (``job_passes_q``,
``job_planes_q``, ``job_nsub_q``, ``job_nrot_q``, ``job_rows_q``,
``job_segments_q``) with the findings. The other units reset their job
fields.

Five units (``mgn_ctl``, ``mgn_trk``, ``mgn_lpa``, ``mgn_snap``,
``mgn_cgen``) and ``mgn_top`` have no block without reset.

RAM wrappers
~~~~~~~~~~~~

In both wrappers ``ram_read_s1`` is now reset, and in the macro build of
``mgn_ram_2p`` so are ``write_pend_q`` and ``bypass_s1``. Every register of
the wrappers that is still without reset is data or waits for one of these
bits:

* ``row_sel_s1`` (single port, macro build) and ``rd_row_s1`` (two port)
  are loaded with the read and used only through ``ram_rdata_s2``, which
  takes a word only under ``ram_read_s1``.
* ``write_addr_q`` and ``write_data_q`` reach the macro only with
  ``write_pend_q``, and the bypass compare needs ``write_pend_q`` too.
* ``ram_word_q``, ``ram_rdata_s2``, ``bypass_data_s1`` and the arrays are
  data. ``rdata`` is therefore undefined until the first read. The callers
  we followed for the table take it beside a read valid of their own, and
  the FFT delay lines inside the stage's frame control.

All 18 wrapper instances connect ``rst_n`` to their unit's reset. The
forwarding of the two-port macro build matches the flop build: a read in the
cycle of a write returns the old word, and a read in the next cycle gets the
held word through the bypass. In the macro build the FFT's 256-word delay lines
tie ``wr_en`` high, so ``write_pend_q`` is now low in the first cycle after
reset and high after it, where it used to be undefined at power-up.
``doc/lib.rst`` and ``doc/layout.rst`` were brought in line with this after
the review.

Design rules
------------

``dv/review/rule_scan.py`` lists the candidates for the rules that a text
search can find: divides, long modules, instances, lines with several ports,
statements or declarations, initial blocks and literal widths. We judged
each candidate by hand. Latches were left to the elaboration tools.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Rule
     - Result
     - Where
   * - No divide or modulo on signals
     - met
     - Only parameters, genvars and unrolled loop indices are divided
       (``mgn_fft_bf.v`` 34, ``mgn_fft_core.v`` 62, 118, 138, 139,
       ``mgn_fft_delay.v`` 32, ``mgn_gpc_dft.v`` 168, ``mgn_icm_tone.v``
       180, 197, ``mgn_ram_1p.v`` 71, 72, ``mgn_ram_2p.v`` 67, 68,
       ``mgn_icm_defs.vh`` 7).
   * - No loop that searches a RAM
     - met
     - The loops that search scan small flop tables: the peak list (8
       entries), the candidate table (48), the tone table, the channel
       tables of tracking and loop assist (24) and the hand-off reports (4).
       No loop reads a wrapper or an array behind one.
   * - Modules split past about 600 lines of logic
     - not met, met after the review
     - ``fe/mgn_fe_stream.v`` had 651 non-blank, non-comment lines.
       ``mgn_top.v`` has 970, but it is structure only (one ``assign``, no
       ``always``). The two twiddle ROMs have 2,058 each, all of it a
       generated case table.
   * - Ports connected by name
     - met
     - All 186 instances, parameters included.
   * - One port or statement per line
     - met, with a note
     - No line holds two ports or two statements (the scan's one hit is a
       ``for`` header wrapped over lines in ``mgn_trk.v`` 358). Sixteen
       lines declare several signals at once: ``mgn_det_accum.v`` 367 to
       376, 537 and 538, ``mgn_det_scan.v`` 120, ``mgn_det_seg.v`` 362 and
       ``mgn_det_term.v`` 39 and 40.
   * - No initial block in shipped RTL
     - not met, met after the review
     - ``lib/mgn_sram_1p_cell.v`` 252 and ``lib/mgn_sram_2p_cell.v`` 300.
   * - No latch
     - met
     - Yosys inferred no latch from the 800 combinational signals of the
       default build, and ``make elab`` refuses latches and passes. The
       macro branches of ``rtl/lib`` have no combinational block.
   * - Synchronizers and clock gates only in ``rtl/lib``
     - met
     - No clock gate and no derived clock. Every synchronizer is an
       instance of ``mgn_rst_sync`` or ``mgn_sync2`` (in ``mgn_top``,
       ``mgn_fe_capture`` and ``mgn_fifo_async``). Apart from the resets,
       the only crossing between ``clk_fe`` and ``clk_core`` is
       ``mgn_fifo_async``.
   * - Named widths where one exists
     - not met
     - About 370 declarations, see below.

The front-end stream should be split. Its decode, DC removal and mixer
(up to stage 4, about 300 lines) and its decimators with the rate select
(stages 5 to 10, about 350 lines) are natural halves.

The two initial blocks hold a ``$error`` in the ``g_unsupported`` branch of
the macro cells, which is taken when no macro has the asked depth and width.
With ``MGN_SRAM_MACROS`` defined, slang elaborates only supported sizes
(8192x32, 2048x64, 1024x64, 1024x32, 1024x16, 512x32, 256x32, 64x64 and
64x32), so the branch is never built today. A synthesis tool may ignore
an initial block, though, and then a future RAM of an unsupported size would
pass synthesis with a cell that reads zero. A guard that every tool refuses,
such as an instance of a module that does not exist, would stop that build
instead.

The literal widths were found by matching signal names to the named widths
of ``mgn_defs.vh`` (tick, pass, plane, bin, point, exp, seg, register bus,
descriptor and APB address). The match found 373 declarations whose literal
width equals the named one. A few are false matches (``cfg_seg_exp`` is an
exponent of 8 bits, not a segment count), so the count is approximate.

265 of them are ports. They cannot use the names as the code stands,
because a module includes ``mgn_defs.vh``, if at all, inside its body after
the port list. A header of width macros, or width parameters on the
modules, would let them. The other 108 are internal signals, mostly in
``mgn_fft_sched.v`` (15), ``mgn_det.v`` (12), ``mgn_det_grid.v`` (12),
``mgn_det_tap.v`` (7), ``mgn_fft.v`` (7), ``mgn_det_offset.v`` (6),
``mgn_wipe.v`` (6) and ``mgn_wipe_fill.v`` (6). Most of their modules
already include ``mgn_defs.vh``. Nine do not (``mgn_det_accum``,
``mgn_det_grid``, ``mgn_det_offset``, ``mgn_det_scan``, ``mgn_det_seg``,
``mgn_icm_regs``, ``mgn_pk_report``, ``mgn_wipe_fill`` and
``mgn_wipe_regs``). As an example, ``mgn_fe_stream.v`` declares its pipeline
ticks with ``MGN_TICK_W`` but its ``out_tick`` port as ``[47:0]``.

Changes after the review
------------------------

The three open points were changed after the release layouts, each in a
commit of its own. The full table at the end of this document shows the
registers without reset as they are now.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Point
     - Change
     - Checked by
   * - Ten wipe registers without reset
     - ``blk_pass_q``, ``blk_plane_q``, ``blk_sub_q`` and the five
       ``seg_`` order registers of ``mgn_wipe_setup`` take the unit's
       asynchronous reset, together with the other registers of their two
       blocks (``blk_pass_period_q``, ``blk_plane_period_q``,
       ``blk_freq32_q``, ``seg_rot_q``). ``pending_steps_q`` and
       ``book_steps_q`` of ``mgn_wipe_fill`` moved into a reset block of
       their own, and ``book_frac_q`` stays a tag.
     - The scan now finds 146 blocks with 783 registers and no finding.
       ``make test-wipe`` passes.
   * - ``$error`` guard of the SRAM cells
     - The unsupported branch instantiates a module that does not exist,
       and the initial blocks are gone.
     - Each tool refused a 100 x 32 cell (:doc:`lib`, Macro mapping).
       ``make test-lib`` passes.
   * - Length of ``mgn_fe_stream``
     - Stages 5 to 10, the CIC and half-band decimators, moved into
       ``mgn_fe_decim`` (342 lines of logic). ``mgn_fe_stream`` keeps
       decode, DC removal, the mixer and the rate select (392 lines).
     - ``make equiv-split`` (proved equal from reset, with ``mgn_fe_hist``
       compared at its pins), ``make test-fe``, ``make lint`` and
       ``make elab``

What was not checked
--------------------

* RAM contents that are read before their first write were not traced
  unit by unit. We looked only at the loop-assist state RAM (a new channel
  reseeds instead of reading it), the first PCDD pass of the grid and the
  cleared history and lag RAMs of the confirmation unit.
* The classification comes from reading the RTL. No simulation from a
  random power-up state was run for this review.
* The macro build was elaborated by slang only to see which macro sizes
  it uses. The Yosys cross-check covers the default build.
* Registers with a reset that are loaded every cycle from unreset data
  were not listed again. ``doc/verification.rst`` names them.
* Literal widths were judged only for the names above. A width that
  belongs to no named field was not questioned.
* ``make elab`` warns about 28 reads and two writes of arrays whose depth
  is not a power of two, with an index that could pass the end. Nearly all
  are the 24-entry channel tables of ``rtl/lpa``, and one is the array
  read of ``mgn_ram_1p``. We did not review these.
* Comment style and the files under ``dv/`` were not reviewed.

Registers without reset, in full
--------------------------------

.. include:: review/unreset.rst
