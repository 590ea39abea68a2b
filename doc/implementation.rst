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

The full top holds about 1.3 million cells, so it is laid out unit by unit.
``make pnr`` takes each child of ``tmc_top`` in turn (``tmc_axi_rd``,
``tmc_axi_wr``, ``tmc_sched``, ``tmc_ctl``, ``tmc_clane`` and ``tmc_dlane``),
synthesizes it alone with its units kept, and places and routes the netlist
with the stock OpenROAD-flow-scripts for the asap7 platform. The flow's own
synthesis is skipped. Every unit is taken whole, with the RAM macros of its
wrappers placed by the flow. ``make pnr-UNIT`` runs one unit. The runs take
four threads each and go one after another, and they are not part of CI.

All units share ``syn/config.mk`` and ``syn/tmc_top.sdc``. ``syn/macros.mk``
lists the macros, whose LEF and Liberty are added to the platform's. The
settings that differ from the platform's defaults follow.

=========================  ========================================  ===============================================
Setting                    Value                                     Reason
=========================  ========================================  ===============================================
``CORNERS``                ``WC BC``                                 setup at the slow corner, hold at the fast one
``WC_LIB_FILES``           NLDM cells of WC and the macros           the macros have one Liberty view
``BC_LIB_FILES``           NLDM cells of BC and the macros           the macros have one Liberty view
``CORE_UTILIZATION``       40%, and 30% in the lanes                 room for repair, and for the lanes' macro halos
``PLACE_DENSITY``          0.55
``MACRO_PLACE_HALO``       20 µm to the sides, 2 µm above and below  room for the wires into the macro pins
``PLACE_PINS_ARGS``        every track, in ``tmc_axi_wr`` alone      about 3,600 pins
``GDS_ALLOW_EMPTY``        ``fake.*``                                the fake macros have no layout view
``HOLD_SLACK_MARGIN``      20 ps
``PRE_CTS_TCL``            ``syn/time_reset.tcl``                    times the reset from clock tree synthesis on
``POST_FINAL_REPORT_TCL``  ``syn/signoff.tcl``                       writes the figures of the table below
=========================  ========================================  ===============================================

The reset exception of the constraint file is removed at the start of clock
tree synthesis, so placement times the data pins only and every later step
times the reset like any other input. The constraint file that each routed
unit ends with (``6_final.sdc``) holds no exception.

After routing and extraction, ``syn/signoff.tcl`` writes the worst setup
slack at WC, the worst hold slack at BC and the count of unrouted nets (nets
of two or more pins without a wire). ``syn/pnr_report.py`` reads these, the
flow's final metrics and the router's DRC report, and prints one row per unit
(``make pnr-report``). It also checks that every port except the clock has
a minimum and a maximum delay in the final constraints. A missing report or
a line it cannot read fails it, and so does a unit that misses a limit.

Sign-off limits for each unit are every net routed, no router DRC violation,
no negative setup slack at WC and no negative hold slack at BC, at 2,353 ps.

The first four rows were printed by ``make pnr-report``, from the RTL of
commit 093f483. The lanes were not routed, and their rows give the router's
count from the attempts below.

==============  ======  ==========  ===========  =============  ============  =====  ========  ======
Unit             Cells  Area (µm²)  Utilization  WC setup (ps)  BC hold (ps)    DRC  Unrouted  Result
==============  ======  ==========  ===========  =============  ============  =====  ========  ======
``tmc_axi_rd``   6,551         776          51%            931            30      0         0  met
``tmc_axi_wr``  11,309       1,311          53%            878            28      0         0  met
``tmc_sched``   75,462       9,173          49%             73            31      0         0  met
``tmc_ctl``     41,293       5,777          46%            241            32      0         0  met
``tmc_clane``       --          --           --             --            --  4,493        --  missed
``tmc_dlane``       --          --           --             --            --  3,194        --  missed
==============  ======  ==========  ===========  =============  ============  =====  ========  ======

Cells are placed instances without fill, counting tap cells, buffers and
macros. Area is that of these cells and utilization that of the core.

Each row comes from the settings of ``syn/config.mk`` as committed, with
two exceptions that change nothing in the unit concerned. ``tmc_axi_rd`` was
laid out just before the RAM wrappers were mapped to macros, and
``tmc_axi_wr`` with a 10 µm macro halo, which has no effect on a unit
without macros. ``tmc_clane`` and ``tmc_dlane`` missed, as described below.

The lanes hold more than 30 register-file macros each (``fakeregfile_128x64`` in
the hash tables of ``tmc_clane`` and the output buffers of ``tmc_dlane``),
each with about 210 pins on metal 4 along one 34 µm side. Timing was not
their problem. Wires into these pins were.

=============  =======  ==================  ===========  ==================  ================================  ==========================================================
Unit           Attempt  Macro halo          Utilization  Unit pins           WC setup after global route (ps)  Router result
=============  =======  ==================  ===========  ==================  ================================  ==========================================================
``tmc_clane``        1  2 µm                40%          every track                                      566  about 2,650 violations after 9 of 64 rounds, stopped
``tmc_clane``        2  10 µm               40%          every track                                      559  4,493 violations and unrouted nets, given up by the router
``tmc_dlane``        1  10 µm               40%          every second track                                77  3,194 violations after 5 rounds, stopped
``tmc_dlane``        2  20 µm to the sides  30%          every second track                                13  4,322 violations after 3 rounds, stopped
=============  =======  ==================  ===========  ==================  ================================  ==========================================================

In every attempt about nine in ten violations were on metal 4, within 3 µm
of the pin side of a ``fakeregfile_128x64`` macro. Most are spacing faults
to fixed shapes, between the wire ends on the pins and the macro's metal 4
blockage, which starts 0.1 µm inside its edge. They run along the whole pin
side of nearly every such macro. In the first attempt at ``tmc_dlane``
these macros stood 10 µm apart, and the macros whose pins faced the die edge
had no faults. The second attempt gave every pin side a channel of at least
20 µm, and the faults stayed. The ``fakeregfile_64x64`` macros of
``tmc_dlane`` and ``tmc_ctl``, whose pins lie at a closer pitch, had none
or one each. The 64 write-mask pins of every register-file macro are tied
to one constant net. The DRC report of the second attempt at ``tmc_clane``
was lost to a later run, and its log shows the same layer and names the
pins as the cause.

No timing path failed in any attempt, so no path is listed. The lanes'
global-route slacks are estimates, and no figure of these layouts counts as
a result.

The runs took four threads each on a shared machine with a load of 30 to
50. ``tmc_axi_wr`` took 3.5 minutes, ``tmc_ctl`` 4.6 minutes and
``tmc_sched`` 6 minutes, synthesis included. The second attempt at
``tmc_clane`` took 24 minutes.

Equivalence
-----------

``make equiv`` (also the last step of ``make pnr``) proves each routed unit
netlist (``6_final.v``, without fill and tap cells) equal to its RTL. The
reference is the RTL of the unit read as a flat design with the macros as
boxes, so the macros are compared at their pins. The proof is one-way
(the netlist may take the place of the RTL), with registers free to be
merged or moved and the RTL's reset state taken as it serves. Only a proof
passes. A difference, a time-out or an undecided check fails the target.

==============  ======  ==========  =================
Unit            Macros  Result      Time
==============  ======  ==========  =================
``tmc_axi_rd``       0  equivalent  10 s, two threads
``tmc_axi_wr``       0  equivalent  17 s
``tmc_sched``        0  equivalent  74 s
``tmc_ctl``          4  equivalent  39 s
``tmc_clane``       --  not run     no routed netlist
``tmc_dlane``       --  not run     no routed netlist
==============  ======  ==========  =================

Each proof ran on the routed netlist of the layout in the table above, with
four threads unless noted. A netlist with one AND gate changed to an OR gate
was found not equivalent.

Gate level
----------

The netlist of ``make synth`` (the whole top, 1,296,604 cells and the RAM
macros, from the RTL of commit 093f483) runs in the simulator with the asap7 cell models of the flow and
without timing, from unknown register values. The macros run on their RTL
models in ``rtl/macros``.

``make gate-reset`` runs ``dv/gate/tb_gate_reset.sv``. It holds the reset
for 16 cycles with every valid and ready input low and every payload input
unknown, and then checks for 256 cycles that no control output is unknown
(``o_axi_arvalid``, ``o_axi_rready``, ``o_axi_awvalid``, ``o_axi_wvalid``,
``o_axi_bready``, ``o_pready``, ``o_pslverr``, ``o_irq`` and ``o_irq_err``).
The same check is made in the last reset cycle. A copy of the testbench that
never asserts the reset fails it, on the RTL and on the netlist.

``make gate-smoke`` runs the top-level test ``top_smoke`` with both
instances of the testbench built from the netlist. Note that this test
compresses one page in byte mode and decompresses one page, so word mode is
not part of it. ``make gate-top-verify GATE_SEED=10`` runs ``top_verify``
on the netlist, which adds word-mode compressions and the verify
decompressions. Any other top-level test runs as ``make gate-top-NAME``.

=====================================  =======================  ======  =======  ======
Target                                 Test                     Result  Time     Memory
=====================================  =======================  ======  =======  ======
``make gate-reset``                    ``tb_gate_reset``        passed  55 s     1.9 GB
``make gate-smoke``                    ``top_smoke``, seed 1    passed  2.7 min  3.0 GB
``make gate-top-verify GATE_SEED=10``  ``top_verify``, seed 10  passed  3.4 min  3.1 GB
=====================================  =======================  ======  =======  ======

Times include the build of the netlist in the simulator, on the shared
machine.

Not run
-------

The following steps were not run, and no figure above depends on them:

- a routed layout of ``tmc_clane`` and ``tmc_dlane``, and so their
  equivalence checks;
- layout of the whole top in one run, so paths between units are timed only
  by the synthesis of the top;
- gate-level runs of the routed netlists, and any run with cell delays;
- top-level tests other than ``top_smoke`` and ``top_verify`` on the netlist;
- an equivalence check of the whole top;
- DRC beyond the router's own checks, and LVS;
- the LVT and SLVT libraries.
