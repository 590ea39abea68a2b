Implementation
==============

The block is built for one clock, ``i_clk`` at 425 MHz (2,353 ps), in the
ASAP7 PDK. Synthesis maps the RTL onto the slow-corner (SS) NLDM libraries of
the asap7sc7p5t cells with the regular threshold voltage (RVT), and all
timing figures below are taken at that corner. One constraint file,
``syn/tmc_top.sdc``, serves the whole top and each unit synthesized alone,
because each unit names its clock ``i_clk`` and its reset ``i_rst_n``. The
synthesis script, its make include and the tool versions are kept in
``tools/`` (see ``tools/README.rst``).

Constraints
-----------

ASAP7 libraries count time in picoseconds and capacitance in femtofarads, and
the constraint file uses the same units.

=========================  ======================  ===============================
Constraint                 Value                   Ports
=========================  ======================  ===============================
Clock ``core_clk``         2,353 ps                ``i_clk``
Input delay, maximum       471 ps (20% of cycle)   every input except ``i_clk``
Input delay, minimum       47 ps (2% of cycle)     every input except ``i_clk``
Output delay, maximum      471 ps (20% of cycle)   every output
Output delay, minimum      24 ps (1% of cycle)     every output
Input drive                ``BUFx2_ASAP7_75t_R``   every input except ``i_clk``
Output load                2 fF                    every output
=========================  ======================  ===============================

The AXI fabric and the APB bridge are given 20% of the cycle on each side of
the block. A unit synthesized alone gets the same budget at its own ports as
a stand-in for its neighbours. Paths between units are therefore checked
again when the whole top is synthesized.

There is one timing exception. The paths from ``i_rst_n`` are false before
clock tree synthesis, because the synchronous reset reaches every register
(about 210,000 in the full top) over one net that has no buffer tree until the
resizer builds one after placement. Timed earlier, that net would set the
worst slack of each unit and hide the real paths. The layout flow removes
the exception at the start of clock tree synthesis (``syn/time_reset.tcl``),
so the reset is timed like any other input from then on. There are no
multicycle paths and no other false paths.

Synthesis does not time hold. The minimum delays are there for hold repair
and sign-off in the layout flow.

Synthesis
---------

The libraries are the AO, INVBUF, OA, SEQ and SIMPLE groups of the SS corner,
RVT only. The script can take the LVT or SLVT groups instead, but no run has
used them. The same cells are excluded as in the platform flow: the cells of
fractional drive strength (``*x1p*``, ``*xp*``), the scan flip-flops
(``SDF*``) and the clock gates (``ICG*``). Registers keep the polarity of the
RTL, so that no flip-flop holds the complement of its register and the
netlist can be proved equal to the RTL.

The units listed in the make include keep their borders in every run. A flat
build of ``tmc_dlane`` missed the clock by 1.8 ns, with the CRC trees of
``tmc_dcrc`` built as long chains, while the same lane with its units kept met
the clock. Kept borders also name each path after its RTL instances.

Both RAM wrappers, ``tmc_ram_sp`` and ``tmc_ram_1r1w``, are black boxes.
Each instance of them holds more than 4,096 bits, and the wrappers do not yet
map their arrays to macros. The platform has no macro of the page buffer
organization (128 x 576). Synthesis has no timing model for a black box, so
it takes the box outputs as valid at 40% of the cycle and the box inputs as
due at 60%. The clock-to-output time of a macro is about 220 ps, so read
paths are timed pessimistically until real macros are used. Areas exclude the
RAMs. An array over 4,096 bits outside the wrappers is refused by synthesis.

=============================  ================================================
Target                         Result
=============================  ================================================
``make synth``                 whole top, in ``build/synth/tmc_top/``
``make -j3 synth-units``       every unit alone, one thread each, with the
                               table in ``build/synth/units-balanced/``
``make -j3 synth-units``       every unit built for its least period, in
``SYNTH_GOAL=speed``           ``build/synth/units-speed/``
=============================  ================================================

``SYNTH_THREADS`` sets the threads of ``make synth`` (3 by default).
``SYNTH_MEMORY_MAX_BITS`` raises the limit on flop arrays. It only serves to
time a unit whose large array still waits for its RAM wrapper, and such a
netlist must not go to layout. Each run leaves the netlist, the area by cell,
the five worst paths and the 200 worst endpoints beside its table.

The slack is given in two ways. The estimate is the synthesis model of the
layout, with placement wires, a clock tree and buffers at the ports, and it
is the figure that synthesis closes against. The fan-out slack times the same
netlist with wire loads by fan-out and an ideal clock. It is more pessimistic
and serves to rank paths. A build at the clock spends spare time on area, so a
unit that meets the clock shows little slack even when its logic is shallow.
The least period of a build for speed shows the real margin. In that build
the port budgets shrink with the period and the guessed RAM times do not
limit it, so the least period is a bound for the logic of the unit alone.

Results
-------

Every unit was synthesized alone from a copy of the RTL taken at commit
03a006b together with the uncommitted changes of that moment. The cells,
areas and slacks come from ``make -j3 synth-units``, and the least periods
from ``make -j3 synth-units SYNTH_GOAL=speed`` on the same copy.

Every unit except ``tmc_dlane`` met the clock alone in that run. The lane's
parser, segment queue and copy engine were restructured afterwards, and
``tmc_dlane`` alone then met the clock with 57 ps to spare by the estimate
(one unit of ``make synth-units``). On the final RTL, ``make synth`` of the
whole top misses the clock by 25 ps by the estimate; its worst paths run from
the compression lane's packer to the write engine and through the
dispatcher's lane reservation. The table below is from the earlier run.

In the earlier run, every unit except ``tmc_dlane`` met the clock alone. In ``tmc_dlane`` the
path from an output buffer RAM through the SECDED decoder to ``o_err_valid``
fails by 232 ps. It starts at the guessed RAM output time of about 0.9 ns and
would meet the clock with a macro that has a clock-to-output time of 220 ps.

The least period of ``tmc_cmf`` is set by the clock pin of a RAM box, which
synthesis times like a data input. Its deepest logic path ends about 50 ps
earlier.

===================  =======  ==========  ==========  ==================  =================
Unit                   Cells  Area (µm²)  Slack (ps)  Fan-out slack (ps)  Least period (ps)
===================  =======  ==========  ==========  ==================  =================
``tmc_axi_rd``         4,361         615         791                 636                610
``tmc_axi_wr``         6,875         994         486                 357                716
``tmc_ctl``           32,346       4,209          25                -146              1,025
``tmc_sched``         55,029       7,501          31                -232              1,893
``tmc_clane``        148,875      21,826          12                  30                872
``tmc_dlane``        150,064      19,743        -232                -198              1,467
``tmc_regs``             524          70         918                 954                596
``tmc_queue_mgr``     21,289       2,790          27                  30                931
``tmc_desc_fetch``     8,519       1,023           8                -191                917
``tmc_cpl_writer``     2,665         368         440                 387                645
``tmc_dispatch``       1,920         224          17                -125              1,199
``tmc_job_table``     44,278       6,088          43                -171              1,044
``tmc_ras``            9,121       1,212           2                -182              1,170
``tmc_cmf``           78,510      11,757          48                 107              1,471
``tmc_cmf_pbuf``      11,845       1,710          16                 593                827
``tmc_cmf_hash``      24,384       4,280           2                 167                828
``tmc_cmf_scan``       9,920       1,471          77                 255                647
``tmc_cmf_select``     2,024         313         477                 340                555
``tmc_cmf_extend``    10,711       1,452         664                 421                651
``tmc_cmf_measure``   16,167       2,416          24                   5                859
``tmc_cenc``          29,037       4,120         381                 426                696
``tmc_clane_pack``    32,323       4,581          33                 226                696
``tmc_classify``       2,464         375         784               1,018                515
``tmc_dparse``        17,510       2,138           0                 -35              1,199
``tmc_dcopy``         71,057       9,021          91                  31                984
``tmc_dibuf``          2,712         362          74                 -36                602
``tmc_dobuf``         12,363       1,597          23                none                853
``tmc_dcrc``           6,613       1,020         455                 599                698
``tmc_dwrite``        15,144       2,213          20                  93                835
``tmc_dsegq``         20,646       3,000         243                 500                533
===================  =======  ==========  ==========  ==================  =================

The whole top was synthesized with ``make synth`` from the same copy. It
misses the clock. The failing paths cross unit borders, where each unit alone
had been given 20% of the cycle, or start at a RAM, whose output time is a
guess.

===========  =========  ==========  ==========  ==================
Design           Cells  Area (µm²)  Slack (ps)  Fan-out slack (ps)
===========  =========  ==========  ==========  ==================
``tmc_top``  1,304,005     180,983        -150                -416
===========  =========  ==========  ==========  ==================

The run took 3.6 minutes on three threads. The slack of the top is the
estimate for the whole design. The worst paths follow.

=========================================================  ==========  ====================================================================
Path                                                       Slack (ps)  Logic on the path
=========================================================  ==========  ====================================================================
``i_penable`` to ``u_sched/u_ras`` ``log_mem_r``                 -150  register decode in ``tmc_ctl``, log pop and log shift in ``tmc_ras``
``g_clane[*]`` ``u_pack`` ``w_r`` to ``o_wr_w``                   -30  none in the lane, the write engine needs the beat early
``g_dlane[*]`` ``o_err_valid`` to ``u_sched/u_job_table``         -18  SECDED decode in the lane, from a guessed RAM output time
``g_dlane[*]`` ``u_dwrite`` ``job_r`` to ``o_wr_aw``               -8  none in the lane, the write engine needs the request early
=========================================================  ==========  ====================================================================

The first path is the latest of the whole design and carries the
whole-design slack. The other slacks are those of the estimate per module.
With fan-out wires, 176 of the 200 worst endpoints of the top are in the
parsers of the decompression lanes (``u_dparse`` ``win_r`` and ``avail_r``,
worst -416 ps) and 24 are in ``u_sched/u_ras`` ``log_mem_r``.

Layout
------

``syn/config.mk`` holds the OpenROAD-flow-scripts settings for the asap7
platform. It takes the top or any unit as ``DESIGN_NAME`` and uses the same
constraint file. The slow (WC) and fast (BC) corners are both timed, with the
NLDM libraries of each corner. Synthesis and layout keep the hierarchy. The
core is placed at 40% utilization, with a 2 µm halo round each macro. Hold is
repaired to a margin of 20 ps. The full top holds about 1.3 million cells, far
above what the flow lays out in one run, so layout is planned unit by unit. A
unit that contains a RAM wrapper can only be laid out once the wrappers map
to macros.

``tmc_axi_rd``, which contains no RAM, was laid out once with these settings
from its synthesized netlist of an earlier copy (commit 0e0a3b9), outside
the make targets. The reset exception was dropped at clock tree synthesis as
intended, and the routed block meets both corners.

=========================  ==============
Figure                     ``tmc_axi_rd``
=========================  ==============
Instances, with fill       12,996
Cell area, without fill    776 µm²
Core utilization           51%
Setup slack, WC            931 ps
Hold slack, BC             30 ps
Router DRC violations      0
Antenna violations         0
Run time, three threads    2.2 min
=========================  ==============

Not run
-------

The following steps were not run, and no figure above depends on them:

- layout of the top and of every unit except ``tmc_axi_rd``;
- hold timing and the fast corner outside that one layout;
- equivalence of a netlist with the RTL;
- the LVT and SLVT libraries;
- RAM macros, which the wrappers do not map yet.
