Implementation
==============

The block is built for one clock, ``i_clk`` at 425 MHz (2,353 ps), in the
ASAP7 PDK. Synthesis maps the RTL onto the slow-corner (SS) NLDM libraries of
the asap7sc7p5t cells with the regular threshold voltage (RVT), and all
synthesis timing figures below are taken at that corner. One constraint file,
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
Setup uncertainty          50 ps                   every path of ``core_clk``
Input delay, maximum       471 ps (20% of cycle)   every input except ``i_clk``
Input delay, minimum       47 ps (2% of cycle)     every input except ``i_clk``
Output delay, maximum      471 ps (20% of cycle)   every output
Output delay, minimum      -24 ps (1% of cycle)    every output
Input drive                ``BUFx2_ASAP7_75t_R``   every input except ``i_clk``
Output load                2 fF                    every output
=========================  ======================  ===============================

The AXI fabric and the APB bridge are given 20% of the cycle on each side of
the block. A unit synthesized alone gets the same budget at its own ports as
a stand-in for its neighbours. Paths between units are therefore checked
again when the whole top is synthesized.

There is one timing exception. The paths from ``i_rst_n`` are false before
clock tree synthesis, because the synchronous reset reaches every register
(about 228,000 in the full top) over one net that has no buffer tree until the
resizer builds one after placement. Timed earlier, that net would set the
worst slack of each unit and hide the real paths. The layout flow removes
the exception at the start of clock tree synthesis (``syn/time_reset.tcl``),
so the reset is timed like any other input from then on. There are no
multicycle paths and no other false paths.

Every setup check holds back 50 ps of the cycle as clock uncertainty, so a
path meets the clock only if it arrives 50 ps before the setup time of its
endpoint. Synthesis keeps no margin of its own and gives any spare time back
as area, so without it the deepest paths of the top ended within a few ps of
the edge in every build, and a change elsewhere could tip them over. The
layout flow reads the same file, so every unit is placed, repaired and signed
off against the tighter check. Hold checks have no uncertainty.

The minimum output delay is the hold time of the receivers taken negative,
so an output must hold its value until 24 ps after the edge. Synthesis does
not time hold. The minimum delays are there for hold repair and sign-off in
the layout flow.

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

The RAM macros are read from their Liberty files, so read and write paths
at a macro are timed with its own clock-to-output and setup times. Their
simulation models are left out of the sources that synthesis reads. An array
over 4,096 bits outside the wrappers is refused by synthesis.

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
the port budgets shrink with the period, so the least period is a bound for
the logic of the unit alone.

Border registers
----------------

The whole top met the clock only after registers were added where a path
crossed from one unit into the deep logic of another, or where one unit's
handshake waited on a long decision. Most of them add a cycle on their
path, and the throughput and latency tests still meet their targets.

=====================================  ===================================================
Place                                  Register
=====================================  ===================================================
Lanes to the write engine              one-entry AW and W registers per lane in
                                       ``tmc_top``; a burst held there keeps its job busy
Lanes to the read engine               one-entry request register per lane in ``tmc_top``
Read beats to the decompression lanes  a pipeline register in ``tmc_top``
Decompression lane to the job table    the error report, in ``tmc_dlane``
Lane reports to the scheduler          done and error reports of every lane, in
                                       ``tmc_top``
Job table inputs                       lane reports and B errors decoded to job slots
Dispatcher                             blocked 16 KB heads, picks and pops behind the
                                       lane reservation
Descriptor fetcher                     burst lengths before the queue pick; the ring
                                       base read after it
Error log                              each event's rank before the capture register
Compression packer                     room and push checks loaded with each chunk
Decompression ECC count                the corrected-error pulses, in ``tmc_top``
=====================================  ===================================================

The valid of the read beat register in ``tmc_top`` is held inverted
(``dlane_beat_valid_n_r``). The flip-flops of the library have an inverting
output only, and synthesis keeps the polarity of every register, so a
register that drives a port directly is followed by an inverter. Held
inverted, the valid reaches the lane inputs straight from the flip-flops.
The compression lane drives its done report and its write beats from copies
of their registers that hold through their twins, so the flip-flop in front
of each port inverter drives that inverter alone (see Compression lane, Port
copies).

Synthesis results
-----------------

``make synth SYNTH_THREADS=2`` at commit f0934bb, whose copy engine lets the
literals of a waiting far match go, meets the clock with 6 ps to spare after
the 50 ps margin by the estimate, its latest path running in the dispatcher
from ``iss_lane_r[0]`` to ``iss_lane_r[1]``, whose RTL did not change. The
top has 1,859,608 cells (259,375 of them registers) and 622,641 µm² with the
same 1,132 macros. The decompression lane synthesized alone for its layout
(``make pnr-tmc_dlane``) meets the clock with 20 ps to spare after the
margin, on the parser's path from ``win_r`` to ``op_r``, with 248,178 cells
(17,322 of them registers) and 73,090 µm².

``make synth SYNTH_THREADS=1`` at commit d984075, whose decompression lane
takes one segment for each sequence, third and fourth sequences of up to three
literals and four far reads a cycle in a 4 KB job, meets the clock with 4 ps
to spare after the 50 ps margin by the estimate. Its latest path runs in the
match finder of a compression lane, from ``u_cmf`` ``u_hash``
``queue_rd_r[0]`` to ``u_measure`` ``head_need_hi_r[0]``, whose RTL did not
change. The latest path of a decompression lane runs in the parser from
``win_r[96]`` to ``room_above_r`` (6 ps), and the next from ``win_r[204]``
to ``win_r[107]`` (22 ps). The dispatcher path from ``rr_ptr_r[0]`` to
``resv_hold_r`` has 16 ps. The least segment is 0.4 ps, from the compression
packer's ``aw_beats_m1_r[0]`` to the port ``o_wr_aw[12]``, and that of the
decompression lane 4.9 ps, from ``err_r[5]`` to ``o_err[5]``. The top has
1,856,965 cells (259,383 of them registers) and 621,382 µm², which is
268,271 cells and 30,540 µm² more than at commit e2ae441, with the same
1,132 macros. The fan-out slack is -2,576 ps, on the same packer path to
``o_wr_aw[12]``. The decompression lane synthesized alone for its layout
(``make pnr-tmc_dlane``) meets the clock with 8 ps to spare after the margin,
on the parser's path from ``win_r[100]`` to ``room_above_r``, with 247,696
cells (17,324 of them registers) and 72,974 µm², of which the 184 macros
take 42,196 µm².

``make synth`` on three threads at commit e2ae441, whose parser decodes a
whole sequence of 15 to 31 literals in one step and up to four short matches
a step, meets the clock with 5 ps to spare after the 50 ps margin by the
estimate. Its latest path runs inside the parser of a decompression lane,
from ``u_dparse`` ``win_r[4]`` to ``rem_r[8]``, the input left. The next
paths of the lane by the estimate also lie in the parser, from ``win_r[2]``
to ``rem_r[6]`` and from ``room_r[2]`` to ``rem_r[12]`` (10 ps each) and
from ``room_r[2]`` to ``win_r[88]`` (12 ps). The latest path outside the
lanes runs in the scheduler, from the job table's ``ctl_r`` to the
dispatcher's ``iss_lane_r`` (8 ps). The least segment is -9 ps, from the
compression lane's ``done_port_r[90]`` to its port ``o_done[90]``, as at
commit 3606e76, and that of the decompression lane is 0.1 ps, from
``done_r[44]`` to ``o_done[44]``. The top has 1,588,694 cells (250,715 of
them registers) and 590,842 µm², which is 10,349 cells and 1,486 µm² more
than at commit eaf62fe, with the same 1,132 macros. The fan-out slack is
-850 ps, from the copy engine's window to the write data of an output buffer
macro. The decompression lane synthesized alone for its layout (``make
pnr-tmc_dlane``) meets the clock with 6 ps to spare after the margin, on the
path from an output buffer's read row to the copy engine's
``s3_err_dict_r``, with 186,242 cells and 65,470 µm², the same figures as
its own build (see Decompression lane, Timing).

``make synth`` on three threads at commit eaf62fe, whose parser decodes
literal and match extensions in the steps that take the literals, meets the
clock with 19 ps to spare after the 50 ps margin by the estimate. Its latest
path runs inside the parser of a decompression lane, from ``u_dparse``
``win_r[5]`` to ``room_r[9]``, the room left in the page, whose next value
waits on the step's bound checks and its count of bytes made. The next paths
of the lane by the estimate end at the copy engine's ``s3_err_r`` (25 ps,
from an output buffer's read row) and at the segment queue's ``head_r``
(31 ps, from the copy engine's ``op_r``).
The dispatcher path from ``u_sched`` ``u_dispatch`` ``rr_ptr_r[0]`` to
``resv_hold_r``, which set the miss of 9 ps at commit 3606e76 and whose RTL
did not change, is no longer the latest, so it has at least 19 ps to spare.
Its own figure is not known, because the estimate lists only the latest
paths of each kind in each module and no path was timed by hand. The least
segment is -16 ps, from the compression lane's ``err_port_r[4]`` to its port
``o_err[4]``, and that of the decompression lane is 4 ps, from ``err_r[5]``
to ``o_err[5]``. The top has 1,578,345 cells (250,691 of them registers) and
589,356 µm², which is 1,020 cells and 962 µm² more than at commit 3606e76,
with the same 1,132 macros. The fan-out slack is -893 ps, from the copy
engine's window to the write data of an output buffer macro. The
decompression lane synthesized alone for its layout (``make pnr-tmc_dlane``)
meets the clock with 8 ps to spare after the margin, on the parser's path
from ``state_r[2]`` to ``room_r[10]``.

The copy engine's placement of segments into its 16 output bytes was changed
twice for timing, and neither change moves any cycle of its behaviour. From
commit 3284d5f each slot compares its own sum with the end of the output line,
and the count of lines in flight selects one of two sums formed from
registers. From commit 3606e76 only the slot that crosses the 16th output byte
forms the remainder of a cut segment, and the pop decision only gates it, so
synthesis no longer shares one subtract behind the select of the taken slot.
``make synth`` on three threads at commit 3606e76 misses the clock by 9 ps by
the estimate, so it meets 2,353 ps with 41 ps to spare but not with the 50 ps
margin held. Its latest path runs in the dispatcher, from ``u_sched``
``u_dispatch`` ``rr_ptr_r[0]`` to ``resv_hold_r``, whose RTL did not change.
The least segment is -9 ps, from the compression lane's ``done_port_r[90]`` to
its port ``o_done[90]``. The top has 1,577,325 cells (250,671 of them
registers) and 588,394 µm², which is 827 cells and 157 µm² more than at commit
dd6d944, with the same macros. The fan-out slack is -882 ps, from the copy
engine's window to the write data of an output buffer macro.

The build of commit 3284d5f, with the first change alone, missed the clock
by 14 ps by the estimate, on a path inside the copy engine from
``g_dlane[2]`` ``u_dcopy`` ``op_r[0]`` to ``head_rem_r[16]``. The same
build, run by hand outside the make targets with one more ``report_checks``
on that path, gave it -304 ps with fan-out wires. It held a carry chain of
about 0.6 ns from ``op_r`` into the test for the upper 16 KB, a select of
the taken slot that drives 24 and then 26 loads, and a borrow chain of about
0.77 ns behind the select into ``head_rem_r``. The path from
``head_partial_r`` to ``lines_inflight_r[2]``, the latest of commit
dd6d944, had 230 ps with fan-out wires in that build. In the build of commit
3606e76, run by hand in the same way, ``head_rem_r[16]`` has 139 ps with
fan-out wires, and the copy engine's least endpoint is ``s3_err_r`` with
97 ps, from an output buffer's read row. The latest path between registers
of the decompression lane by the estimate runs from ``u_dcopy``
``head_partial_r`` through the pop count to the segment queue's ``head_r``,
with 13 ps to spare after the margin. The build of commit dd6d944 follows.

The RTL of commit dd6d944 keeps a compression lane from starting a
dictionary load for a job whose page is already classified as a pattern or
over its limit. ``make synth`` on three threads at that commit misses the
clock by 3 ps by the estimate, so it meets 2,353 ps with 47 ps to spare but
not with the 50 ps margin held. Its latest path runs inside the copy engine
of a decompression lane, from ``g_dlane[2]`` ``u_dcopy`` ``head_partial_r``
to ``lines_inflight_r[2]``, whose RTL did not change. The least segment is
-16 ps, from the compression lane's ``err_port_r[4]`` to its port
``o_err[4]``, because the build put three inverters of rising size between
that register and the port, where the build of commit 4d6a873 had one and
2 ps to spare. The top has 1,576,498 cells (250,671 of them registers, as
before) and 588,237 µm², which is 3,018 cells and 118 µm² more than at commit
4d6a873, with the same macros. The fan-out slack is -900 ps, from the copy
engine's window to the write data of an output buffer macro. The build of
commit 4d6a873 follows.

The whole top with per-queue preset dictionaries was synthesized with ``make
synth`` on three threads, on the RTL of commit 4d6a873, in which the parser
marks the dictionary matches that start before the page and the copy engine
no longer subtracts the offset from its output position (commits 446f94b and
cc6dac0). It meets the clock by the estimate with 4 ps to spare after the
50 ps margin. Its latest path runs in the dispatcher, from ``u_sched``
``u_dispatch`` ``iss_kind_r[0]`` to ``iss_lane_r[0]``. The least segment is
2 ps, from the compression lane's ``done_port_r[82]`` to its port
``o_done[82]``, and that of the decompression lane is also 2 ps, from
``err_r[5]`` to ``o_err[5]``. The copy engine's path from ``op_r`` to
``head_rem_r`` is no longer among the latest paths of the top. The top has
1,573,480 cells (250,671 of them registers) and 588,119 µm², against
1,410,898 cells and 524,361 µm² at commit c648e08. It holds 1,132 macros
(release 1.2: 1,068): 996 ``fakeregfile_64x64``, 32 ``fakeram7_256x256``, 80
``fakeram_256x64`` and 24 ``fakeregfile_32x46``. The 64 new
``fakeram_256x64`` are the dictionary banks of the four match finders, and
they add 44,030 µm² to the macros, which now take 373,483 µm². The fan-out
slack is -892 ps, from the copy engine's window (``win_r``) to the write data
of an output buffer macro.

The first build with preset dictionaries, on the RTL of commit 8e09fc8,
missed the clock by 46 ps by the estimate, so it met 2,353 ps with 4 ps to
spare but not with the 50 ps margin held. Its latest path ran inside the copy
engine of a decompression lane, from ``g_dlane[3]`` ``u_dcopy`` ``op_r[0]``
to ``head_rem_r[16]``, through the check of a copy against the dictionary.
That top had 1,557,603 cells (250,435 of them registers) and 586,898 µm²,
with the same macros, and its fan-out slack was -920 ps, from the copy
engine's ``s1_op_r`` to the read enable of an output buffer macro.

``make synth SYNTH_GOAL=speed`` on the RTL of commit 8e09fc8 kept the
balanced build of every module and gave the same netlist and the same miss,
so the path had to be shortened in the RTL. The copy engine alone met the
clock with 7 ps to spare and the decompression lane alone with 4 ps, so the
miss came from the longer wires that the estimate takes in the whole top.
The same build, run by hand outside the make targets with one more
``report_checks`` from ``op_r[0]`` to ``head_rem_r[16]``, gave that path
-323 ps with fan-out wires. It held a carry chain of about 0.9 ns from
``op_r``, a select that drives 27 and then 24 loads, and a second carry and
borrow chain of about 0.9 ns into ``head_rem_r``.

The whole top with the job table's pairwise ranking of lane errors (RTL of
commit 29a6a08) meets the clock by the estimate with 17 ps to spare after the
50 ps of margin, with 1,411,262 cells and 524,358 µm². Its latest path is the
parser's window of a decompression lane. The run before that change is
described next.

The whole top with the 64 KB page mode was synthesized with ``make synth``
on three threads, on the RTL of commit 58c66bb and with the setup margin of
the constraint file, on a machine whose other cores were fully loaded. It
misses the clock by 18 ps by the estimate, so it meets 2,353 ps with 32 ps to
spare but not with the 50 ps margin held. Its latest path runs from a
compression lane's registered error report (``cerr_r``) in the job table to
a job slot's payload (``info_r``), the path on which ``tmc_sched`` alone
meets the held margin with no time to spare. The top has 1,409,870 cells
and 524,222 µm² (release 1.1: 1,368,573 cells and 345,782 µm²) and 1,068
macros (release 1.1: 660): 996 ``fakeregfile_64x64``, 32
``fakeram7_256x256``, 16 ``fakeram_256x64`` and 24 ``fakeregfile_32x46``.
The macros grew from 156,084 µm² to 329,452 µm², because every lane keeps a
whole 64 KB page. The fan-out slack of this run is -956 ps, from the copy
engine's window to a history bank's write data.

The whole top of release 1.1 was synthesized with ``make synth`` on three
threads, on the RTL of commit a37d9c8 and with the setup margin of the
constraint file. It meets the clock by the estimate with 3 ps to spare after
the 50 ps of margin, the same figure as release 1.0.1, with 10,502 cells
more (1,368,573) and 345,782 µm² of area. Its worst segment is again a
decompression lane's done report to its port (3 ps), followed by the new
beat index register of the compression lane's packer to its AW port (4 ps),
the output buffer's read row to the lane state (8 ps) and the parser's
window (17 ps), all after the margin. The fan-out slack is -1,218 ps, at the
output buffer's read row as before. The rest of this section gives the
figures of release 1.0.1, whose RTL is that of commit 87a2e96.

The whole top of release 1.0.1 was synthesized with ``make synth`` on three
threads, on the RTL of commit 87a2e96 and with the setup margin of the
constraint file. It meets the clock by the estimate with 3 ps to spare after
the 50 ps of margin.
The same RTL (commit 3b45540) synthesized without the margin met the clock
with 2 ps to spare, because the build then spent the 50 ps on area. Both runs
were ``make synth``, the second with the constraint file's uncertainty line
left out in a copy of the file.

===========  =========  ==========  ==========  ==================
Design           Cells  Area (µm²)  Slack (ps)  Fan-out slack (ps)
===========  =========  ==========  ==========  ==================
``tmc_top``  1,358,071     344,009           3              -1,150
===========  =========  ==========  ==========  ==================

The cells include the 660 RAM macros (156,084 µm² of the area), and 221,569
of them are registers. The slack is the estimate of the whole design, which
times every path across the unit borders. Its latest path runs inside a
decompression lane, from the register that holds the row of the last read
of an output buffer bank (``u_dobuf`` ``rd_row_r``) to the lane's
``state_r``. The worst paths of the estimate of each module follow, with
their slack after the margin.

=================================================================  ==========  ================================================
Path                                                               Slack (ps)  Note
=================================================================  ==========  ================================================
``g_dlane[*]`` ``err_r`` to ``o_err``                                       1  register to port, against the lane's port budget
``g_clane[*]`` ``done_port_r`` to ``o_done``                                2  register to port, against the lane's port budget
``g_dlane[*]`` ``u_dobuf`` ``rd_row_r`` to ``state_r``                      3  the latest path of the top
``g_dlane[*]`` ``u_dparse`` ``win_r`` to ``win_r``                          6  the parser's input window
``u_sched/u_dispatch`` ``iss_kind_r`` to ``iss_lane_r``                     6  the latest path outside the lanes
``u_sched/u_job_table`` ``derr_r`` to ``info_r``                            8  lane error report into the job slot
``g_clane[*]`` ``u_measure`` ``head_pos_r`` to ``head_same_r``             36  the latest path inside the compression lane
=================================================================  ==========  ================================================

The compression and decompression lanes are each built once and placed four
times, so the estimate gives each lane port the time that the tightest of its
four places leaves. No register-to-port segment of either lane misses its
port budget, and the packer's ``w_r`` to ``o_wr_w`` is not among the four
worst of the compression lane.

Earlier builds missed on three such segments: the compression lane's done
and error reports, the read beat valid into each decompression lane and the
decompression lane's done and error reports. The beat valid is now held
inverted (see Border registers). A build that held the lanes' report
registers inverted as well was synthesized and not committed. There each
flip-flop drives the port net itself, with a load of 5 to 7 fF in the
tightest place, and the segments came out later, because a flip-flop of the
library is slower at that load than a smaller flip-flop with an inverter
behind it. The lane reports are instead registered in ``tmc_top`` before the
scheduler decodes them, and the compression lane drives its done report and
write beats from the port copies.

With fan-out wires, the worst endpoint is again the register that holds the
row of the last read of an output buffer bank (-1,150 ps), on a path from
the copy engine's slot registers.

Every unit was also synthesized alone with ``make -j3 synth-units``, and
every unit meets the clock alone by the estimate. These runs were made before
the setup margin was added to the constraint file, and before the timing
changes to the lanes, ``tmc_ctl`` and ``tmc_sched`` that the RTL of commit
87a2e96 holds, and the table below gives their figures. The run on the
release RTL follows the table. The least period comes
from ``make -j3 synth-units SYNTH_GOAL=speed``. Areas include the unit's RAM
macros. Both targets ran on the RTL of commit 4dc2279, with the old tiling.
The five units that hold the hash banks or the output buffers were then
synthesized again for the clock on the RTL of commit 1ebbc60, with the new
tiling, and their rows give those figures. Their least periods (marked with
an asterisk) are those of the old tiling and were not measured again. The
RTL of every other unit is the same at both commits. The builds for speed of
``tmc_ctl`` and ``tmc_sched`` end 1 ps short of their least period by the
estimate.

===================  =======  ==========  ==========  ==================  =================
Unit                   Cells  Area (µm²)  Slack (ps)  Fan-out slack (ps)  Least period (ps)
===================  =======  ==========  ==========  ==================  =================
``tmc_axi_rd``         4,361         615         791                 636                610
``tmc_axi_wr``         6,875         994         486                 357                716
``tmc_ctl``           38,385       6,025          48                  43                994
``tmc_sched``         54,466       7,675          54                 -40              1,300
``tmc_clane``        152,893      43,720           8                -265             1,012*
``tmc_dlane``        152,024      37,423          25              -1,004             1,092*
``tmc_regs``             533          71       1,036               1,077                587
``tmc_queue_mgr``     20,434       2,666         181                 117                894
``tmc_desc_fetch``     8,003       1,896         135                 -65                874
``tmc_cpl_writer``     8,767       1,334         198                  94                670
``tmc_dispatch``       1,981         235          10                -127              1,130
``tmc_job_table``     42,695       6,192           3                -108                994
``tmc_ras``            8,557       1,170           1                -187                807
``tmc_cmf``           80,315      32,928          28                -361             1,017*
``tmc_cmf_pbuf``      11,907       7,902         332                 109                819
``tmc_cmf_hash``      27,548      19,376          47                 347             1,024*
``tmc_cmf_scan``       9,920       1,471          77                 255                647
``tmc_cmf_select``     2,026         314         481                 343                566
``tmc_cmf_extend``    10,711       1,452         664                 421                651
``tmc_cmf_measure``   16,167       2,416          24                   5                859
``tmc_cenc``          29,037       4,120         381                 426                696
``tmc_clane_pack``    29,630       4,559          87                 204                654
``tmc_classify``       2,464         375         784               1,018                515
``tmc_dparse``        16,253       1,949          10                  39              1,155
``tmc_dcopy``         70,843       9,000          33                  17                888
``tmc_dibuf``          2,699       1,278          33                 -48                622
``tmc_dobuf``         13,401      18,334          11                 287             1,025*
``tmc_dcrc``           6,613       1,020         455                 599                698
``tmc_dwrite``        15,144       2,213          20                  93                835
``tmc_dsegq``         21,317       3,039         126                 463                556
===================  =======  ==========  ==========  ==================  =================

The least period of ``tmc_sched`` (1,300 ps) and of ``tmc_dispatch``
(1,130 ps) is set by the dispatcher's pop request at the unit port, whose
budget shrinks with the period. That of ``tmc_clane`` is set by the path from
the match finder's candidate FIFO into the encoder's anchor, and that of
``tmc_dlane`` by the copy head into the segment queue.

The units changed for PASID-tagged queues were synthesized alone on their
final RTL with ``make synth-units``, one unit at a time, each in the branch
where it was built. Every one meets the clock
by the estimate after the margin: ``tmc_axi_rd`` by 462 ps, ``tmc_axi_wr``
by 216 ps, ``tmc_ctl`` by 28 ps, ``tmc_sched`` by 12 ps (``tmc_job_table``
alone by 4 ps, on the new write fault address adder), ``tmc_clane`` by
57 ps and ``tmc_dlane`` by 0.2 ps, on the parser's window, which did not
change. ``tmc_axi_wr`` grew from 6,877 to 9,703 cells, because the beat index
sits in the per-ID tag queues (72 entries of 10 bits).

``make -j6 synth-units`` was run again at commit 76bd165, which holds the
RTL of commit 87a2e96 and the setup margin. Every unit meets the clock by the
estimate after the margin. The least slack after the margin is 1 ps
(``tmc_dlane``), then 3 ps (``tmc_dobuf``), 4 ps (``tmc_dparse``), 6 ps
(``tmc_cmf``) and 8 ps (``tmc_job_table``). Builds for speed were not made on
that RTL.

With the 64 KB page mode, ``make -j2 synth-units`` was run on the RTL of
commit c905e1a, which holds the job table's pairwise ranking of lane errors.
Every one of the 30 units meets the clock by the estimate after the margin.
The least slack after the margin is 5 ps (``tmc_dwrite``), then 6 ps
(``tmc_dibuf``), 7 ps (``tmc_queue_mgr``), 8 ps (``tmc_dparse``), 10 ps
(``tmc_dobuf``) and 11 ps (``tmc_dlane``). The compression lane meets it by
73 ps, ``tmc_sched`` by 148 ps and ``tmc_ctl`` by 15 ps. After the
dispatcher's change to its reservation (commit c648e08), ``tmc_sched`` alone
meets it by 6 ps, on the watchdog limit into a deadline register of
``tmc_ras``, and ``tmc_dispatch`` alone by 55 ps. The lanes grew to
157,546 cells and 62,974 µm² (compression) and 161,186 cells and 63,239 µm²
(decompression), most of it in the page buffer and history macros. Builds
for speed were not made on that RTL.

For per-queue preset dictionaries, ``tmc_ctl``, ``tmc_sched`` and both
lanes were synthesized alone with every unit below them, 23 units in all, on
the RTL of commit 8e09fc8, two at a time, by naming their targets
(``build/synth/units-balanced/UNIT/summary.txt``) to ``make -j2``. Setting
``SYNTH_UNITS`` to the shorter list instead would also change the units that
keep their borders in each build. Every unit meets the clock by the estimate
after the margin. The least slack is 3 ps (``tmc_cmf_hash``, from a bank's
read row to the parity count, and ``tmc_cmf_measure``, from ``head_pos_r`` to
its group ready), then 4 ps (``tmc_dlane``, from an output buffer's read row
to the copy engine's ``s3_err_r``, and ``tmc_dparse``), 5 ps (``tmc_dwrite``)
and 7 ps (``tmc_cmf`` and ``tmc_dcopy``). The compression lane grew to
180,684 cells and 77,340 µm², of which 11,008 µm² are its 16 dictionary
macros, and the decompression lane to 174,097 cells and 64,271 µm². Builds
for speed were not made.

The eight units of the decompression lane were synthesized again in the same
way on the RTL of commit 4d6a873, with the before-page mark in the parser,
and their rows in the table below are from that run. Every one meets the
clock by the estimate after the margin. The lane meets it by 1 ps, on the
parser's window (``u_dparse`` ``win_r[4]`` to ``win_r[135]``), then 9 ps
from an output buffer's read row to the copy engine's ``s3_err_r`` and 14 ps
from ``u_dcopy`` ``op_r[1]`` to ``head_rem_r[16]``. The copy engine alone
meets it by 50 ps, the parser by 66 ps and the segment queue by 326 ps,
against 7, 4 and 71 ps at commit 8e09fc8. The lane has 177,620 cells and
64,566 µm².
``tmc_dibuf``, ``tmc_dobuf``, ``tmc_dcrc`` and ``tmc_dwrite``, whose RTL did
not change, gave the same figures as at commit 8e09fc8.

The compression lane was synthesized alone again on the RTL of commit
dd6d944 with ``make build/synth/units-balanced/tmc_clane/summary.txt``, and
its row is from that run. It meets the clock by the estimate with 17 ps to
spare after the margin (39 ps at commit 8e09fc8), on the path from a hash
bank's read row (``u_cmf/u_hash`` ``rd_row_r[3]``) to the parity count
``par_cnt_r[3]``. It has 180,971 cells (40,726 of them registers) and
77,321 µm², and its fan-out slack is -261 ps. Its other units were not
synthesized again.

The copy engine was synthesized alone in the same way at commits dd6d944,
3284d5f and 3606e76, and its row is from the last. At commit dd6d944 it gave
the figures of commit 4d6a873, and at commit 3284d5f it met the clock with
50 ps to spare after the margin and 70 ps of fan-out slack. At commit
3606e76 it meets the clock with 8 ps to spare, on the path from ``s1_op_r[0]``
to the port ``o_rd_even_addr[17]``. The pop count from the segment inputs to
``o_pop_count`` follows with 11 ps (89 ps at commit 3284d5f), because the cut
slot adds loads to the slot sums. The fan-out slack of -52 ps is on that
path, and ``head_rem_r[0]`` has -5 ps with fan-out wires. The decompression
lane alone at commit 3606e76 meets the clock with 5 ps to spare, on the
parser's window (``u_dparse`` ``win_r[4]`` to ``rem_r[15]``), followed by
the path from ``u_dcopy`` ``head_partial_r`` through the pop count to the
segment queue's ``head_r`` with 8 ps, and its row is from that run. Its other
units were not synthesized alone again.

===================  =======  ==========  ==========  ==================
Unit                   Cells  Area (µm²)  Slack (ps)  Fan-out slack (ps)
===================  =======  ==========  ==========  ==================
``tmc_ctl``           45,467       6,972         153                 111
``tmc_regs``             538          72         878                 919
``tmc_queue_mgr``     26,044       3,454          68                 -54
``tmc_desc_fetch``     8,886       2,012         105                  30
``tmc_sched``         60,359       8,639          48                -169
``tmc_dispatch``       4,878         581          47                 -70
``tmc_job_table``     47,824       6,927         124                 167
``tmc_clane``        180,971      77,321          17                -261
``tmc_cmf``          104,712      66,049           7                -171
``tmc_cmf_pbuf``      13,158      26,647         394                   1
``tmc_cmf_hash``      49,222      22,235           3                 222
``tmc_cmf_scan``      11,146       1,619         412                 522
``tmc_cmf_select``     2,190         343         323                 182
``tmc_cmf_extend``    10,916       1,479         147                 -63
``tmc_cmf_measure``   17,642       2,612           3                 287
``tmc_dlane``        175,174      64,424           5                -903
``tmc_dparse``        17,262       2,100          66                 161
``tmc_dcopy``         74,637       9,405           8                 -52
``tmc_dibuf``          3,025       1,316          26                 -36
``tmc_dobuf``         17,589      43,640          10                -731
``tmc_dcrc``           6,672       1,024         186                 395
``tmc_dwrite``        15,231       2,225           5                 114
``tmc_dsegq``         21,661       3,112         326                 483
===================  =======  ==========  ==========  ==================

RAM macros
----------

Every RAM sits behind one of two wrappers in ``rtl/common``:
``tmc_ram_sp`` (one port) and ``tmc_ram_1r1w`` (one read and one write
port). Read data appears on ``o_rdata`` or ``o_rd_data`` in the cycle after
the read and holds until the next read, also across writes. Note that a
read of the address being written in the same cycle of ``tmc_ram_1r1w`` is
undefined. The simulation returns X for it, and the wrapper's assertion
``a_no_same_address`` flags it. The output buffer of the decompression lane
(``tmc_dobuf``) skips a bank read that would meet the write of its line,
because that line is never one the copy uses.

An array of 4,096 bits or fewer is built from flip-flops. A larger one is
tiled from the platform's fake macros, in rows of depth and columns of
width. The low address bits go to every macro of a row, the high bits select
the row, and a register holds the row of the last read to select its data
after the clock edge. Unused high bits of the last column are tied off. The
1R1W arrays use ``fakeregfile_64x64`` or ``fakeregfile_32x46``, whichever
gives the least total area, with the write mask tied to all ones. The choice
and the areas it compares are in ``tmc_ram_pkg``.

The one-port macros of the platform all have the same area per bit, so the
one-port wrapper picks the tiling with the fewest macros. An array whose depth
is a multiple of 256 and whose width is 256 bits or more takes
``fakeram7_256x256`` columns, and the width they leave is tiled from
``fakeram_256x64`` columns of the same depth. Any other one-port array uses
``fakeram7_128x64``, unless its instance sets ``NARROW`` to ``fakeram_256x64``
and its depth is a multiple of 256. The dictionary banks do so, and hold 1,024
lines in four rows instead of eight. A 576-bit line does not divide into
256-bit macros, and the two kinds together hold it with no unused bit. The
one-port wrapper holds the row of the last read as a one-hot register, so the
read data of the macros passes one and-or level selected from flip-flops. With
256 lines a macro, a page buffer bank of 512 lines has two rows, where
``fakeram7_128x64`` would need four rows of nine macros, and each address bit
drives six macros where it would drive 36.

======================  ============  =====================  ======  =====  ======
Array                   Words x bits  Macro                  Tiles   Count  Macros
======================  ============  =====================  ======  =====  ======
``tmc_cmf_pbuf``        512 x 576     ``fakeram7_256x256``   2 x 2   8      32
``tmc_cmf_pbuf``        512 x 576     ``fakeram_256x64``     2 x 1   8      16
``tmc_cmf_hash``        1,024 x 49    ``fakeregfile_64x64``  16 x 1  16     256
``tmc_cmf`` dictionary  1,024 x 49    ``fakeram_256x64``     4 x 1   16     64
``tmc_dobuf`` copy A    512 x 576     ``fakeregfile_64x64``  8 x 9   8      576
``tmc_dobuf`` copy B    128 x 576     ``fakeregfile_64x64``  2 x 9   8      144
``tmc_dibuf``           64 x 256      ``fakeregfile_64x64``  1 x 4   4      16
``tmc_desc_fetch``      64 x 256      ``fakeregfile_64x64``  1 x 4   1      4
``tmc_clane_fillq``     24 x 268      ``fakeregfile_32x46``  1 x 6   4      24
======================  ============  =====================  ======  =====  ======

Tiles are rows by columns, and the count is of arrays in one ``tmc_top``.
The page buffer banks take 48 macros of 99,068 µm², where the 16 KB buffer
of release 1.1 took 72 ``fakeram7_128x64`` of 24,767 µm². A bank of 512
lines of ``fakeram7_128x64`` would have the same area in 36 macros. The
dictionary banks take 64 macros of 44,030 µm², where ``fakeram7_128x64``
would need 128.

The macros' Liberty files
give one operating point only, so their timing is the same at the slow and
the fast corner. The macros are listed in
``syn/macros.mk``, which adds their LEF and Liberty files to
``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` from the layout flow's asap7
platform folder. Synthesis takes the same list.

The platform's larger register file, ``fakeregfile_128x64``, is not used,
because the router cannot reach its pins without spacing faults (see Layout
below). It would hold the hash banks and both history copies in half as
many macros. Without it these arrays take 976 macros of 223,820 µm² in one
``tmc_top`` instead of 488 of 134,292 µm², by the Liberty areas of the two
macros, which adds 488 macros and 89,528 µm² (about 17% of the top). The
hash bank has 16 rows instead of 8, so its read data passes one more level of
row select. A bank of history copy A has eight rows instead of four, and one
of copy B two instead of one. With 16 KB pages the cost was 272 macros and
49,901 µm².

The project's own simulation models of the five macros are in
``rtl/macros`` (``rtl/macros/macros.f``, read by every file list that holds
a wrapper). They are written from the pins and timing of the LEF and
Liberty files, which give a clock-to-output time of 218 ps and setup and
hold times of 50 ps. The Liberty files define no behaviour beyond that, so
the models take these rules: a macro's output changes only on a read, a set
mask bit writes its data bit, and a fakeregfile read of the row being
written in the same cycle returns X in the written bits. The fake macros
have an abstract view only, and no layout of their own.

The unit tests ``ram_sp`` and ``ram_1r1w`` run each wrapper as flops and as
tiled macros, with rows and columns both above one, and the second half of
the ``ram_1r1w`` run checks the X of a same-address read with that one
assertion turned off.

Layout
------

The full top holds about 1.4 million cells, so it is laid out unit by unit.
``make pnr`` takes each child of ``tmc_top`` in turn (``tmc_axi_rd``,
``tmc_axi_wr``, ``tmc_sched``, ``tmc_ctl``, ``tmc_clane`` and ``tmc_dlane``),
synthesizes it alone with its units kept, and places and routes the netlist
with the stock OpenROAD-flow-scripts for the asap7 platform. The flow's own
synthesis is skipped. Every unit is taken whole, with the RAM macros of its
wrappers placed by the flow. ``make pnr-UNIT`` runs one unit. The runs take
four threads each unless ``PNR_CORES`` says otherwise, go one after another,
and are not part of CI.

All units share ``syn/config.mk`` and ``syn/tmc_top.sdc``. ``syn/macros.mk``
lists the macros, whose LEF and Liberty are added to the platform's. The
settings that differ from the platform's defaults follow.

=========================  ========================================  ===============================================
Setting                    Value                                     Reason
=========================  ========================================  ===============================================
``CORNERS``                ``WC BC``                                 setup and hold at the slow and fast corners
``WC_LIB_FILES``           NLDM cells of WC and the macros           the macros have one Liberty view
``BC_LIB_FILES``           NLDM cells of BC and the macros           the macros have one Liberty view
``CORE_UTILIZATION``       40%, 30% in the lanes, 10% in the RAM     room for repair, and for the macro halos
                           trial tops
``PLACE_DENSITY``          0.55
``MACRO_PLACE_HALO``       20 µm to the sides, 2 µm above and below  a channel on the pin side of every macro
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
and hold slacks at WC and at BC, the worst paths of each, and the count of
unrouted nets (nets of two or more pins without a wire).
``syn/pnr_report.py`` reads these, the flow's final metrics and the router's
DRC report, and prints one row per unit with all four slacks (``make
pnr-report``). It also checks that every port except the clock has a minimum
and a maximum delay in the final constraints. A missing report, a line it
cannot read, a missing slack and a slack of 10,000 ps or more (the timer's
figure for a check without a path) fail it, and so does a unit that misses a
limit.

Sign-off limits for each unit are every net routed, no router DRC violation,
and no negative setup or hold slack at WC or at BC, at 2,353 ps. The setup
slacks are counted after the 50 ps of setup uncertainty of the constraint
file, which the final constraints of each unit still hold.

Sign-off at both corners
~~~~~~~~~~~~~~~~~~~~~~~~

The decompression lane was laid out again from the RTL of commit f0934bb,
whose lane takes one segment for each sequence and four far reads a cycle in
a 4 KB job. Only the lane changed against the RTL of commit eaf62fe (release
1.3.1), and no other child of ``tmc_top`` instantiates its units or imports
its package, so the other five keep their layouts and proofs of that commit,
which were made in one build folder together with the lane of that release.
Their RTL is the same at commits 3606e76, eaf62fe, e2ae441 and f0934bb. Every
layout was made against the constraint file of commit 18a0a19, with its
minimum output delay of -24 ps, and judged on all four slacks by
``syn/signoff.tcl`` and ``syn/pnr_report.py`` of commit 8e0e809, and none of
these files has changed since. Each ran as ``make pnr-UNIT`` with the
settings of ``syn/config.mk``, with ``PNR_CORES=3`` for the compression lane,
2 for the decompression lane and 1 for the others, and each routed netlist
was proved equal to its RTL with ``make equiv-UNIT``. The table gives the
rows that ``make pnr-report`` printed at commit eaf62fe for the five units
and the row that ``make pnr-tmc_dlane`` printed at commit f0934bb for the
lane, with the macros counted in each final netlist and the verdict of
``make equiv-UNIT``. The five units met the sign-off limits at the first
attempt. The lane met them after its own placement density and hold margin
were set (see Decompression lane with four far reads below).

==============  ========  ======  ==========  ===========  =============  ============  =============  ============  =====  ========  ==========
Unit               Cells  Macros  Area (µm²)  Utilization  WC setup (ps)  WC hold (ps)  BC setup (ps)  BC hold (ps)    DRC  Unrouted  Equivalent
==============  ========  ======  ==========  ===========  =============  ============  =============  ============  =====  ========  ==========
``tmc_axi_rd``     7,016       0         825          51%            879            41          1,133            29      0         0  proved
``tmc_axi_wr``    16,199       0       1,923          52%            834            33          1,155            24      0         0  proved
``tmc_sched``     83,374       0      10,500          49%            158            67            888            30      0         0  proved
``tmc_ctl``       60,228       4       8,173          47%            167            62            835            27      0         0  proved
``tmc_clane``    258,757      98      82,768          32%            137            37          1,066            11      0         0  proved
``tmc_dlane``    372,577     184      81,939          33%            125            32          1,019            38      0         0  proved
==============  ========  ======  ==========  ===========  =============  ============  =============  ============  =====  ========  ==========

The five units other than the decompression lane give the cells, area and
four slacks of their layouts of commit 3606e76 against the same constraint
file. The least hold slack of every unit lies at a register or a macro pin,
at both corners, and never at an output. A script run by hand outside the
make targets on those layouts of commit 3606e76, which reads each final
layout with its parasitics, found the least hold slack at an output port to
be 82 ps at WC and 52 ps at BC, both in ``tmc_sched``. The least hold slack
overall (11 ps, BC) is at a write data pin of a dictionary bank macro of the
compression lane, and that of the lane at WC (37 ps) is between two stages
of the match measure (``u_cmf`` ``u_measure`` ``s2_pdata_r`` to
``s3_pdata_r``). At BC the worst setup path of every unit but the
compression lane ends at an output port.

The decompression lane of commit e2ae441 has 15,085 cells and 1,805 µm²
more than its layout of commit eaf62fe, and its synthesized netlist 7,880
cells and 665 µm² more. Its worst setup path at WC runs from the input
``i_rst_n`` to the lane's ``job_r``, as in its layouts of commits 3606e76
and eaf62fe, and leaves 209 ps after the margin. The path passes 42 hold
buffers. The repair put them on the reset input because the input may
change 47 ps after the edge (its minimum input delay), before the clock
reaches the registers through the tree. The repair inserted 19,761 hold buffers in all, 10,803 in one
pass after the clock tree and 8,958 after global routing. The least hold
slack is 62 ps at WC, at the input buffer's output slots (``u_dibuf``
``slots_r``) behind a macro read, and 24 ps at BC, at a write data pin of an
output buffer macro fed by the copy engine's window (``u_dcopy`` ``win_r``).
The proof compared the 184 macros at their pins.

The layout of the lane from the RTL of commit eaf62fe had 287,392 cells and
72,443 µm², with 52 ps of setup and 39 ps of hold slack at WC and 1,056 and
16 ps at BC. Its worst setup path passed 62 hold buffers, and the repair
inserted 21,753 in all, in two passes after the clock tree and one after
global routing.

Decompression lane with four far reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The lane of commit d984075 synthesized alone has 247,696 cells and
72,974 µm², against 186,242 cells and 65,470 µm² at commit e2ae441, with the
same 184 macros. Laid out with the settings shared by every unit (``make
pnr-tmc_dlane PNR_CORES=3``), it routed every net with no DRC violation but
missed two limits at WC.

=====================================  =======  ======  ==========  =============  ============  =============  ============  ======
Settings                                 Cells  Macros  Area (µm²)  WC setup (ps)  WC hold (ps)  BC setup (ps)  BC hold (ps)  Result
=====================================  =======  ======  ==========  =============  ============  =============  ============  ======
shared                                 380,102     184      82,138            -19            -5            999            22  missed
setup margin 30 ps, hold margin 40 ps  377,289     184      82,046              5            47          1,017            40  met
density 0.45, hold margin 40 ps        372,879     184      81,724            149            55            996            38  met
=====================================  =======  ======  ==========  =============  ============  =============  ============  ======

The setup miss is on the reset input, from ``i_rst_n`` to ``job_r[191]``.
The path passes 51 hold buffers, 22 of them on the reset input ahead of its
input buffer, where they cover the input's minimum delay of 47 ps against a
clock tree of about 650 ps at WC, and 27 behind the load select of
``job_r``, where they serve another input of the same gate. The hold miss is
at the input buffer's output slots (``u_dibuf`` ``u_out.slots_r[0][67]``)
behind a read of its macro, whose clock pin is reached about 350 ps before
those of the slots. After global routing the repair had left 20 ps of hold
at every end and -9 ps of setup, and the router took at least 25 ps from
that hold end and 10 ps from that setup end. The repair reported 726 hold
fixes whose cells wanted places in full rows, where every move made for them
cost setup.

Both attempts kept the lane's RTL and the constraints and changed only
OpenROAD's variables for the lane, and ran beside each other on two threads
each (``make pnr-tmc_dlane PNR_CORES=2`` with ``BUILD`` and ``PNR_CONFIG``
set to a trial folder and a copy of the settings). The first kept 30 ps of
setup in hand through every repair (``SETUP_SLACK_MARGIN``), and the second
lowered ``PLACE_DENSITY`` to 0.45, and both raised ``HOLD_SLACK_MARGIN`` to
40 ps. Both met every limit, and the second, with 149 ps of setup at WC, is
now in ``syn/config.mk`` for the lane alone. ``make pnr-tmc_dlane
PNR_CORES=2`` with the settings as committed then gave a routed netlist equal
byte for byte to that of the second attempt, with the same four slacks. The die is 498 µm square,
against 472 µm at commit e2ae441, because the floorplan sizes the core for
30% utilization of the larger netlist, and 33% of the core is used.

The worst setup path at WC is still the reset input to ``job_r``
(``job_r[102]``, through 48 hold buffers), and at BC it runs from the input
buffer's ``next_addr_r[6]`` to ``o_rd_req_valid``. The least hold slack is
at the input buffer's output slots behind a macro read at WC
(``u_out.slots_r[1][214]``, 55 ps) and between two stages of the copy engine
at BC (``u_dcopy`` ``s2_lane_r[15][0]`` to ``s3_lane_r[15][0]``, 38 ps). The
repair inserted 14,557 hold buffers in all.

Results
~~~~~~~

The layouts of this section and of those that follow it predate the
corrected output constraint. They were signed off against a minimum output
delay of +24 ps, which leaves the receivers' hold unchecked, and were judged
on setup at WC and hold at BC alone. Their hold figures therefore predate
the current constraint file.

Every unit was laid out from the RTL and constraints of commit a37d9c8 with
``make pnr-UNIT`` (``PNR_CORES=3`` for the lanes and 2 for the others), and
the rows were printed by ``make pnr-report``. All six meet the sign-off
limits. Every unit changed for PASID-tagged queues, so all six were laid out
again.

==============  ========  ======  ==========  ===========  =============  ============  =====  ========  ======
Unit               Cells  Macros  Area (µm²)  Utilization  WC setup (ps)  BC hold (ps)    DRC  Unrouted  Result
==============  ========  ======  ==========  ===========  =============  ============  =====  ========  ======
``tmc_axi_rd``     7,016       0         825          51%            879            29      0         0  met
``tmc_axi_wr``    15,567       0       1,835          52%            783            26      0         0  met
``tmc_sched``     79,704       0      10,000          48%            144            30      0         0  met
``tmc_ctl``       51,984       4       7,237          46%            221            26      0         0  met
``tmc_clane``    209,119      88      47,940          32%            448            14      0         0  met
``tmc_dlane``    220,707      76      42,339          33%            234            31      0         0  met
==============  ========  ======  ==========  ===========  =============  ============  =====  ========  ======

Cells are placed instances without fill, counting tap cells, buffers and
macros. Area is that of these cells and utilization that of the core. Every
row comes from the settings of ``syn/config.mk`` as committed, and every
port but the clock has a minimum and a maximum delay in the final
constraints of each unit.

The worst setup path of ``tmc_axi_rd`` runs from ``i_req_valid`` to
``o_req_ready``, in ``tmc_axi_wr`` from ``i_aw_valid`` to
``busy_count_r``, in ``tmc_sched`` from ``i_evt_desc_err_valid`` to
``u_ras`` ``evt_total_r``, in ``tmc_ctl`` from ``i_pwdata`` to
``u_queue_mgr`` ``chk_err_r``, in ``tmc_clane`` from ``i_rst_n`` to
``beat_data_r`` and in ``tmc_dlane`` from ``i_rst_n`` to ``job_r``. The
worst hold slack of ``tmc_clane`` is at a data pin of a hash bank macro
(``u_cmf/u_hash``), and that of ``tmc_dlane`` at an output buffer macro.

Compression lane with the 64 KB page buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The compression lane was laid out again for the 64 KB page with ``make
pnr-tmc_clane PNR_CORES=3`` and the settings of ``syn/config.mk`` as
committed, first from the RTL of commit 9522dc4 and then from that of commit
d3d1aa6, which adds the finder's last timing change. Both meet the sign-off
limits.

==========  ========  ======  ==========  ===========  =============  ============  =====  ========  ======
RTL            Cells  Macros  Area (µm²)  Utilization  WC setup (ps)  BC hold (ps)    DRC  Unrouted  Result
==========  ========  ======  ==========  ===========  =============  ============  =====  ========  ======
9522dc4      214,820      82      67,031          32%            368            13      0         0  met
d3d1aa6      220,737      82      67,418          32%            369            14      0         0  met
==========  ========  ======  ==========  ===========  =============  ============  =====  ========  ======

The macros are the 12 of the page buffer (8 ``fakeram7_256x256`` and 4
``fakeram_256x64``), the 64 ``fakeregfile_64x64`` of the hash banks and the
6 ``fakeregfile_32x46`` of the fill queue. The core is about 212,500 µm² at
the lanes' 30% utilization, about 40% more than in release 1.1, because the
page buffer macros grew from 6,192 to 24,767 µm². In the layout of commit
d3d1aa6 the worst setup path runs from ``i_rst_n`` to ``beat_slot_r``, and
the worst hold slack is at a data pin of a page buffer macro. In that of
commit 9522dc4 they were from ``i_job`` to ``job_r`` and at a hash bank
macro. Each run took 25 to 29 minutes on three threads, with the machine's
load average between 32 and 42.

Other units with the 64 KB page mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The other children of ``tmc_top`` that the 64 KB page mode changed were laid
out again with ``make pnr-UNIT`` (``PNR_CORES=3`` for the decompression lane
and 2 for the others), the decompression lane from the RTL of commit 9669d9c
and the others from that of commit 91c605d, with the machine heavily loaded.
Each routed netlist was proved equal to its RTL with ``make equiv-UNIT``.
``tmc_axi_rd`` was not laid out again, because its RTL did not change.

==============  ========  ======  ==========  ===========  =============  ============  =====  ========  ==========
Unit               Cells  Macros  Area (µm²)  Utilization  WC setup (ps)  BC hold (ps)    DRC  Unrouted  Equivalent
==============  ========  ======  ==========  ===========  =============  ============  =====  ========  ==========
``tmc_axi_wr``    16,199       0       1,923               834            24                0         0  proved
``tmc_sched``     82,694       0      10,325               197            26                0         0  proved
``tmc_sched``     79,212       0      10,152          49%            162            30      0         0  proved
``tmc_sched``     80,249       0      10,213          49%             95            30      0         0  proved
``tmc_ctl``       52,244       4       7,244               270            30                0         0  proved
``tmc_dlane``    265,124     184      70,591          33%            278            20      0         0  proved
==============  ========  ======  ==========  ===========  =============  ============  =====  ========  ==========

The second ``tmc_sched`` row is the layout of commit 29a6a08, whose job
table ranks lane errors in pairs before the register. The third is the layout
of commit c648e08, whose dispatcher gives up a reservation on a lane with a
16 KB or 64 KB job once another lane holds 4 KB jobs. It took 161 s on two
threads, and ``make equiv-tmc_sched`` proved it equal to its RTL in 59 s. The utilization of
the other smaller units was not reported. The
decompression lane's macros are the 144 ``fakeregfile_64x64`` of history
copy A, the 36 of copy B and the 4 of the input buffer. Its die is 464 µm
wide. After the clock tree the reset net into ``job_r`` missed by 457 ps
until the repair step closed it, and 9,344 hold buffers were inserted, through
which the worst setup path runs. The layout of the decompression lane took
65 minutes on three threads.

Units with preset dictionaries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The four children of ``tmc_top`` that per-queue preset dictionaries changed
were laid out again with ``make pnr-UNIT PNR_CORES=3``, at most two at a
time, from the RTL of commit 8e09fc8 and the settings of ``syn/config.mk``
as committed, and each routed netlist was proved equal to its RTL with
``make equiv-UNIT PNR_CORES=3``. No setting was changed for these runs.
``tmc_axi_rd`` and ``tmc_axi_wr``, whose RTL did not change, were laid out
again with ``PNR_CORES=2`` so that ``make pnr-report`` had every unit, and
gave the figures of their last layouts. The report shows all six units
within the sign-off limits. The decompression lane was then laid out and
proved again in the same way from the RTL of commit 4d6a873, with the
before-page mark in the parser, and its row gives that layout. The layout of
commit 8e09fc8 had 281,442 cells and 71,616 µm², with 186 ps of setup slack
at WC and 24 ps of hold slack at BC. The other five units were not laid out
again in that build folder, so ``make pnr-report`` listed them as missing
their reports and failed, and it gave the lane within the sign-off limits.
The compression lane was laid out and proved again in the same way from the
RTL of commit dd6d944, which keeps a dictionary load from starting for a page
already classified as a pattern or over its limit, and its row gives that
layout. The layout of commit 8e09fc8 had 254,158 cells and 82,532 µm², with
122 ps of setup slack at WC and 8 ps of hold slack at BC. The decompression
lane was laid out and proved once more in the same way from the RTL of commit
3606e76, with the copy engine's two timing changes, and its row gives that
layout. The layout of commit 4d6a873 had 285,442 cells and 72,523 µm², with
234 ps of setup slack at WC and 20 ps of hold slack at BC.

==============  ========  ======  ==========  ===========  =============  ============  =====  ========  ==========
Unit               Cells  Macros  Area (µm²)  Utilization  WC setup (ps)  BC hold (ps)    DRC  Unrouted  Equivalent
==============  ========  ======  ==========  ===========  =============  ============  =====  ========  ==========
``tmc_sched``     83,374       0      10,500          49%            158            30      0         0  proved
``tmc_ctl``       60,230       4       8,173          47%            164            28      0         0  proved
``tmc_clane``    258,757      98      82,768          32%            137            11      0         0  proved
``tmc_dlane``    282,101     184      71,691          33%            226            22      0         0  proved
==============  ========  ======  ==========  ===========  =============  ============  =====  ========  ==========

The compression lane holds 98 macros, the 82 of release 1.2 and the 16
``fakeram_256x64`` of its four dictionary banks. Its worst setup path runs
from the input ``i_job`` to a slot's ``job_r``, and its worst hold slack
(11 ps, the least of the four units) is at a write data pin of a dictionary
bank macro. In the layout of commit 8e09fc8 they were from ``i_rst_n`` to
``beat_data_r`` and at a write address pin of a fill queue macro. The worst
setup path of ``tmc_sched`` runs from ``i_cparity`` to the ``u_ras`` parity
count ``cnt_parity_r``, and its worst hold slack is at ``u_ras``
``evt_job_entry_r``. The worst setup path of ``tmc_ctl`` runs from ``i_rst_n``
to the queue manager's ``chk_err_r``, and its worst hold slack is at the
descriptor fetcher's ``issue_len_r``. The decompression lane holds the same
184 ``fakeregfile_64x64`` as before, because it holds the dictionary in the
last lines of history copy A. Its worst setup path runs from the input
``i_rst_n`` to the lane's ``job_r``, and its worst hold slack is at a write
data pin of an output buffer macro. In the layout of commit 4d6a873 the worst
setup path ran inside the copy engine, from ``s3_src_r`` to ``win_r``, and in
that of commit 8e09fc8 from the parser's ``run_r`` to the lane's
``state_r``. The proof compared the 184 macros at their pins.

Register-file macros
~~~~~~~~~~~~~~~~~~~~

The lanes were first laid out with their hash banks and output buffers
tiled from ``fakeregfile_128x64`` (RTL of commit 093f483). Neither routed.
After two attempts each, with macro halos of 2 to 20 µm and utilizations of
30% and 40%, the router left 4,493 violations in ``tmc_clane`` and 3,194 to
4,322 in ``tmc_dlane``. About nine in ten were on metal 4 within 3 µm of the
pin side of a ``fakeregfile_128x64``, and a channel of 20 µm on every pin
side did not remove them. No timing path failed in these attempts.

To tell the macro from the floorplan, one ``tmc_ram_1r1w`` was laid out
alone under the same ``syn/config.mk`` and constraint file, at 10%
utilization. ``tmc_ram_trial_one`` (128 x 64) holds one macro and
``tmc_ram_trial_bank`` (1,024 x 47, a hash bank) holds eight, both in
``syn/`` with their file list ``syn/ram_trial.f``. ``make pnr-trials`` lays
out both with the mapping of the RTL at hand.

======================  ============  ========================  =====  ========  ===========  ======
Trial top               Words x bits  Macros                      DRC  Pin side  Supply net   Result
======================  ============  ========================  =====  ========  ===========  ======
``tmc_ram_trial_one``   128 x 64      1 ``fakeregfile_128x64``    377       377          181  missed
``tmc_ram_trial_bank``  1,024 x 47    8 ``fakeregfile_128x64``  2,502     2,494        1,418  missed
``tmc_ram_trial_one``   128 x 64      2 ``fakeregfile_64x64``       0        --           --  met
``tmc_ram_trial_bank``  1,024 x 47    16 ``fakeregfile_64x64``      0        --           --  met
======================  ============  ========================  =====  ========  ===========  ======

The rows of ``fakeregfile_128x64`` were laid out from the mapping of commit
d67ff66, the last to use it, with ``make RTL_F=syn/ram_trial.f
build/pnr/TOP/route.done PNR_CORES=3`` for each top. The rows of
``fakeregfile_64x64`` come from ``make pnr-trials PNR_CORES=3`` at commit
2ca6ca8. DRC is the router's count after its last round. The next two
columns count the faults within 3 µm of the pin side of a macro and those
that name the VDD or VSS net. A layout left with router faults stops at
extraction, so the first two rows have no timing. The two that met have
1,310 and 981 ps of setup slack at WC and 24 ps of hold slack at BC.

All 377 faults of the lone macro lie along its pin side, 307 of them on
metal 4 and the rest on metal 5, metal 6 and the vias between them. The
die of that layout is 55 µm square and holds nothing but the macro, its
ports and their buffers. A lone ``fakeregfile_128x64`` gives the same faults
as the lanes, so they come from the macro and not from the floorplan.

Every signal pin of the macro is a 24 nm square of metal 4 at its edge, on
a pitch of 144 nm. Its supply straps run on metal 4 across the macro from
48 nm inside the edge, 24 nm from the pins, and 78 of its 210 signal pins
lie level with a strap or within 24 nm of one. The metal-4 pad of a via on
such a pin reaches closer to the strap than the 24 nm spacing of metal 4. The
straps of ``fakeregfile_64x64`` and ``fakeregfile_32x46`` start 96 nm inside
the edge. The straps of ``fakeram7_128x64`` lie where those of
``fakeregfile_128x64`` do, but its metal-4 blockage covers the whole macro,
and its 18 macros in ``tmc_clane`` route without a fault. Why the blockage
makes that difference was not examined.

The hash banks and the output buffers were therefore moved to
``fakeregfile_64x64`` tiles (see RAM macros above, which gives the cost).
The floorplan settings were left as they were, and with the new tiles both
lanes routed at the first attempt.

One-port macros for the 64 KB page buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before the page buffer was built on ``fakeram7_256x256`` and
``fakeram_256x64``, ``tmc_ram_trial_one`` was changed to hold one
``tmc_ram_sp`` of 256 x 320, which the wrapper tiles as one macro of each
kind side by side, and both trial tops were laid out again with ``make
pnr-trials PNR_CORES=3`` at commit 97c24f5.

======================  ============  ==================================  =====  =============  ============  ======
Trial top               Words x bits  Macros                                DRC  WC setup (ps)  BC hold (ps)  Result
======================  ============  ==================================  =====  =============  ============  ======
``tmc_ram_trial_one``   256 x 320     1 ``fakeram7_256x256``,                 0          1,446            17  met
                                      1 ``fakeram_256x64``
``tmc_ram_trial_bank``  1,024 x 47    16 ``fakeregfile_64x64``                0            972            28  met
======================  ============  ==================================  =====  =============  ============  ======

Both macros carry their supply straps and the metal-4 blockage over the
whole macro as ``fakeram7_128x64`` does, and both routed without a fault.

Equivalence
-----------

``make equiv`` (also the last step of ``make pnr``) proves each routed unit
netlist (``6_final.v``, without fill and tap cells) equal to its RTL. The
reference is the RTL of the unit read as a flat design with the macros as
boxes, so the macros are compared at their pins. The proof is one-way
(the netlist may take the place of the RTL), with registers free to be
merged or moved and the RTL's reset state taken as it serves. Only a proof
passes. A difference, a time-out or an undecided check fails the target.
The stages of the unit's synthesis guide the search, and nothing in them is
taken as proved. They name the macros without defining them, so each unit
gets a copy of them with the macro boxes added. Without it the checker
leaves the stages out.

``make equiv-UNIT`` for each unit proved all six routed units of release
1.1 equal to the RTL of commit a37d9c8, each on the layout of the table under
Layout (``tmc_ctl`` at 09:26, ``tmc_clane``, ``tmc_axi_rd`` and
``tmc_axi_wr`` at 09:40, ``tmc_sched`` at 09:47 and ``tmc_dlane`` at 09:58
by the checker's log), beside layouts and tests, so their times were not
taken. The table gives the proofs of release 1.0.1, on the RTL of commit
87a2e96, with at most two proofs running at a time. Times are wall times of
the make target and include writing the reference and copying the stages.

Both layouts of the compression lane with the 64 KB page buffer (see
Compression lane with the 64 KB page buffer) were proved equal to their RTL
with ``make equiv-tmc_clane PNR_CORES=3``, with the 82 macros compared at
their pins. The first proof took about six minutes and the second about two,
with the machine's load average between 32 and 42. The reference of the
first was read from the RTL of commit 2188c0d, which differs from that of
its layout only in a comment, and that of the second from the RTL of its
layout, commit d3d1aa6.

==============  ======  ==========  =====
Unit            Macros  Result      Time
==============  ======  ==========  =====
``tmc_axi_rd``       0  equivalent  6 s
``tmc_axi_wr``       0  equivalent  7 s
``tmc_sched``        0  equivalent  87 s
``tmc_ctl``          4  equivalent  54 s
``tmc_clane``       88  equivalent  100 s
``tmc_dlane``       76  equivalent  273 s
==============  ======  ==========  =====

The stages of ``tmc_clane`` with preset dictionaries pass the size beyond
which synthesis packs them with gzip. Boxes appended to a packed stage as
text made the checker leave out all of its stages, and that proof of the RTL
of commit 8e09fc8 was stopped after 7.3 minutes. Since commit bed1431 a
packed stage is packed again as one member with the boxes inside, and the
proof passed in 91 s, with the 98 macros compared at their pins. The stages
of the other three units were not packed, and their proofs read them as
before (``tmc_dlane`` in 295 s, ``tmc_ctl`` in 65 s and ``tmc_sched`` in
63 s). The layout of the decompression lane from the RTL of commit 4d6a873
was proved equal to its RTL in 91 s, with the 184 macros compared at their
pins, and the layout of the compression lane from the RTL of commit dd6d944
in 85 s, with the 98 macros compared at their pins. The layout of the
decompression lane from the RTL of commit 3606e76 was proved equal to its RTL
in 109 s, with the 184 macros compared at their pins. All six layouts of
commit eaf62fe (see Sign-off at both corners) were proved equal to their
RTL, ``tmc_dlane`` in 50 s and ``tmc_clane`` in 47 s on three threads, with
184 and 98 macros compared at their pins, and the other four in 4 to 34 s on
one thread. The layout of the decompression lane from the RTL of commit
e2ae441 was proved equal to its RTL in 121 s on three threads (``make
equiv-tmc_dlane EQUIV_THREADS=3``), with the 184 macros compared at their
pins. The other five units keep their proofs of commit eaf62fe.

The stages of the lane of commit d984075 come packed in a short form whose
header states a length, and the equivalence include first appended the macro
boxes without raising it. The checker then left out every stage, and the
proof of the layout with the shared settings was stopped by hand after 16
minutes without a verdict. Since commit ba37cb9 the stated length grows with
the boxes. The layout of the lane at a density of 0.45 (see Decompression
lane with four far reads) was then proved equal to its RTL in 330 s on two
threads (``make equiv-tmc_dlane EQUIV_THREADS=2``, with ``BUILD`` set to the
folder of that layout), with the 184 macros compared at their pins. The
same netlist, laid out again with the settings as committed, was proved in
373 s on three threads (``make equiv-tmc_dlane EQUIV_THREADS=3``).

A copy of the routed ``tmc_ctl`` of commit 1ebbc60, with the two lowest read
address pins of one ``fakeregfile_64x64`` swapped, was found not equivalent
in 200 s on three threads. That check was run by hand, outside the make
targets.

Gate level
----------

The netlist of ``make synth`` (the whole top, 1,358,071 cells with the RAM
macros, from the RTL of commit 87a2e96) runs in the simulator with the asap7
cell models of the flow and without timing, from unknown register values.
The macros run on their RTL models in ``rtl/macros``.

``make gate-reset`` runs ``dv/gate/tb_gate_reset.sv``. It holds the reset
for 16 cycles with every valid and ready input low and every payload input
unknown, and then checks for 256 cycles that no control output is unknown
(``o_axi_arvalid``, ``o_axi_rready``, ``o_axi_awvalid``, ``o_axi_wvalid``,
``o_axi_bready``, ``o_pready``, ``o_pslverr``, ``o_irq`` and ``o_irq_err``).
The same check is made in the last reset cycle. A copy of the testbench that
never asserts the reset fails it. On the netlist of commit 4dc2279 that copy,
run by hand, found unknown control outputs in all 257 cycles it checks.

``make gate-smoke`` runs the top-level test ``top_smoke`` with both
instances of the testbench built from the netlist. The test compresses one
4 KB page in byte mode and one in word mode and decompresses the model's
stream of each. ``make gate-top-verify GATE_SEED=10`` runs ``top_verify``
on the netlist, which adds word-mode compressions and the verify
decompressions. Any other top-level test runs as ``make gate-top-NAME``.

=====================================  =======================  ======  ======  ======
Target                                 Test                     Result  Time    Memory
=====================================  =======================  ======  ======  ======
``make gate-reset``                    ``tb_gate_reset``        passed  13 s    2.0 GB
``make gate-smoke``                    ``top_smoke``, seed 1    passed  38 s    3.4 GB
``make gate-top-verify GATE_SEED=10``  ``top_verify``, seed 10  passed  163 s   3.3 GB
=====================================  =======================  ======  ======  ======

All three runs were made on the netlist of the RTL of commit 87a2e96, one
thread each, on a shared machine with a load of 22 to 27. On the netlist of
release 1.1 (``make synth`` at commit a37d9c8), ``make gate-reset`` passed
in 13 s, ``make gate-smoke`` in 55 s, ``make gate-top-verify GATE_SEED=10``
in 68 s and ``make gate-top-pasid_spaces GATE_SEED=30`` in 43 s, with the
testbench of the release. An earlier run of ``pasid_spaces`` on seed 34
failed on the netlist as on the RTL, on a fault of the test that was then
fixed (see ``doc/verification.rst``). The same three
passed on the netlists of commits 4dc2279 and 1ebbc60. Times are wall times
of the make target, and include the build of the netlist in the simulator
wherever its cache did not already hold it.

The netlist of the 64 KB page mode (``make synth`` on two threads at commit
c905e1a, whose RTL is that of commit 29a6a08 with one assertion fewer) meets
the clock with 17 ps to spare after the margin, with the same 1,411,262 cells
and 524,358 µm² as at commit 29a6a08. On it ``make gate-reset`` passed in
7 s, ``make gate-smoke`` in 40 s and ``make gate-top-page64_latency`` in
52 s. The last decompresses the model's stream of one 64 KB page (32,053
bytes) and reports 5,018 cycles, as on the RTL. Each took up to 3.6 GB.

The top of commit c648e08, with the dispatcher's change to its reservation,
meets the clock with 6 ps to spare after the margin (``make synth``), with
1,410,898 cells and 524,361 µm². Its latest path runs from the APB strobe
input to the queue manager's access check register. On its netlist
``make gate-reset``, ``make gate-smoke`` and ``make gate-top-page64_latency``
passed again (5,018 cycles).

The netlist of the top with per-queue preset dictionaries (``make synth`` at
commit 4d6a873, which meets the held margin with 4 ps to spare) passed
``make gate-reset`` in 19 s, ``make gate-smoke`` in 46 s and ``make
gate-top-dict_basic`` in 173 s, with up to 4.3 GB. The last runs the
top-level test ``dict_basic`` (seed 1) on the netlist. In that run 16 pages
compressed with their queue's dictionary were decoded by the lz4 library and
12 dictionary streams were decompressed, after 16 dictionary loads of 131,584
bytes in 520 bursts. The netlist of commit 8e09fc8, which misses the held
margin by 46 ps, gave the same counts and passed the same three runs in 25 s,
120 s and 460 s, on a machine with a load of about 40.

On the netlist of commit dd6d944 (``make synth``, which misses the held
margin by 3 ps), ``make gate-reset`` passed in 20 s, ``make gate-smoke`` in
88 s and ``make gate-top-dict_basic`` in 210 s, with up to 4.3 GB, and the
last gave the same counts as on the netlist of commit 4d6a873.

On the netlist of commit 3606e76 (``make synth``, which misses the held
margin by 9 ps), ``make gate-reset`` passed in 8 s, ``make gate-smoke`` in
36 s and ``make gate-top-dict_basic`` in 160 s, with up to 4.1 GB, and the
last gave the same counts again.

On the netlist of commit f0934bb (``make synth``, which meets the held
margin with 6 ps to spare), ``make gate-reset``, ``make gate-smoke`` and
``make gate-top-latency`` passed, and the 59 figure lines of the latency
test are the same as those of ``make test ONLY='^top_latency$'`` on the RTL
of the same commit (worst 641 cycles of 34 pages).

On the netlist of commit d984075 (``make synth``, which meets the held
margin with 4 ps to spare), ``make gate-reset`` passed in 23 s, ``make
gate-smoke`` in 57 s and ``make gate-top-latency`` in 211 s, each on one CPU,
with up to 4.6 GB. The latency test now adds twelve pages built almost
wholly of sequences of 0 to 3 literals and a 4-byte match (F to H2), and
prints the mix of each beside its time. All 59 figure lines of the netlist
are the same as those of ``make test ONLY='^top_latency$'`` on the RTL of
the same commit.

===========================================================================  ==========  ======
Page                                                                         Compressed  Cycles
===========================================================================  ==========  ======
Corpus page 0 (kind 6)                                                       1,861 B     627
Corpus page 2 (kind 3)                                                       2,143 B     628
Corpus page 9 (kind 10)                                                      1,964 B     627
Corpus page 10 (kind 5)                                                      1,854 B     627
Corpus page 31 (kind 8)                                                      2,031 B     627
Corpus page 661 (kind 7)                                                     2,231 B     628
Page A 0                                                                     2,045 B     629
Page A 1                                                                     2,045 B     630
Page B, runs of 8 to 40 bytes, draw 2                                        2,060 B     628
Page B, runs of 8 to 40 bytes, draw 7                                        2,055 B     628
Page B, runs of 8 to 40 bytes, draw 8                                        2,043 B     627
Page B, runs of 8 to 40 bytes, draw 10                                       2,067 B     628
Page B, runs of 6 to 24 bytes, draw 8                                        2,051 B     628
Page B, runs of 6 to 24 bytes, draw 9                                        2,059 B     627
Page B, runs of 6 to 24 bytes, draw 11                                       2,041 B     628
Page B, runs of 6 to 24 bytes, draw 12                                       2,055 B     628
Page D, tag 4, draw 0, 101 records                                           2,036 B     630
Page D, tag 4, draw 1, 101 records                                           2,041 B     636
Page D, tag 5, draw 0, 107 records                                           2,050 B     627
Page D, tag 5, draw 1, 107 records                                           2,046 B     628
Page E, draw 5, 2,828 bytes of words                                         2,034 B     634
Page E, draw 8, 2,848 bytes of words                                         2,033 B     637
Page F, 1 random byte and a tag of 8, draw 0, 506 records                    2,053 B     636
Page F, 1 random byte and a tag of 8, draw 1, 506 records                    2,050 B     635
Page G 0/1, 0 or 1 random byte in turn and a tag of 8, draw 0, 578 records   2,050 B     638
Page G 0/1, 0 or 1 random byte in turn and a tag of 8, draw 1, 578 records   2,050 B     638
Page G 0/2, 0 or 2 random bytes in turn and a tag of 8, draw 0, 506 records  2,051 B     635
Page G 0/2, 0 or 2 random bytes in turn and a tag of 8, draw 1, 506 records  2,051 B     636
Page G 0/3, 0 or 3 random bytes in turn and a tag of 8, draw 0, 450 records  2,051 B     635
Page G 0/3, 0 or 3 random bytes in turn and a tag of 8, draw 1, 450 records  2,052 B     636
Page H, words of 48, none of the last 40 used, draw 0, 661 records           2,051 B     637
Page H, words of 48, none of the last 40 used, draw 1, 661 records           2,051 B     638
Page H2, words of 128, none of the last 100 used, draw 0, 634 records        2,052 B     640
Page H2, words of 128, none of the last 100 used, draw 2, 634 records        2,052 B     641
===========================================================================  ==========  ======

The worst of all 34 pages is 641 cycles (page H2, draw 2) against the target
of at most 700. The worst of the six corpus pages is 628 cycles, of the two
A pages 630, of the eight B pages 628, of the four D pages 636, of the two E
pages 637 and of the twelve pages F to H2 641.

On the netlist of commit e2ae441 (``make synth``, which meets the held
margin with 5 ps to spare), ``make gate-reset`` passed in 23 s, ``make
gate-smoke`` in 59 s and ``make gate-top-latency`` in 121 s, each on one
CPU, with up to 4.1 GB. The last runs the top-level test ``latency`` on
seed 1, the seed of its row in ``make test`` (``GATE_SEED`` defaults to 1).
It decompresses six corpus pages and 16 half-size pages built as A, B, D
and E pages on an idle instance, and times each from the doorbell write to
the record's write response. The D pages hold tagged 20-byte records and
the E pages repeated words, so both are made almost wholly of short
sequences. The netlist printed the figure lines below, and ``make test
ONLY=top_latency`` on the RTL of the same commit printed the same lines.

===================================================  ==========  ======
Page                                                 Compressed  Cycles
===================================================  ==========  ======
Corpus page 0 (kind 6)                               1,861 B     632
Corpus page 2 (kind 3)                               2,143 B     629
Corpus page 9 (kind 10)                              1,964 B     632
Corpus page 10 (kind 5)                              1,854 B     632
Corpus page 31 (kind 8)                              2,031 B     631
Corpus page 661 (kind 7)                             2,231 B     641
Page A 0                                             2,045 B     629
Page A 1                                             2,045 B     630
Page B, runs of 8 to 40 bytes, draw 2                2,060 B     634
Page B, runs of 8 to 40 bytes, draw 7                2,055 B     630
Page B, runs of 8 to 40 bytes, draw 8                2,043 B     630
Page B, runs of 8 to 40 bytes, draw 10               2,067 B     631
Page B, runs of 6 to 24 bytes, draw 8                2,051 B     636
Page B, runs of 6 to 24 bytes, draw 9                2,059 B     632
Page B, runs of 6 to 24 bytes, draw 11               2,041 B     638
Page B, runs of 6 to 24 bytes, draw 12               2,055 B     637
Page D, tag 4, draw 0, 101 records                   2,036 B     631
Page D, tag 4, draw 1, 101 records                   2,041 B     636
Page D, tag 5, draw 0, 107 records                   2,050 B     628
Page D, tag 5, draw 1, 107 records                   2,046 B     631
Page E, draw 5, 2,828 bytes of words                 2,034 B     634
Page E, draw 8, 2,848 bytes of words                 2,033 B     637
===================================================  ==========  ======

The worst of the six corpus pages is 641 cycles, that of the two A pages
630, that of the eight B pages 638, that of the four D pages 636 and that
of the two E pages 637, so the worst of all 22 pages is 641 cycles against
the target of at most 700.

On the netlist of commit eaf62fe (``make synth``, which meets the held
margin with 19 ps to spare), ``make gate-reset`` passed in 46 s, ``make
gate-smoke`` in 64 s and ``make gate-top-latency`` in 96 s, each on one CPU,
with up to 4.3 GB. The latency test then timed the six corpus pages and the
A and B pages alone, and the netlist printed the same figure lines as ``make
test ONLY=top_latency`` on the RTL of that commit, with a worst of 644
cycles (corpus page 9) of 16 pages.

Run record
----------

Every run below was made on a shared machine of eight cores, most at a lowered
priority. The load is the one-minute load average at the start and at the
end of the run, or the nearest readings where one was not logged. Run times
are wall times of the make target. The RTL column names the commit of the
RTL that each run used.

=========================================================  =======  =======  ========  ========  =========================================
Target                                                     RTL      Threads  Run time  Load      Result
=========================================================  =======  =======  ========  ========  =========================================
``make -j2 synth-units``                                   c905e1a  2 x 1    1.2 min   3 to 12   every unit met
``make -j3 synth-units SYNTH_GOAL=speed``                  4dc2279  3 x 1    12.2 min  30 to 58  least period of every unit
``make -j3 synth-units``                                   4dc2279  3 x 1    5.1 min   30 to 58  every unit met
``make gate-reset``                                        4dc2279  1        20 s      27 to 33  passed
``make gate-smoke``                                        4dc2279  1        59 s      27 to 33  passed
``make gate-top-verify GATE_SEED=10``                      4dc2279  1        77 s      27 to 33  passed
``make build/pnr/tmc_ram_trial_one/route.done``            d67ff66  3        106 s     16 to 11  377 router faults
``make build/pnr/tmc_ram_trial_bank/route.done``           d67ff66  3        119 s     16 to 11  2,502 router faults
``make pnr-tmc_clane PNR_CORES=3``                         1d1d9c6  3        31.4 min  25 to 60  met
``make pnr-tmc_dlane PNR_CORES=3``                         1d1d9c6  3        42.1 min  25 to 55  met
``make pnr-tmc_axi_rd PNR_CORES=3``                        01ebed0  3        4.2 min   46 to 56  met
``make pnr-tmc_axi_wr PNR_CORES=3``                        01ebed0  3        4.5 min   56 to 31  met
``make pnr-tmc_ctl PNR_CORES=3``                           01ebed0  3        7.6 min   31 to 45  met
``make pnr-tmc_sched PNR_CORES=3``                         01ebed0  3        13.5 min  45 to 33  met
``make equiv-tmc_clane PNR_CORES=3``                       01ebed0  3        12.7 min  28 to 31  stopped by hand, without the stages
``make equiv-tmc_dlane PNR_CORES=3``                       01ebed0  3        7.1 min   31 to 33  equivalent
``make pnr-tmc_clane PNR_CORES=3``                         2ca6ca8  3        16.4 min  30 to 14  met, RTL change taken back
``make synth``                                             2ca6ca8  3        155 s     25 to 14  missed by 83 ps (estimate)
``make test ONLY=...``, ten tests                          2ca6ca8  3        123 s     24 to 8   passed
``make pnr-trials PNR_CORES=3``                            2ca6ca8  3        249 s     8 to 16   met
``make equiv PNR_CORES=3``                                 2ca6ca8  3        8.6 min   11 to 15  six equivalent
``make pnr-report``                                        2ca6ca8  1        1 s       11        six met
``make synth``                                             1ebbc60  3        326 s     36 to 36  missed by 16 ps (estimate)
``make test ONLY=...``, ten tests                          1ebbc60  3        135 s     25 to 25  passed
``make pnr-tmc_clane PNR_CORES=3``                         1ebbc60  3        18.5 min  36 to 15  met, the same figures as at 1d1d9c6
``make equiv PNR_CORES=6``                                 1ebbc60  6        8.0 min   19 to 12  six equivalent
``make pnr-report``                                        1ebbc60  1        1 s       15        six met
``make synth SYNTH_GOAL=speed``                            1ebbc60  3        12 min    33 to 44  missed by 22 ps (estimate)
``make gate-reset``                                        1ebbc60  1        23 s      27 to 36  passed
``make gate-smoke``                                        1ebbc60  1        47 s      27 to 36  passed
``make gate-top-verify GATE_SEED=10``                      1ebbc60  1        58 s      27 to 36  passed
five units of ``make synth-units``, ``make -j2``           1ebbc60  2 x 1    40 min    33 to 45  every unit met
``make synth``                                             e41cb16  3        2.5 min   0 to 17   missed by 16 ps (estimate)
``make synth``                                             3b59c82  3        2.5 min   17 to 74  met with 1 ps (estimate)
``make synth``                                             dc02e91  3        2.3 min   49 to 31  missed by 32 ps (estimate)
``make synth``                                             02ef518  3        6.3 min   49 to 31  missed by 1 ps (estimate)
``make synth``                                             87a2e96  3        2.4 min   21 to 23  met with 3 ps (estimate)
``make gate-reset``                                        87a2e96  1        13 s      25 to 27  passed
``make gate-smoke``                                        87a2e96  1        38 s      27 to 22  passed
``make pnr-tmc_dlane PNR_CORES=3``                         87a2e96  3        11.5 min  21 to 19  met
``make pnr-tmc_sched PNR_CORES=3``                         87a2e96  3        3.6 min   25 to 8   met
``make pnr-tmc_ctl PNR_CORES=3``                           87a2e96  3        2.8 min   8 to 19   met
``make pnr-tmc_axi_rd PNR_CORES=3``                        87a2e96  3        69 s      19 to 18  met
``make pnr-tmc_clane PNR_CORES=3``                         87a2e96  3        9.4 min   17 to 8   met
``make pnr-tmc_axi_wr PNR_CORES=3``                        87a2e96  3        3.1 min   18 to 30  met
``make equiv-tmc_dlane PNR_CORES=3``                       87a2e96  3        4.5 min   19 to 24  equivalent
``make gate-top-verify GATE_SEED=10``                      87a2e96  1        163 s     26 to 27  passed
``make equiv-tmc_ctl PNR_CORES=3``                         87a2e96  3        54 s      22 to 26  equivalent
``make equiv-tmc_sched PNR_CORES=3``                       87a2e96  3        87 s      24 to 27  equivalent
``make equiv-tmc_axi_rd PNR_CORES=3``                      87a2e96  3        6 s       26        equivalent
``make equiv-tmc_axi_wr PNR_CORES=3``                      87a2e96  3        7 s       26 to 27  equivalent
``make pnr-report``                                        87a2e96  1        1 s       4         six met
``make equiv-tmc_clane PNR_CORES=3``                       87a2e96  3        100 s     4 to 21   equivalent
``make synth``                                             6536e7e  3        8 min     64 to 32  met with 3 ps (estimate)
``make pnr-tmc_dlane PNR_CORES=3``                         a37d9c8  3        34 min    32 to 12  met
``make pnr-tmc_clane PNR_CORES=3``                         a37d9c8  3        21 min    32 to 26  met
``make pnr-tmc_ctl PNR_CORES=2``                           a37d9c8  2        11 min    32 to 35  met
``make pnr-tmc_axi_rd PNR_CORES=2``                        a37d9c8  2        5 min     21 to 35  met
``make pnr-tmc_axi_wr PNR_CORES=2``                        a37d9c8  2        4 min     35 to 26  met
``make pnr-tmc_sched PNR_CORES=2``                         a37d9c8  2        12 min    26 to 12  met
``make equiv-UNIT``, each of the six units                 a37d9c8  2 to 3   --        35 to 7   six equivalent
``make synth``                                             a37d9c8  3        2 min     12 to 7   met with 3 ps (estimate)
``make gate-reset``                                        a37d9c8  1        13 s      7         passed
``make gate-smoke``                                        a37d9c8  1        55 s      7         passed
``make synth SYNTH_THREADS=2``                             c905e1a  2        56 s      12        met with 17 ps (estimate)
``make gate-reset``                                        c905e1a  1        7 s       12        passed
``make gate-smoke``                                        c905e1a  1        40 s      12        passed
``make gate-top-page64_latency``                           c905e1a  1        52 s      12 to 10  passed, 5,018 cycles
two units of ``make synth-units``, ``make -j2``            c648e08  2 x 1    10 s      8         every unit met
``make synth SYNTH_THREADS=2``                             c648e08  2        60 s      8 to 9    met with 6 ps (estimate)
``make gate-reset``                                        c648e08  1        7 s       9         passed
``make gate-smoke``                                        c648e08  1        36 s      9         passed
``make gate-top-page64_latency``                           c648e08  1        45 s      10        passed, 5,018 cycles
``make pnr-tmc_sched PNR_CORES=2``                         c648e08  2        161 s     10 to 8   met
``make equiv-tmc_sched PNR_CORES=2``                       c648e08  2        59 s      8 to 9    equivalent
``make synth``                                             8e09fc8  3        2.6 min   14 to 42  missed by 46 ps (estimate)
23 units of ``make synth-units``, ``make -j2``             8e09fc8  2 x 1    9.0 min   40 to 43  every unit met
``make pnr-tmc_dlane PNR_CORES=3``                         8e09fc8  3        15.2 min  29 to 44  met
``make equiv-tmc_dlane PNR_CORES=3``                       8e09fc8  3        295 s     46 to 44  equivalent
``make gate-reset``                                        8e09fc8  1        25 s      40 to 46  passed
``make gate-smoke``                                        8e09fc8  1        120 s     46 to 38  passed
``make pnr-tmc_ctl PNR_CORES=3``                           8e09fc8  3        6.1 min   38 to 38  met
``make equiv-tmc_ctl PNR_CORES=3``                         8e09fc8  3        65 s      35 to 37  equivalent
``make gate-top-dict_basic``                               8e09fc8  1        460 s     38 to 37  passed
``make pnr-tmc_clane PNR_CORES=3``                         8e09fc8  3        15.7 min  44 to 33  met
``make pnr-tmc_sched PNR_CORES=3``                         8e09fc8  3        222 s     37 to 28  met
``make equiv-tmc_sched PNR_CORES=3``                       8e09fc8  3        63 s      31 to 40  equivalent
``make equiv-tmc_clane PNR_CORES=3``                       8e09fc8  3        7.3 min   31 to 14  stopped by hand, without the stages
``make equiv-tmc_clane PNR_CORES=3``                       8e09fc8  3        91 s      14 to 7   equivalent, at commit bed1431
``make pnr-tmc_axi_rd PNR_CORES=2``                        8e09fc8  2        56 s      10 to 7   met
``make pnr-tmc_axi_wr PNR_CORES=2``                        8e09fc8  2        78 s      7 to 9    met
``make pnr-report``                                        8e09fc8  1        1 s       5         six met
``make synth SYNTH_GOAL=speed``                            8e09fc8  3        76 s      5 to 8    missed by 46 ps (estimate)
``make synth``                                             4d6a873  3        58 s      6 to 13   met with 4 ps (estimate)
eight units of ``make synth-units``, ``make -j2``          4d6a873  2 x 1    36 s      13 to 15  every unit met
``make pnr-tmc_dlane PNR_CORES=3``                         4d6a873  3        7.6 min   14 to 6   met
``make equiv-tmc_dlane PNR_CORES=3``                       4d6a873  3        91 s      4 to 7    equivalent
``make pnr-report``                                        4d6a873  1        1 s       4         ``tmc_dlane`` met, five not laid out
``make gate-reset``                                        4d6a873  1        19 s      4         passed
``make gate-smoke``                                        4d6a873  1        46 s      4         passed
``make gate-top-dict_basic``                               4d6a873  1        173 s     4 to 6    passed
``make synth``                                             dd6d944  3        114 s     14 to 27  missed by 3 ps (estimate)
``make build/synth/units-balanced/tmc_clane/summary.txt``  dd6d944  1        44 s      27 to 27  met with 17 ps (estimate)
``make gate-smoke``                                        dd6d944  1        88 s      29 to 28  passed
``make gate-top-dict_basic``                               dd6d944  1        210 s     27 to 13  passed
``make pnr-tmc_clane PNR_CORES=3``                         dd6d944  3        9.0 min   14 to 16  met
``make equiv-tmc_clane PNR_CORES=3``                       dd6d944  3        85 s      11 to 10  equivalent
``make gate-reset``                                        dd6d944  1        20 s      9         passed
``make build/synth/units-balanced/tmc_dcopy/summary.txt``  dd6d944  1        19 s      2         met with 50 ps (estimate)
``make synth``                                             dd6d944  3        2 min     8 to 11   missed by 3 ps (estimate)
``make build/synth/units-balanced/tmc_dcopy/summary.txt``  3284d5f  1        15 s      6         met with 50 ps (estimate)
``make test ONLY=...``, eleven tests                       3284d5f  1        3.6 min   6 to 5    passed
``make synth``                                             3284d5f  3        93 s      5 to 7    missed by 14 ps (estimate)
``make build/synth/units-balanced/tmc_dcopy/summary.txt``  3606e76  1        17 s      8         met with 8 ps (estimate)
``make build/synth/units-balanced/tmc_dlane/summary.txt``  3606e76  1        41 s      1         met with 5 ps (estimate)
``make test ONLY=...``, eleven tests                       3606e76  1        110 s     8         passed
``make synth``                                             3606e76  3        71 s      8 to 8    missed by 9 ps (estimate)
``make gate-reset``                                        3606e76  1        8 s       8         passed
``make gate-smoke``                                        3606e76  1        36 s      8         passed
``make gate-top-dict_basic``                               3606e76  1        160 s     8 to 7    passed
``make pnr-tmc_dlane PNR_CORES=3``                         3606e76  3        9.0 min   7 to 1    met
``make equiv-tmc_dlane PNR_CORES=3``                       3606e76  3        109 s     3 to 1    equivalent
``make pnr-tmc_clane PNR_CORES=3``                         3606e76  3        267 s     2 to 5    met at both corners
``make pnr-tmc_axi_rd PNR_CORES=1``                        3606e76  1        40 s      2 to 4    met at both corners
``make equiv-tmc_axi_rd PNR_CORES=1``                      3606e76  1        7 s       4         equivalent
``make pnr-tmc_axi_wr PNR_CORES=1``                        3606e76  1        52 s      4         met at both corners
``make equiv-tmc_axi_wr PNR_CORES=1``                      3606e76  1        8 s       4         equivalent
``make pnr-tmc_ctl PNR_CORES=1``                           3606e76  1        125 s     4 to 5    met at both corners
``make equiv-tmc_ctl PNR_CORES=1``                         3606e76  1        29 s      5         equivalent
``make pnr-tmc_sched PNR_CORES=1``                         3606e76  1        200 s     5         met at both corners
``make equiv-tmc_clane PNR_CORES=3``                       3606e76  3        68 s      5         equivalent
``make equiv-tmc_sched PNR_CORES=1``                       3606e76  1        55 s      5 to 20   equivalent
``make pnr-report``                                        3606e76  1        1 s       20        five met, ``tmc_dlane`` missing
``make synth``                                             eaf62fe  3        32 s      2 to 3    met with 19 ps (estimate)
``make pnr-tmc_dlane PNR_CORES=3``                         eaf62fe  3        287 s     2 to 4    met at both corners
``make gate-reset``, simulator unpinned                    eaf62fe  8        3 s       3         passed
``make gate-smoke``, simulator unpinned                    eaf62fe  8        18 s      3 to 4    passed
``make gate-top-latency``, simulator unpinned              eaf62fe  8        33 s      4 to 6    passed, 644 cycles
``make equiv-tmc_dlane PNR_CORES=3``                       eaf62fe  3        50 s      3 to 5    equivalent
``make gate-reset``                                        eaf62fe  1        46 s      3 to 5    passed
``make gate-smoke``                                        eaf62fe  1        64 s      5 to 4    passed
``make gate-top-latency``                                  eaf62fe  1        96 s      4 to 7    passed, 644 cycles
``make pnr-tmc_clane PNR_CORES=3``                         eaf62fe  3        198 s     3 to 5    met at both corners
``make equiv-tmc_clane PNR_CORES=3``                       eaf62fe  3        47 s      5         equivalent
``make pnr-tmc_axi_rd PNR_CORES=1``                        eaf62fe  1        30 s      3 to 4    met at both corners
``make equiv-tmc_axi_rd PNR_CORES=1``                      eaf62fe  1        4 s       4         equivalent
``make pnr-tmc_axi_wr PNR_CORES=1``                        eaf62fe  1        39 s      4 to 5    met at both corners
``make equiv-tmc_axi_wr PNR_CORES=1``                      eaf62fe  1        6 s       5         equivalent
``make pnr-tmc_ctl PNR_CORES=1``                           eaf62fe  1        88 s      5         met at both corners
``make equiv-tmc_ctl PNR_CORES=1``                         eaf62fe  1        21 s      5         equivalent
``make pnr-tmc_sched PNR_CORES=1``                         eaf62fe  1        145 s     5 to 4    met at both corners
``make equiv-tmc_sched PNR_CORES=1``                       eaf62fe  1        34 s      4 to 3    equivalent
``make pnr-report``                                        eaf62fe  1        1 s       3         six met
``make test ONLY=top_latency JOBS=1``                      eaf62fe  1        8 s       3         passed, 644 cycles
``make pnr-tmc_dlane PNR_CORES=3``                         e2ae441  3        10.8 min  3 to 7    met at both corners
``make equiv-tmc_dlane EQUIV_THREADS=3``                   e2ae441  3        121 s     7 to 9    equivalent
``make synth SYNTH_THREADS=3``                             e2ae441  3        65 s      9 to 8    met with 5 ps (estimate)
``make gate-reset``                                        e2ae441  1        23 s      8 to 6    passed
``make gate-smoke``                                        e2ae441  1        59 s      8 to 6    passed
``make gate-top-latency``                                  e2ae441  1        121 s     8 to 6    passed, 641 cycles
``make test ONLY=top_latency JOBS=1``                      e2ae441  1        23 s      6         passed, 641 cycles
``make synth SYNTH_THREADS=1``                             d984075  1        134 s     3 to 5    met with 4 ps (estimate)
``make pnr-tmc_dlane PNR_CORES=3``                         d984075  3        12.7 min  3 to 6    missed: WC setup -19, WC hold -5
``make test ONLY='^top_latency$' JOBS=1``                  d984075  1        17 s      4         passed, 641 cycles
``make gate-reset``                                        d984075  1        23 s      4 to 5    passed
``make gate-smoke``                                        d984075  1        57 s      5         passed
``make gate-top-latency``                                  d984075  1        211 s     5 to 6    passed, 641 cycles
``make equiv-tmc_dlane EQUIV_THREADS=3``                   d984075  3        16 min    5 to 6    stopped by hand, ladder left out
``make pnr-tmc_dlane PNR_CORES=2``, setup margin 30 ps     d984075  2        20.5 min  5 to 6    met at both corners
``make pnr-tmc_dlane PNR_CORES=2``, density 0.45           d984075  2        19.8 min  5 to 6    met at both corners
``make equiv-tmc_dlane EQUIV_THREADS=2``, density 0.45     d984075  2        5.5 min   5 to 6    equivalent
``make pnr-tmc_dlane PNR_CORES=2``, as committed           d984075  2        14.0 min  5 to 1    met, the netlist of density 0.45
``make equiv-tmc_dlane EQUIV_THREADS=3``, committed        d984075  3        6.2 min   1 to 2    equivalent
``make synth SYNTH_THREADS=2``                             f0934bb  2        3 min     3 to 6    met with 6 ps (estimate)
``make pnr-tmc_dlane PNR_CORES=3``                         f0934bb  3        13 min    3 to 6    met at both corners
``make equiv-tmc_dlane EQUIV_THREADS=3``                   f0934bb  3        3 min     3 to 6    equivalent
``make gate-reset``, ``gate-smoke``, ``gate-top-latency``  f0934bb  1        9 min     3 to 6    passed, 641 cycles
=========================================================  =======  =======  ========  ========  =========================================

The layout runs include the synthesis of the unit. At commit a37d9c8 the
three layouts of the lanes and ``tmc_ctl`` started together, the other three
followed one after another, and tests and proofs of other work ran beside
them. The RTL of commit 6536e7e differs from that of a37d9c8 in whitespace
only. ``make pnr`` itself was not run, because it lays out every unit again. Its steps were run one by
one instead, at most two layouts of three threads at a time and never both
lanes at once. At commit 87a2e96 proofs of three threads also ran beside the
layouts. At commit dd6d944 all runs together were held to four cores, three
of them for the layout of the compression lane, and the synthesis and
gate-level runs started while that layout ran. The last runs of commit
dd6d944 and those of commits 3284d5f and 3606e76 were made one at a time on a
machine of six cores shared with other work. Their eleven tests are ``dlane_parse_unit``, ``dlane_copy_unit``,
``dlane_unit`` and the top-level tests ``top_smoke``, ``top_lz4_decomp``,
``top_latency``, ``top_parse_pairs``, ``top_page64_far``, ``top_dict_basic``,
``top_dict_edges`` and ``top_dict_latency``. The figures that they print are
those recorded before the change, and for ``top_page64_far`` those of a run at
commit dd6d944, among them 666 cycles for ``top_latency`` and 654 cycles
cached and 1,510 cold for ``top_dict_latency``.
The first proof of ``tmc_clane`` was stopped after 12.7 minutes because the
checker had left out the synthesis stages, and it was run again after the
change to the equivalence include that gives it them (commit 70f937d).
``make test`` ran ``ram_sp``, ``ram_1r1w``, ``cmf_unit``, ``clane_unit``,
``clane_cmf_unit``, ``dlane_parse_unit``, ``dlane_copy_unit``,
``dlane_unit``, ``top_throughput`` and ``top_latency``. At both commits the
throughput test measured 13.44 input bytes a cycle in byte mode and 29.17 in
word mode, and the latency test a worst page of 666 cycles.

The whole top of commit 1ebbc60 missed the clock by 16 ps by the synthesis
estimate, on a path from ``u_dparse`` ``run_r`` to ``win_r`` in a
decompression lane. The same RTL with the 1R1W arrays tiled from
``fakeregfile_128x64`` again (the mapping of commit d67ff66, in a copy of the
sources outside the repository, synthesized the same way) met it with 8 ps
to spare, because the estimate takes longer wires for the parser in the
larger lane of the new tiling.

The parser's step was then chosen apart from its checks, with the literal
chunk in a register (commit 3b59c82), and ``make synth`` was run on each
change that followed. Builds between that commit and commit 02ef518 missed
by 147, 83, 84 and 32 ps, on paths into the parser's chunk register, the
segment queue's held count, the job table's slot state and the descriptor
fetcher's ring index, and each of these paths was shortened in the RTL that
followed. Commit 87a2e96 added the 50 ps setup margin to the constraint file
and changes no RTL. On it the whole top meets the clock with 3 ps to spare
after the margin, and every unit laid out alone meets the clock at WC with
175 ps or more to spare after the margin.

The eleven rows of commit 3606e76 from ``make pnr-tmc_clane`` on are the
first layouts and proofs against the corrected minimum output delay. The
compression lane ran on three threads beside the smaller units, which ran
one after another on one thread, each followed by its proof, so that all of
them together held four cores.

The rows of commit eaf62fe give the layouts and proofs of Sign-off at both
corners, run in the same way, after the decompression lane had been laid
out and proved alone on three threads. The first three gate-level runs of
that commit were started beside the lane's layout with the simulator free
to take every CPU, and were run again held to one CPU with ``taskset``.

The rows of commit e2ae441 give the layout and proof of the decompression
lane with the parser's whole sequences, the synthesis of the top and its
gate-level runs. They were run one at a time in the order of the table, the
layout, the proof and the synthesis on three threads and the simulator held
to one CPU with ``taskset``, while other work kept the machine's load
between 3 and 9. The loads of the last four rows are the nearest readings.

The rows of commit d984075 were held to four cores with ``taskset``. The
synthesis of the top and the first layout of the lane started together, the
synthesis on one thread, and the gate-level runs followed the synthesis on
one CPU beside the layout. The proof of the missed layout was stopped by hand
after 16 minutes without a verdict, to free its cores for the two attempts,
which ran beside each other on two cores each (the first on one core for its
first four minutes). The loads are the nearest readings.

Not run
-------

The following steps were not run, and no figure above depends on them:

- ``make pnr`` as one target (its steps were run one by one, see above);
- layouts and proofs of the five children of ``tmc_top`` other than
  ``tmc_dlane`` on the RTL of commits e2ae441 and d984075, whose RTL is that
  of commit eaf62fe, and ``make pnr-report`` at those commits;
- ``make synth-units`` at commit d984075, so the unit table holds no row of
  the lane's changed units (``tmc_dparse``, ``tmc_dcopy``, ``tmc_dsegq``,
  ``tmc_dobuf``) at that commit;
- ``make synth-units SYNTH_GOAL=speed`` on the RTL of commit 87a2e96, so
  the least periods in the unit table are those of earlier commits;
- layout of the whole top in one run, so paths between units are timed only
  by the synthesis of the top;
- gate-level runs of the routed netlists, and any run with cell delays;
- top-level tests other than ``top_smoke``, ``top_verify``,
  ``top_pasid_spaces``, ``top_page64_latency``, ``top_dict_basic`` and
  ``top_latency`` on the netlist, among them ``top_pasid_latency``;
- a timing of the dispatcher path from ``rr_ptr_r`` to ``resv_hold_r`` alone
  in the synthesis of commit eaf62fe;
- an equivalence check of the whole top;
- DRC beyond the router's own checks, and LVS;
- the LVT and SLVT libraries.
