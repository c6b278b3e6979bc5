Implementation
==============

The block is synthesized with Yosys to the ASAP7 RVT standard cells and timed
with OpenSTA at the slow corner (SS, 0.63 V, 100 C) against one 400 MHz clock
(2500 ps, ASAP7 units are picoseconds). ``make synth`` runs ``syn/synth.sh``
with no argument, which synthesizes every path and decode unit as a top of its
own and then ``bgl_bdm`` whole. The unit runs are there so that a critical path
can be sent back to the designer of the unit that owns it, and the whole run is
the full-size figure that the requirements ask for.

Flow
----

``syn/synth.sh [top [NAME=VALUE ...]]`` runs one top, with optional top-level
parameters (``syn/synth.sh bgl_bdm NUM_PATHS=2``). It needs ``FLOW_HOME`` to
point at OpenROAD-flow-scripts, whose ASAP7 platform provides the libraries.
Every top reads the whole ``rtl/bdm.f`` list, and the output goes to
``build/synth/<top>/`` (``build/synth/bgl_bdm_NUM_PATHS=2/`` with a
parameter). ``BGL_RTL_ROOT`` may point at a copy of the tree to
synthesize a fixed snapshot.

- ``syn/synth.tcl`` reads the sources with ``read_slang`` and
  ``-D BGL_ASAP7_MACROS``, so ``bgl_ram_sp`` and ``bgl_ram_1r1w`` instantiate
  ``fakeram7_2048x39`` and ``fakeregfile_128x64``. The macros are read from
  their Liberty files as black boxes.
- Generic synthesis is ``synth -flatten`` with the Kogge-Stone carry map that
  the layout flow also uses. Flops are mapped with ``dfflibmap`` to the SEQ
  library, and the logic with ``abc`` to the AO, OA, INVBUF and SIMPLE
  libraries with a delay target of 2500 ps. The cells that the platform leaves
  out (``*x1p*``, ``*xp*``, ``SDF*``, ``ICG*``) are not used.
- ``syn/sta.tcl`` reads the same libraries, the netlist and
  ``syn/constraints.sdc``, and reports the setup paths.

The Liberty files are the RVT SS set named in the platform ``config.mk``. They
are unpacked once into ``build/synth/lib/`` because Yosys and abc take plain
text.

Each top writes these files:

=====================  =========================================================
File                   Contents
=====================  =========================================================
``<top>.v``            gate netlist, with source attributes
``stat.rpt``           cell count and area per cell type
``inference.rpt``      latches, and every memory or table with its size
``check.rpt``          Yosys ``check`` of the mapped netlist
``paths.rpt``          three worst setup paths per path group, full detail
``endpoints.rpt``      fifty worst endpoints
``summary.txt``        worst slack, its start and end point, run time
``synth.log``          Yosys log
``sta.log``            OpenSTA log with ``check_setup``, WNS and TNS
=====================  =========================================================

A top fails, and ``syn/synth.sh`` exits non-zero, when it has a latch, a
problem in ``check.rpt`` (a loop, an undriven or multiply driven net), a
memory or constant table over 4,096 bits, or negative slack. The memory limit
is the one the layout flow enforces (``SYNTH_MEMORY_MAX_BITS``). That flow
counts every inferred memory, so a constant table that Yosys turns into a ROM
is refused as well as a RAM left outside the wrappers.

Constraints
-----------

``syn/constraints.sdc`` serves every top. The path groups (in2reg, reg2reg,
reg2out, in2out) are made in ``syn/sta.tcl`` so that each group reports its own
worst paths.

==========================  ====================================================
Item                        Value
==========================  ====================================================
clock                       ``clk`` on ``clk_i``, 2500 ps, ideal
input delay                 500 ps maximum, 0 minimum (a fifth of the period)
output delay                500 ps maximum, 0 minimum
input drive                 ``BUFx2_ASAP7_75t_R``
output load                 3.898 fF, the load the platform gives abc
reset                       false path from ``rst_ni``
recovery and removal        not checked before layout
==========================  ====================================================

Every unit registers its outputs, so a unit input is driven by a flop of its
neighbour. A fifth of the period on each side leaves room for that flop and
the wire between the two units. The reset net has no buffer tree before
placement, so only data pins are timed here. The reset is timed in layout,
after the tree is built.

The slack figures below are optimistic in three ways that the layout flow
removes: there are no wire parasitics (ASAP7 has no wire-load model), the clock
is ideal with no uncertainty, and nothing is placed. The macro Liberty files
hold one corner only, so a macro has the same timing at every corner. A unit
with less than about 500 ps of slack here should be watched in layout.

Reading a path report
---------------------

A flop keeps the name of the register it implements, with a suffix for its
Yosys cell type (``u_syndrome.free_words_q[7]$_DFFE_PN0P_`` is bit 7 of
``free_words_q`` in the instance ``u_syndrome``). The Src Attr column gives
the file and line of the ``always_ff`` block for each flop on the path. The
gates in between are named by number and carry no source line, so the logic on
a path is found from its two ends and the cell types between them.

Results
-------

Each unit is synthesized as its own top with default parameters, so every
port of the unit is a timed port with the delays above. Most rows were run
on a clone of ``15898d7``, the first commit with the offset store, the
selector and the split register file wired at the top. Later commits changed
several units, and only the three units with a later commit in the table were
run again. The RTL merged after ``6985a02`` (the warm window lock clear, the
eight-frame warm search and the store's boundary rule) was synthesized for
``bgl_acq_ctrl`` and ``bgl_offset_store`` only. ``bgl_search_ctrl`` was
synthesized on ``89e6d89``, the commit that moved the search control out of
``bgl_freq_search``. Area is in square micrometres and includes the macros.
Run time is the wall time of Yosys and OpenSTA on a loaded machine.

=====================  =======  ======  ======  ==========  =====================
Unit                   Cells    Area    Worst   Run         RTL
                                        slack   (s)
                                        (ps)
=====================  =======  ======  ======  ==========  =====================
``bgl_rs_decoder``     67,467   10,079  1,279   2,629       ``15898d7``
``bgl_deinterleaver``  5,377    27,589  1,277   83          ``15898d7``
``bgl_frame_sync``     20,346   2,833   1,027   488         ``15898d7``
``bgl_timing_est``     14,703   1,937   764     149         ``15898d7``
``bgl_interpolator``   20,126   2,660   1,007   77          ``15898d7``
``bgl_carrier_rec``    22,532   2,973   716     1,959       ``15898d7``
``bgl_demapper``       12,749   1,588   870     53          ``15898d7``
``bgl_fir_rail``       69,584   8,661   511     404         ``15898d7``
``bgl_derotator``      12,018   1,507   933     47          ``15898d7``
``bgl_ingest``         37,794   5,060   617     1,430       ``15898d7``
``bgl_fft256``         44,965   6,647   885     560         ``15898d7``
``bgl_freq_search``    93,387   13,061  899     550         ``15898d7``
``bgl_search_ctrl``    603      79      1,183   4           ``89e6d89``
``bgl_regs``           5,288    801     1,078   16          ``15898d7``
``bgl_div_select``     42,452   6,278   1,026   50          ``a94a4f0``
``bgl_report``         5,431    802     1,716   15          ``acc051f``
``bgl_acq_ctrl``       3,377    n/a     735.8   n/a         merged after
                                                            ``6985a02``
``bgl_offset_store``   23,443   n/a     854.2   n/a         merged after
                                                            ``6985a02``
=====================  =======  ======  ======  ==========  =====================

``bgl_freq_search`` contains ``bgl_fft256`` and ``bgl_search_ctrl``, so
their rows overlap. Every unit meets 2,500 ps at the slow corner with no
latch, no memory over 4,096 bits and no check problem. The selector's skew FIFOs and the offset store's
16 entries are in flops, with their read multiplexers, which we take to be
most of their cells. The cell breakdown was not read.

Five units are past 40,000 cells, which matters for the unit-by-unit layout
(see Units and sizes). One matched-filter rail is about 69,500 cells, so the
whole filter is about 139,000, more than twice the estimate of about 60,000
in the architecture. A rail alone is then larger than the 60,000 cells that
take 18 GB in layout, so its layout at full width would need close to the
24 GB of the machine. This was not tried.

The worst path of each unit, and its worst register-to-register path where
that is a different path, were read in the first unit runs, on RTL that no
commit holds, and were not read again. The worst slack of a unit is an
input-to-register path wherever the two differ, and those paths carry the
assumed 500 ps input delay.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Unit
     - Worst path and its logic
     - Worst register-to-register path
   * - ``bgl_rs_decoder``
     - ``err_chien_result[554]`` (``bgl_rs_errata.sv``) to
       ``u_syndrome.free_words_q[7]`` (``bgl_rs_syndrome.sv``): from the
       errata result register across the stage hand-over logic into the
       subtract and add of the data-ring free-word count, 25 cells with a
       carry chain
     - same
   * - ``bgl_deinterleaver``
     - ``u_write.frame_count_q[2]`` (``bgl_deinterleaver_write.sv``) to
       ``bank_frame_q[77]`` (``bgl_deinterleaver.sv``): frame depth and
       close decision, then the select of the frame parameters written into
       the bank, 32 cells
     - same
   * - ``bgl_frame_sync``
     - ``acq_fs_restart_i`` to ``fallback_q[15]`` (``bgl_frame_sync.sv``):
       restart and window decode selects ``three_base``, then a 16-bit add of
       ``open_span``
     - ``u_uw_corr.s5_im_magnitude_q[14]`` to
       ``u_uw_corr.s6_im_square_q[28]`` (``bgl_uw_corr.sv``): one squarer
   * - ``bgl_timing_est``
     - ``acq_timing_gear_i`` to ``u_tracker.rate_product_s5[18]``
       (``bgl_timing_tracker.sv``): gear select of the gain mantissa, then the
       multiply ``error_s4 * ki.mantissa``
     - ``u_cordic.step_q[0]`` to ``u_cordic.y_q[27]``
       (``bgl_timing_cordic.sv``): step-indexed shift of x, then the add into
       y of the sequential CORDIC
   * - ``bgl_interpolator``
     - ``u_rail_im.offset_q[0][98]`` to ``u_rail_im.product2_s7[31]``
       (``bgl_farrow_rail.sv``): one Horner-step multiply
     - same
   * - ``bgl_carrier_rec``
     - ``cfg_i[39]`` to ``stage2_q[20]`` (``bgl_carrier_rec.sv``, loop stage
       2): gear select of the gain shift, variable shift of the product,
       ``bgl_round_sat`` rounding add and saturation, then the seed or loop
       select
     - ``u_cordic.vector_q[0][622]`` to ``u_cordic.vector_q[0][741]``
       (``bgl_cordic.sv``): two CORDIC micro-rotations in one stage
   * - ``bgl_demapper``
     - ``symbol_i[15]`` to ``square_q[30]`` (``bgl_demapper.sv``): the
       magnitude squared straight from the input port
     - ``boundary_q[2]`` to ``product_q[62]`` (``bgl_demapper.sv``): the
       multiply ``magnitude * sine`` for the boundary distance
   * - ``bgl_fir_rail``
     - ``coeff_i[109]`` to ``product_s2[0][254]`` (``bgl_fir_rail.sv``): the
       coefficient port straight into a tap multiply
     - ``preadd_s1[0][123]`` to ``product_s2[0][254]``: the same tap multiply
       from the pre-adder register
   * - ``bgl_derotator``
     - ``fcw_i[0]`` to ``phase_q[30]`` (``bgl_derotator.sv``): the 32-bit
       phase accumulator add with the FCW port as one operand
     - ``trig_s6[0][21]`` to ``im_cos_s7[31]``: the mixer multiply
       ``im * cos``
   * - ``bgl_ingest``
     - ``cfg_i[46]`` to ``enter_high_s7[29]`` (``bgl_ingest.sv``): the
       threshold multiply ``enter_threshold * reference_q`` with the register
       port as one operand
     - ``reference_q[4]`` to ``enter_low_s7[28]``: the same multiply on the
       low half of the reference
   * - ``bgl_fft256``
     - ``g_stage[0].g_twiddle.u_twiddle.twiddle_q[24]`` to
       ``g_stage[0].g_twiddle.u_twiddle.im_im_q[30]``
       (``bgl_fft256_twiddle_mul.sv``): one twiddle multiply
     - same
   * - ``bgl_freq_search``
     - ``u_fft.g_stage[1].g_twiddle.u_twiddle.data_s2_q[18]`` to
       ``u_fft.g_stage[1].g_twiddle.u_twiddle.im_re_q[31]``: one twiddle
       multiply
     - same
   * - ``bgl_search_ctrl``
     - ``acq_search_warm_i`` to ``ctrl_acc_range_o[3]``, the flop of
       ``range_q`` (``bgl_search_ctrl.sv``): the M decode of the start, the
       window shift, its clamps and the add of one bin, about 16 gates. Read
       on ``89e6d89``.
     - ``marked_in_q[2]`` to ``marked_in_q[6]``: the 7-bit increment of the
       marked frames, +1,870.6 ps
   * - ``bgl_acq_ctrl``
     - ``blocked_i`` to ``acq_crec_step_o[30]`` (``bgl_acq_ctrl.sv``): state
       and action decode, FCW select, then the 32-bit subtract
       ``next_fcw - acq_derot_fcw_o``
     - ``acq_stat_state_o[0]`` to ``acq_crec_step_o[30]``: the same decode,
       select and subtract from the state register
   * - ``bgl_regs``
     - ``path_events_i[0]`` to ``path_count[239]`` (``bgl_counter.sv``):
       event enable and the 32-bit saturating increment of a counter
     - ``path_count[224]`` to ``path_count[239]``: the same increment

Whole builds
------------

Both builds were synthesized on a clone of ``4607a19``, the present RTL
(``syn/synth.sh bgl_bdm`` and ``syn/synth.sh bgl_bdm NUM_PATHS=2``, run side
by side beside two layouts and a ``make ci`` run). The earlier runs are kept
for comparison.

================================  ==============  ==============  ==============  ==============
Whole build                       Single-path     Single-path     Diversity       Diversity
================================  ==============  ==============  ==============  ==============
RTL                               ``59148be``     ``4607a19``     ``8d642bb``     ``4607a19``
Cells                             503,248         506,189         880,427         972,805
Flops                             51,572          52,129          92,402          103,984
Area (um2, with macros)           95,006          95,444          145,936         158,312
Macros                            8 fakeram,      8 fakeram,      8 fakeram,      8 fakeram,
                                  4 regfile       4 regfile       5 regfile       5 regfile
Worst setup slack (ps)            +523.7          +589.9          +688.6          +516.9
Worst input-to-register (ps)      +523.7          +623.6          +967.7          +516.9
Run (s)                           3,149           2,544           11,212          4,858
Peak memory (GB)                  not recorded    2.4             not recorded    4.2
================================  ==============  ==============  ==============  ==============

The runs have no latch, no memory over 4,096 bits and no check problem, so
they pass. On ``4607a19`` the worst path of the single-path build is inside
the timing tracker (``u_tracker.term_difference_q`` into ``slope_sum_q``),
and its worst input path runs from ``s_axis_sample_tvalid`` (500 ps of input
delay) into the DC estimate of the ingest. In the diversity build that input
path into path 0's DC estimate (``u_ingest.dc_q``) is the worst path of all.
The diversity build adds a second path, the selector and the wider register
file, so it is about 1.9 times the single-path build in cells.

``make synth`` has not been timed as one run. Its longest top is the whole
diversity build, and abc alone took more than 65 CPU-minutes for the
single-path build and more than 130 for the diversity build, on a loaded
machine.

Memories and tables
-------------------

No unit infers a latch, and no RAM over 4,096 bits sits outside the wrappers.
The deinterleaver maps to eight ``fakeram7_2048x39``, and the RS decoder to
three and the FFT to one ``fakeregfile_128x64``. Every other array is at most
4,096 bits and is built from flops. Two constant tables would be over the
limit whole:

=========================  ==================================  ==========================
Unit                       Table                               Size
=========================  ==================================  ==========================
``bgl_derotator``          ``bgl_derot_table``, two instances  512 x 23 = 11,776 bits each
``bgl_fft256``             twiddle table of                    256 x 32 = 8,192 bits each
                           ``bgl_fft256_twiddle_mul``, three
                           instances
=========================  ==================================  ==========================

The layout flow would stop on such tables, so both are split into banks of
at most 4,096 bits (128 words each) with the same outputs and latency. Yosys
proved the banked tables equal to the whole ones over every address.

Layout
------

Layout is the stock OpenROAD flow (OpenROAD-flow-scripts in ``FLOW_HOME``)
on its ASAP7 platform, run unit by unit from one configuration and one SDC.
The whole block is far past the 40,000 cells that the flow lays out in
reasonable time and memory, so every unit is its own top, and units past
40,000 cells are laid out at a reduced size where a parameter allows it.
``make pnr`` runs ``syn/pnr.sh``, which takes the units one after the other,
and ``make pnr UNIT=bgl_regs`` runs one. A unit is built in
``build/pnr/<unit>/``, and ``NUM_CORES`` sets the flow's threads (``nproc`` by
default). At the end ``syn/pnr_report.py`` reads the reports of every run into
one table. It fails, and so does ``make pnr``, when a report or a section of
it is missing, when a line of the corner report cannot be read, or on
negative setup or hold slack at either corner, a router DRC violation or an
unrouted net.

The settings in ``syn/config.mk`` that differ from the platform defaults:

========================  ====================================================
Setting                   Value
========================  ====================================================
``DESIGN_NAME``           ``UNIT``, the module laid out
``VERILOG_FILES``         ``rtl/bdm.f`` with its nested lists
``VERILOG_DEFINES``       ``-D BGL_ASAP7_MACROS``, so the RAM wrappers
                          instantiate the macros
``SYNTH_HDL_FRONTEND``    ``slang``
``SYNTH_ARGS``            ``-noabc``
``ADDER_MAP_FILE``        empty, so the Kogge-Stone carry map of ``make synth``
                          is used and not the platform's full-adder cells
``CORNER``, ``CORNERS``   ``WC``, and ``WC BC`` (slow and fast corner)
``ADDITIONAL_LEFS``,      ``fakeram7_2048x39`` and ``fakeregfile_128x64``,
``ADDITIONAL_LIBS``       whose Liberty files are also in ``WC_LIB_FILES``
                          and ``BC_LIB_FILES``
``MACRO_PLACE_HALO``      2 um by 2 um
``GDS_ALLOW_EMPTY``       ``fake.*``
``CORE_UTILIZATION``      40 %, 30 % for the deinterleaver and 35 % for the
                          RS decoder
``PLACE_DENSITY``         0.60
``TNS_END_PERCENT``       100, so timing repair works on every failing
                          endpoint
========================  ====================================================

``syn/pnr.sdc`` holds the constraints of the layout. The clock is 2500 ps on
``clk_i``. Every other port, the reset included, has a maximum delay of
500 ps (a fifth of the period) and a minimum delay of 0, as input or output
delay, with the input drive and output load of ``syn/constraints.sdc``. There
is no false path and no other timing exception. The reset is timed as data
into the asynchronous reset pins: OpenSTA checks recovery and removal by
default, and the flow has buffered the reset net by then, so a late or early
release shows in the setup and hold slack.

``syn/pnr_corners.tcl`` runs after the flow's final report, on the routed
design with its extracted parasitics. It writes ``6_bgl_corners.rpt`` with the
worst setup and hold slack at each corner and the two ends of that path, the
number of signal nets and of nets without wires, the cells (without tap and
filler cells) and the macros. The area and utilization come from the final
report log, and the DRC count from the router's DRC report, which must agree
with the count in the router log.

The macro placer put the deinterleaver's eight ``fakeram7_2048x39`` in one row
along the bottom edge, 4 um apart. The 2 um halo of each macro covers those
channels, so the rows between two macros are cut whole and no row narrower
than a tap cell distance is left beside a macro.

Units and sizes
~~~~~~~~~~~~~~~

Cells are those of ``make synth`` at full size, from the tables above and
below.

========================  =======  ============================================
Unit                      Cells    Layout size
========================  =======  ============================================
``bgl_search_ctrl``       603      default parameters
``bgl_acq_ctrl``          2,693    default parameters
``bgl_acq_line_check``    7,107    default parameters (``syn/synth.sh``
                                   of the unit alone)
``bgl_deinterleaver``     5,377    default parameters, eight
                                   ``fakeram7_2048x39``
``bgl_regs``              5,288    default parameters, with ``bgl_stats``,
                                   ``bgl_irq`` and ``bgl_counter`` inside
``bgl_report``            5,431    default parameters
``bgl_derotator``         12,018   default parameters
``bgl_demapper``          12,749   default parameters
``bgl_timing_est``        14,703   default parameters
``bgl_freq_power``        18,740   default parameters
``bgl_offset_store``      19,932   default parameters
``bgl_interpolator``      20,126   default parameters
``bgl_frame_sync``        20,346   default parameters
``bgl_carrier_rec``       22,532   default parameters
``bgl_freq_accumulator``  28,557   default parameters
``bgl_ingest``            49,222   default parameters (``syn/synth.sh``
                                   of the unit alone, with the decision steps)
``bgl_div_select``        42,715   ``BYTE_DEPTH=128`` (32,082 cells)
``bgl_fft256``            44,881   ``DATA_WIDTH=11`` (34,155 cells), one
                                   ``fakeregfile_128x64``
``bgl_fir_rail``          69,584   ``SAMPLE_WIDTH=10``, ``COEFF_WIDTH=10``
                                   (34,109 cells)
``bgl_rs_decoder``        67,467   ``PARITY_CAPACITY=14`` (33,718 cells),
                                   three ``fakeregfile_128x64``
``bgl_freq_search``       93,387   not laid out whole (see Not laid out)
========================  =======  ============================================

The units past 40,000 cells are laid out at a reduced size, set by top-level
parameters in ``syn/config.mk`` (``VERILOG_TOP_PARAMS``). Every such
parameter defaults to the full size, so the block, its tests and the
full-size runs of ``make synth`` are unchanged by them. A reduced unit keeps
its stages, the pipeline depth of each stage and its control, so that its
layout still tells us something about the timing of the full unit.
``syn/synth.sh`` with no argument also synthesizes the reduced tops, after
the full-size units. The frequency search is laid out as four parts:
``bgl_freq_power``, ``bgl_fft256``, ``bgl_freq_accumulator`` and the search
control ``bgl_search_ctrl``.

The runs below were made one at a time with ``syn/synth.sh``, beside other
jobs at a load of about 20, on the tree of the commits that added the
parameters. A full-size row and its reduced row are from the same tree.

=====================================  ======  =====  ======  ========  ========
Top                                    Cells   Flops  Area    Worst     Reg2reg
                                                              slack     slack
                                                              (ps)      (ps)
=====================================  ======  =====  ======  ========  ========
``bgl_rs_decoder``                     67,467  6,741  10,079  +1,279.3  +1,279.3
``bgl_rs_decoder PARITY_CAPACITY=14``  33,718  3,933  5,547   +1,364.2  +1,364.2
``bgl_fft256``                         44,881  6,354  6,636   +943.0    +943.0
``bgl_fft256 DATA_WIDTH=11``           34,155  5,434  5,194   +1,098.4  +1,098.4
``bgl_div_select``                     42,715  8,713  6,315   +933.1    +1,048.1
``bgl_div_select BYTE_DEPTH=128``      32,082  6,533  4,757   +970.9    +1,102.5
``bgl_freq_accumulator``               28,557  4,907  4,034   +829.7    +1,394.7
``bgl_freq_power``                     18,740  991    2,337   +973.8    +973.8
=====================================  ======  =====  ======  ========  ========

Area is in square micrometres with the macros. Every top meets 2,500 ps with
no latch, no memory over 4,096 bits and no check problem. The reduced rail of
the matched filter is described below the list.

- ``bgl_rs_decoder`` with ``PARITY_CAPACITY=14`` decodes codes with up to 14
  parity bytes. The five stages with their one-term-per-cycle loops, the
  stage hand-over, the codeword and error rings with their three
  ``fakeregfile_128x64`` and the output stage are those of the full decoder,
  and the step and length counters keep their widths. Every stage has fewer
  GF(256) multipliers (15 errata terms instead of 33). The discrepancy and
  gamma registers of Berlekamp-Massey therefore drive 21 and 22 multipliers
  instead of 48 and 49, and the Chien sums are XOR trees of 15 and 14 terms
  instead of 33 and 32. The stage structs keep their full size, and
  synthesis removes their terms above the capacity, which are zero. The
  worst path of both runs is the same, from the errata result register
  ``err_chien_result`` into the free-word count of the data ring
  (``u_syndrome.free_words_q``). A code with more than 14 parity bytes is not
  decoded by the reduced decoder, which is for layout only.
- ``bgl_fft256`` with ``DATA_WIDTH=11`` keeps the first stage at the full
  16-bit input, with its 128-word delay line in the ``fakeregfile_128x64``.
  The rounding after the first stage drops five more bits, with convergent
  rounding and a counted saturation as before, and stages 1 to 3 and the
  three twiddle multipliers work on 11-bit rails. The output bins get the
  dropped bits back as zeros. The worst path of both runs is a twiddle
  multiply (``u_twiddle.twiddle_q`` into a product register), but it is 11
  by 16 bits instead of 16 by 16. The reduced layout is optimistic there, by
  about 155 ps before layout.
- ``bgl_div_select`` with ``BYTE_DEPTH=128`` has skew FIFOs of 128 bytes
  instead of 192. The force level and the timeout clamp follow from the depth
  (112 and 96 bytes instead of 176 and 160). The control FIFOs, the head
  compare and the selection are unchanged. The worst path of both runs goes
  from the timeout field of ``cfg_i`` through the head decision into the
  read pointer of a control FIFO, and the worst register-to-register path
  from that read pointer through the 16-entry read multiplexer back into it.
  The read multiplexer of a byte FIFO is one level shallower (7 levels
  instead of 8).
- ``bgl_freq_accumulator`` is laid out at full size. It holds everything of
  the frequency search after the FFT (bin power, the 131-word accumulator in
  flops, peak and mean, and ``bgl_freq_interp``). Its worst path runs from
  the bin input port into a squarer. In the block that port is driven by the
  FFT output register.
- ``bgl_freq_power`` is laid out at full size. Its worst path is a multiply
  in the squaring stage ``u_square4``, fed by the register of the stage
  before it.

One rail of the matched filter is laid out, as the architecture plans, but it
is 69,584 cells at full width. It is laid out with 10-bit samples and 10-bit
coefficients, 34,109 cells from ``syn/synth.sh bgl_fir_rail SAMPLE_WIDTH=10
COEFF_WIDTH=10`` (+832.4 ps before layout). With 12 and 11 bits it was still
41,827 cells. The reduced rail keeps the 65 taps, the five pipeline stages
and the 32-bit adder tree, but its tap multiplies are 11 by 10 bits instead of
17 by 15, so its layout says little about the timing of the full-width
multiply.

The reduced tops are not in the test suite, whose benches run at the
default sizes. Each was run once outside the suite through some cases of its
unit bench, with the parameter set as above. The reduced RS decoder passed
``random_codes``, ``small_codes`` and ``back_to_back`` with codes of up to 14
parity bytes. The reduced selector passed six cases that stay below its FIFO
limits (``random_matched``, ``random_events``, ``header_mismatch``,
``missing_and_aborts``, ``key_order`` and ``late_keys``). The reduced FFT
kept its latency, which its checker asserts, but it fails the error limit of
the FFT bench (4 LSB) as expected, with a largest error of 112 LSB and a
full-scale output of 32,736, because its rails keep 11 of 16 bits.

Layout results
~~~~~~~~~~~~~~

Each unit was laid out on a clone of its own commit, on a loaded machine, so
the run times are long. Every row was run with the minimum input delay of 0
that ``syn/pnr.sdc`` gives. The clones of ``81973ed`` had that SDC as
``7d20d26`` gives it and no other change. The rows of the interpolator,
demapper, power stage and accumulator were run before ``syn/pnr_hold.tcl``
raised the hold buffer limit, which they did not reach. The selector row is
its reduced top (``BYTE_DEPTH=128``).

========================  ===========  =============  =================================
Unit                      Clone        ``NUM_CORES``  Run (s)
========================  ===========  =============  =================================
``bgl_acq_ctrl``          ``78eb7f8``  3              892
``bgl_deinterleaver``     ``b6ea9b4``  2              2,584
``bgl_regs``              ``81973ed``  2              1,544
``bgl_derotator``         ``4efc518``  2              1,562
``bgl_interpolator``      ``9cb5a51``  3              2,326
``bgl_demapper``          ``9cb5a51``  3              2,826
``bgl_timing_est``        ``e7920f5``  2              1,770
``bgl_offset_store``      ``c54fbef``  3              3,130
``bgl_freq_power``        ``4607a19``  2              2,321
``bgl_report``            ``81973ed``  2              1,025
``bgl_rs_decoder``        ``59148be``  4              4,817
``bgl_fft256``            ``5b61c70``  3              2,574
``bgl_freq_accumulator``  ``acc051f``  2              5,056
``bgl_search_ctrl``       ``81973ed``  2              208
``bgl_frame_sync``        ``8c3bd62``  2              2,625
``bgl_carrier_rec``       ``f4e0640``  3              2,624
``bgl_div_select``        ``a00b0dc``  3              3,377
``bgl_acq_line_check``    ``78eb7f8``  3              736
``bgl_ingest``            ``4efc518``  4              4,211
``bgl_fir_rail``          ``ba8e6c8``  3              2,409
========================  ===========  =============  =================================

``bgl_search_ctrl``
was laid out in a working tree at ``89e6d89`` with no local change, beside
two other layouts.

The results table is the output of ``syn/pnr_report.py``. Slack is in ps and
area in square micrometres. Cells count the standard cells of the routed
design (with the buffers, tie cells and clock tree that the flow adds)
without tap and filler cells.

========================  ======  ======  =====  ========  =======  ========  =======  ======  ========  ===  ======
Unit                      Cells   Area    Util.  WC setup  WC hold  BC setup  BC hold  Nets    Unrouted  DRC  Macros
========================  ======  ======  =====  ========  =======  ========  =======  ======  ========  ===  ======
``bgl_acq_ctrl``          9,635   1,167   50 %   +452.6    +52.4    +1,321.1  +12.2    9,967   0         0    0
``bgl_deinterleaver``     7,833   28,241  30 %   +854.9    +78.1    +1,515.1  +2.8     8,130   0         0    8
``bgl_regs``              9,587   1,147   47 %   +1,084.2  +67.2    +1,316.8  +16.7    9,854   0         0    0
``bgl_derotator``         14,590  1,857   42 %   +678.4    +61.0    +1,410.1  +25.2    14,606  0         0    0
``bgl_interpolator``      21,342  2,891   41 %   +756.0    +61.9    +1,447.2  +27.0    21,302  0         0    0
``bgl_demapper``          22,973  2,901   41 %   +420.0    +61.6    +1,289.5  +26.2    22,953  0         0    0
``bgl_timing_est``        19,887  2,618   42 %   +415.6    +60.9    +1,296.3  +22.4    19,893  0         0    0
``bgl_offset_store``      32,641  4,010   44 %   +659.6    +73.3    +1,363.6  +27.1    32,715  0         0    0
``bgl_freq_power``        22,497  2,780   41 %   +753.9    +68.5    +1,549.7  +30.8    22,482  0         0    0
``bgl_report``            6,200   894     44 %   +1,416.4  +60.1    +1,749.9  +17.7    6,239   0         0    0
``bgl_freq_accumulator``  32,082  4,606   42 %   +547.3    +88.4    +1,360.7  +39.3    31,968  0         0    0
``bgl_search_ctrl``       963     108     50 %   +1,046.5  +9.6     +1,294.3  +0.2     1,058   0         0    0
``bgl_frame_sync``        24,042  3,305   43 %   +663.8    +70.9    +1,407.3  +32.0    24,060  0         0    0
``bgl_carrier_rec``       30,135  3,819   42 %   +522.3    +69.6    +1,344.5  +31.3    30,212  0         0    0
``bgl_div_select``        37,713  5,294   42 %   +681.7    +92.6    +1,528.2  +42.0    37,510  0         0    0
``bgl_acq_line_check``    9,413   1,217   42 %   +404.8    +62.0    +1,290.5  +20.4    9,445   0         0    0
``bgl_ingest``            56,320  7,404   42 %   +83.5     +83.1    +1,164.1  +37.2    56,131  0         0    0
``bgl_fir_rail``          37,698  4,886   42 %   +836.3    +68.2    +1,484.0  +28.5    37,920  0         0    0
``bgl_fft256``            36,641  5,668   41 %   +948.4    +75.6    +1,695.4  +13.6    36,439  0         0    1
``bgl_rs_decoder``        33,925  5,703   36 %   +918.3    +78.1    +1,541.5  +21.7    33,949  0         0    3
========================  ======  ======  =====  ========  =======  ========  =======  ======  ========  ===  ======

``bgl_acq_ctrl`` (with ``bgl_acq_timers``, ``bgl_acq_line_timer`` and
``bgl_acq_stale_flag``) passes with the swap at the cold result: every net is
routed, the router left no DRC violation, and no setup or hold slack is
negative at either corner. Its worst paths were not recorded before its run
folder was removed, only the figures of the table. With a
minimum input delay of 0 against a fast-corner insertion delay of about
66 ps, every registered input needs a hold buffer, and the controller has
over 500 of them. Hold repair inserted 1,343 buffers in clock-tree synthesis,
more than its default limit of 20 % of the cells (RSZ-0060, the end of the
first attempts at 0 ps), so ``syn/pnr_hold.tcl`` raises the limit to 60 % for
the repairs after clock-tree synthesis and global routing. That hook applies
to every unit.

``bgl_deinterleaver`` with its eight ``fakeram7_2048x39`` macros passes as
well. The worst setup path at both corners runs from the ``tok_valid_i``
port into the write side's ``in_depth_q``, and the worst fast-corner hold
path from the packer's write word into a macro's data input (+2.8 ps).

``bgl_interpolator`` and ``bgl_demapper`` pass as well. They were laid out
two at a time beside the simulations of the day (``make pnr UNIT=...``), and
their sources are unchanged since their clones.

``bgl_timing_est`` passes on its final RTL. Its worst setup path at both
corners runs from the ``acq_timing_gear_i`` port into the tracker's phase
product, and its worst hold path inside the tracker (``jump_s5`` into
``jump_s6``) at the slow corner and from the ``rolloff_i`` port into
``magnitude_s3`` at the fast corner.

``bgl_offset_store`` passes. Its worst setup path at both corners runs from
the ``acq_store_carrier_i`` port into ``update_measured_q``, and its worst
hold path inside the error bound (``u_limit.freq_error_o`` into
``predict_freq_error_q``) at the slow corner and from the
``acq_store_track_i`` port into ``trust_q`` at the fast corner.
It is larger than the size table gives (19,932 cells before layout), because
its error bound, order sets and stale-age divider were added after that
synthesis run.

``bgl_freq_power`` passes with the input normalized to a mean ``|re| + |im|``
between 2^11 and 2^12. Its worst paths were not recorded before its run
folder was removed.

``bgl_report`` passes. Its worst paths were not recorded before its run
folder was removed, only the slack figures of the table.

``bgl_freq_accumulator`` passes. Its
worst setup path at both corners runs from the ``bin_i`` port into the
squared magnitude (``re_re_q``), and its worst hold path inside the
interpolator (``u_interp.offset_o``).

``bgl_search_ctrl`` passes, with its worst setup path at both corners from
the ``fft_ctrl_frame_next_i`` port to the ``ctrl_fft_sample_o[24]`` port and
its worst hold path from the ``power_ctrl_valid_i`` port into
``guard_count_q[0]`` (+0.2 ps at the fast corner).

``bgl_frame_sync`` passes with the flywheel's two candidate lists. Its worst
setup path at both corners runs from the ``acq_fs_hold_i`` port into
``u_frame_lock.early_end_q``, and its worst hold path at both corners from
the frame lock's ``locked_o`` flop into the ``fs_acq_locked_o`` register.

``bgl_carrier_rec`` passes with the three-window gear rule, the steady lock
output, the decisions sent to ingest and the frame-sync hold after a reseed. Its worst setup path at both corners
runs from the ``acq_crec_gear_i`` port into ``stage1_q``, and its worst hold
path at both corners from the CORDIC's saturation flag into ``saturate_o``.

``bgl_ingest`` passes with the decision steps at any carrier frequency and
the gear dropped only at the first step after reset. Its router needed
16.4 GB, so it ran beside one small layout only. Its worst paths were not
recorded before its run folder was removed.

The reduced ``bgl_fir_rail`` (``SAMPLE_WIDTH=10``, ``COEFF_WIDTH=10``) passes
on its first finished layout. Its worst setup path at both corners runs from
the ``coeff_i`` port into a tap product, and its worst hold path from the
valid pipeline into ``saturate_o``.

The reduced ``bgl_fft256`` (``DATA_WIDTH=11``, one ``fakeregfile_128x64``)
passes on its first finished layout, run alone. Its worst slow-corner setup
path is a twiddle multiply of stage 1, and its worst hold path at both corners
the write address of the first stage's delay-line macro (+13.6 ps at the fast
corner).

``bgl_acq_line_check`` passes with the search reading in quarters and
halves. Its worst paths were not recorded before its run folder was
removed.

The reduced ``bgl_div_select`` passes. Its worst slow-corner setup path runs
from a control FIFO's read pointer into the report output register, and its
worst hold paths are local loops of ``flush_last_q`` and a missing flag.

``bgl_regs`` passes on its final RTL. Its worst setup path at both corners
runs from ``s_axil_araddr``, into the read data at the slow corner and to the
``regs_store_raddr_o`` port at the fast corner, and its worst hold path from
a ``path_status_i`` port into the read data at the slow corner and from the
``path_events_i`` port into a path counter of ``bgl_stats`` at the fast
corner (+16.7 ps).

``bgl_derotator`` passes with the phase of each decided symbol's centre
sample sent to ingest. Its worst paths were not recorded before its run
folder was removed.

The reduced RS decoder (``PARITY_CAPACITY=14``, three ``fakeregfile_128x64``)
passes. Its worst setup path at both corners runs from the ``cw_i`` port into
``u_syndrome.first_location_q``. Its worst hold path at the fast corner runs
from the syndrome stage's buffer output (``u_syndrome.syn_buf_data_o``) into
the write data of a register-file macro, at +21.7 ps. The first layout that
finished (``2eacd34``) missed fast-corner hold on that path by 1.5 ps after
detailed routing, so ``syn/config.mk`` gives this unit a hold margin of 20 ps
(``HOLD_SLACK_MARGIN``) for the repairs before routing. Two earlier runs
ended in detailed routing while the machine's memory was taken, with no
report, and do not count as attempts.

Not laid out
~~~~~~~~~~~~

Every unit has a finished layout. Two layouts of the reduced filter rail were
stopped in detailed routing to make room for the units changed with it before
the third finished, and those are not attempts.

``make pnr`` with no ``UNIT`` runs every unit in the order of the table, the
deinterleaver second and the others about smallest first, and fails while any
of them has no result.

``bgl_freq_search`` (93,387 cells) is not laid out whole, because it is far
past the 45,000 cells that fit in memory beside a second layout on a 24 GB
machine. It is laid out as its four parts instead, the power stage, the FFT,
the accumulator and the search control ``bgl_search_ctrl``, which marks the
frames and tells the accumulator which bins to keep. The power stage and the
control have finished layouts, and the FFT and the accumulator have none.
Each part is timed in layout to its own ports with the port delays of the
SDC, so the wires between the parts and the paths that cross two of them are
timed only before layout (``make synth`` of ``bgl_freq_search``).

Gate-level checks
-----------------

Two make targets check the netlist of ``syn/synth.sh bgl_bdm``, the whole
single-path build. Both take ``GATE_NETLIST``, by default
``build/synth/bgl_bdm/bgl_bdm.v``, and fail when it is missing. Every
simulator process runs under an address-space limit of ``GATE_MEMORY`` bytes
(``prlimit``, 9 GB by default), so a netlist too large for the machine stops
with an error instead of taking the memory of other jobs. The macros are
simulated with the models in ``dv/gate``, which follow the pins of the
Liberty files: ``fakeram7_2048x39`` is one port with no write mask, and
``fakeregfile_128x64`` has one read and one write port with a bit mask. Their
read data holds while no read is made, as in the behavioural branch of
``bgl_ram_sp`` and ``bgl_ram_1r1w``.

- ``make gate-sim`` runs one top-level test (``stream_dense`` of
  ``dv/tests/top/bdm_cases.py`` by default, or ``GATE_TEST``), a cold start
  and four frames decoded end to end from samples. The test runs twice with
  the same seed and stimulus, first on the ordinary ``top`` build of the RTL
  and then on the netlist in Verilator. Each run is scored against the model
  by the test, and the output beats of the two runs are then compared (see
  Comparison with the RTL). Verilator cannot run the UDP tables of the ASAP7
  cell models, so
  ``dv/gate/inline_cells.py`` first replaces every standard cell by its
  Liberty function on the nets of the instance: a gate becomes one
  continuous assignment and a flop one always block. The functions and flop
  groups are read from the RVT SS Liberty files by
  ``dv/gate/liberty_cells.py``. The macros stay instances. The netlist module
  is renamed ``bgl_bdm_cells`` and placed in a ``bgl_bdm`` that has the ports
  alone, because the top-level bench makes every signal of ``bgl_bdm``
  public, and in a flat netlist that is every net.
- ``make gate-reset`` runs ``dv/gate/bgl_reset_bench.sv`` on the netlist in
  Icarus with the ASAP7 cell models (``*RVT*.v`` and ``empty.v``), in which
  every flop starts unknown. The clock runs for four cycles, reset is held for
  16 cycles and released, and every control output (sample ``tready``, data
  and report ``tvalid``, the five AXI4-Lite ready and valid outputs, ``bresp``,
  ``rresp`` and ``irq_o``) must be 0 or 1 from the last reset cycle for 512
  cycles. A data output (``tdata``, ``tuser`` and ``tlast`` of both streams,
  and ``rdata``) must be known whenever its valid is asserted. Before the run
  the target reads the output ports of ``bgl_bdm`` in the netlist and fails
  if the bench does not check one of them. It also fails on a port whose
  width differs from the bench's, on an Icarus error, and on a run that has
  not finished after ``GATE_RESET_SECONDS`` (5,400 s).

We tried the reset target on hand-written stand-ins for ``bgl_bdm``. It
passes with every output known, and it fails with an unknown ``irq_o``, with
an unknown ``rresp`` bit, with unknown report data while its ``tvalid`` is
asserted, with an extra output port, with a two-bit sample ``tvalid``, with a
truncated netlist and with no netlist. The cell models were earlier run in
Icarus on the routed netlist of ``bgl_acq_ctrl``: with reset none of its 25
outputs was unknown in 200 cycles, and without reset they stayed unknown, so
the models start from X as intended.

Comparison with the RTL
~~~~~~~~~~~~~~~~~~~~~~~

When ``BGL_BEAT_RECORD`` names a file, the top-level bench writes every
handshake of ``m_axis_data`` and ``m_axis_report`` to it, one JSON line per
beat with the stream, ``tdata``, ``tuser`` (none on the report stream),
``tlast`` and the simulated time. The handshake is sampled at the rising edge
in the same way as the bench's AXI4-Stream sinks sample it. A value with
unknown bits would be written as its bit string. ``dv/gate/test_gate.py``
sets the variable for both runs, so the records are
``build/gate/beats_<test>_rtl.jsonl`` and ``build/gate/beats_<test>_netlist.jsonl``.
Each record is deleted before its run. The two records are compared stream by
stream, in order:

- ``tdata``, ``tuser`` and ``tlast`` of every beat must be equal. The time is
  kept for the message and not compared.
- The first differing beat of each stream is named with its index and both
  values. A beat that one side lacks is shown as "no beat".
- Both sides must have the same number of beats on each stream.
- A record that is missing, has a line that cannot be read, or has no beat on
  one of the streams fails the target. A test with no output on a stream
  (the register tests, for example) therefore cannot serve as ``GATE_TEST``.

The RTL runs first, so a missing or empty RTL record fails before the
netlist is read. A netlist run that fails its scoreboard is still compared,
and the failure gives both results. The target still fails at once, before
any build, when the netlist or ``FLOW_HOME`` is missing. A ``BGL_BEAT_RECORD``
set by the caller is cleared, because the cocotb runner lets the caller's
environment override the variables that it passes to the simulator, and both
runs would then write one file.

The netlist side has not been run with the comparison. We tested the
comparison on ``029413f`` with the RTL on both sides (``test_gate_top`` with a
second RTL run in place of the netlist run, from a temporary test outside the
tree). Two RTL runs of ``stream_dense`` passed with 690 data beats and 60
report beats equal. One bit changed in one field of one beat (data
``tdata``, ``tuser`` and ``tlast``, report ``tdata`` and ``tlast``) failed
each time and named that beat. A record with its last three lines removed,
cut inside its last line, empty, holding data beats only, or missing on
either side failed, and so did a stand-in netlist run that stopped after 180
data beats. Changing only the time of a beat passed. With no netlist the
target stopped before any build.

Memory of the Verilator build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Flattening the netlist with Yosys after ``read_liberty -ignore_miss_func``
was stopped at 12.5 GB while Verilator was still elaborating. We then measured
three ways of giving Verilator the cells on two unit netlists of
``syn/synth.sh``, made from this tree. Each row is ``verilator --cc`` with
``-O2 --x-assign unique --x-initial unique`` as in the benches. The rows of one
module per cell were run with and without ``--assert --timing``, which made no
difference. The memory is the largest resident set from ``/usr/bin/time -v``
(MiB), on a machine at a load of 10 to 25.

==================  ======  ==========================================  ========  =========
Netlist             Cells   Cells given to Verilator                    Memory    Verilator
                                                                        (MiB)     time (s)
==================  ======  ==========================================  ========  =========
``bgl_acq_ctrl``    2,952   one module per cell, from Liberty           72        4
``bgl_acq_ctrl``    2,952   inlined (``inline_cells.py``)               43        2
``bgl_demapper``    21,178  flattened by Yosys from Liberty             515       47
``bgl_demapper``    21,178  one module per cell, from Liberty           337       32
``bgl_demapper``    21,178  the same with ``-fno-dfg``                  336       31
``bgl_demapper``    21,178  the same with ``-fno-inline``               437       30
``bgl_demapper``    21,178  the same with ``-O0``                       498       37
``bgl_demapper``    21,178  inlined (``inline_cells.py``)               160       21
==================  ======  ==========================================  ========  =========

The inlined netlist grows by about 6.6 KiB per cell, and each cell is one
statement with no ports. The whole netlists took 3,145 MiB (472,541 cells)
and 3,203 MiB (481,766 cells) in Verilator. A first build of the whole
netlist with every net public reached 4,401 MiB and wrote a symbol table of
75 MB, which is why the netlist module is held in a ``bgl_bdm`` of ports
alone. Turning off the DFG optimization or the module
inlining of Verilator saved nothing. The C++ compile of the inlined
``bgl_demapper`` took 100 s with two make jobs, at most 240 MiB per compiler
process.

The inliner was compared with Yosys's own reading of the same Liberty files
(``equiv_make``, ``equiv_simple`` and ``equiv_induct`` after ``async2sync``,
so the asynchronous set and reset are compared as synchronous). A netlist
with one instance of each of the 186 modelled cells and the netlist of
``bgl_acq_ctrl`` both proved equal. This comparison was run by hand and is not
a make target.

Results
~~~~~~~

The checks were run on the whole single-path netlists of three commits. The
netlist of ``6985a02`` has 481,766 cells and +575.9 ps of worst slack, and
was checked with the benches and tests of ``6985a02``. The netlist of ``c6fd274`` has 472,541
cells, and its RTL differs from that of ``6985a02`` in 22 files, so its rows
check that netlist against the tests of the later tree. The times of those
two commits are wall clock on a machine shared with two layouts, a reacquisition campaign and other
builds, at a load of about 23 on eight cores. Memory is the largest resident
set of one process.

=====================  ===========  ==========================================  ==========  ========
Target                 Netlist      Result                                      Wall time   Memory
                                                                                            (GiB)
=====================  ===========  ==========================================  ==========  ========
``make gate-reset``    ``6985a02``  passes, every output known from the last    3 min 46 s  5.0
                                    reset cycle for 512 cycles
``make gate-sim``      ``6985a02``  ``stream_dense`` passes                     39 min      3.1
``make gate-reset``    ``c6fd274``  passes, every output known from the last    8 min 53 s  4.9
                                    reset cycle for 512 cycles
``make gate-sim``      ``c6fd274``  ``stream_dense`` passes                     55 min      3.1
``make gate-reset``    ``59148be``  passes, every output known from the last    3 min 7 s   not
                                    reset cycle for 512 cycles                              recorded
``make gate-sim``      ``59148be``  ``stream_dense`` passes, the 750 output     17.5 min    not
                                    beats of the netlist equal to the RTL's                 recorded
``make gate-reset``    ``4607a19``  passes, every output known from the last    about 3     not
                                    reset cycle for 512 cycles                  min         recorded
``make gate-sim``      ``4607a19``  ``stream_dense`` passes, the 750 output     about 15    not
                                    beats of the netlist equal to the RTL's     min         recorded
=====================  ===========  ==========================================  ==========  ========

On ``4607a19``, the present RTL, both targets ran through make on the clone
that ``make synth`` ran in, with its own netlist, benches and tests, beside a
``make reacquisition`` run and a layout. The test stage of ``make gate-sim``
took 776 s, and the netlist gave the same 750 output beats as the RTL.

On ``59148be`` both targets ran through make on a clone of that commit, with
its own netlist, benches and tests, while two layouts and several
simulations shared the machine. ``make gate-sim`` ran the test on the RTL and
on the netlist, and the two runs gave the same 750 output beats.

On ``6985a02``, ``make gate-sim`` was run whole from a clone of the tree with
``GATE_NETLIST`` set to the netlist of ``6985a02``. It passed in 38 minutes
58 seconds of wall time at a peak of 3.2 GB, most of it the Verilator build
and the C++ compile, which takes about 35 minutes with two make jobs.
``stream_dense`` ran 104,552.5 ns of simulated time (about 41,800 cycles) in
96 s. The frames the netlist delivered were scored against the model by the
test, not compared with an RTL run of the same stimulus.

On ``c6fd274`` the model built by ``make gate-sim`` was run once more through
the cocotb runner outside make, with the same test, seed and arguments,
because the simulator could not import the test module in the first run
(its folder was not on the path, which ``dv/gate/test_gate.py`` now sets).
``stream_dense`` passed: 41,764 cycles of samples, a cold start and the strict
frames after the lock allowance decoded and scored against the model, with
the reports and decoder counters checked. The row gives the build of the
failed run (Verilator 553 s at a peak of 3,145 MiB, then 43 minutes of C++
with two make jobs) and the 141 s run. The simulation itself took 292 MiB.

Verilator is two-state, so unknown values are checked by ``make gate-reset``
only. The two targets use different cell models: ``make gate-sim`` the
Liberty functions of the slow corner, and ``make gate-reset`` the typical
Verilog models of the cells.

Not run
-------

- ``bgl_matched_filter``, ``bgl_demod_path`` and the other sub-blocks were not
  run as tops of their own. They are inside the whole build.
- Hold, the fast corner, recovery and removal are checked in layout only.
- The run of ``make gate-sim`` that passed on ``c6fd274`` was made outside
  make (see Gate-level checks).
- ``make gate-reset`` and ``make gate-sim`` run on the single-path netlist
  only. The diversity netlist of ``4607a19`` was synthesized and timed but not
  simulated.
