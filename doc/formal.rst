Formal Proofs
=============

SymbiYosys proves, at small sizes, the properties that simulation misses most
easily: ordering, nothing lost or duplicated, bounds on outstanding work,
exactly one completion per job and progress within a bound. Each proof has a
harness in ``formal/`` that instantiates one unit or a chain of units, places
assumptions on its inputs and assertions on its outputs, and follows one
arbitrary token (a FIFO entry, a burst, a job slot, a descriptor or a
record) chosen by a free input. Because the token is arbitrary, a property
proved for it holds for every token.

Two of the harnesses carry the invariants of the requirement. The
decompression bounds are stated on the parser, the segment queue and the copy
engine together (``tmc_ddecode_fv``), fed with free input bytes. Exactly one
completion per accepted descriptor is proved in two parts that meet at the
completion writer's input. ``tmc_once_fv`` follows a descriptor from its
acceptance by the fetcher through the prefetch slots, the dispatcher and the
job table until the writer releases its job slot, with the writer replaced
by its seam rules. ``tmc_cpl_once_fv`` follows a record through the
completion writer from its hand-over to the release of its job slot and
checks those seam rules.

``tmc_fill_fv`` checks that the match finder's page buffer is always filled
in whole lines. It contains a whole compression lane and states the fill
assertions of ``tmc_cmf_pbuf`` on the beats that the lane's fill queue hands
to the finder, for every sequence of jobs, stops, read errors, halts and
resets at the lane's ports. Its ``dict`` task also takes dictionary jobs and
proves where their loads read and write (see ``doc/verification.rst``).

Yosys reads the sources through ``read_slang`` with ``SYNTHESIS`` and
``FORMAL`` defined, so the units' own concurrent assertions are left out and
each harness property is written as one clocked expression. The same
properties are written as concurrent SVA under ``ifndef FORMAL`` in the same
harness and run in the simulator by the testbenches in ``formal/sim/``.

Running
-------

``make formal`` runs the proof tasks of every ``.sby`` file (all of them, or
those that ``formal/formal.mk`` names for the file) and the nine simulation
testbenches, each as a make target of its own. ``make formal-NAME`` runs the
tasks of ``formal/NAME.sby`` alone, and ``make formal-NAME.TASK`` one of
them. It fails when a proof ends in anything other than a pass (a
failed assertion, an undecided induction or a tool error) and when a
testbench fails an assertion or follows too few tokens. ``make formal-proofs``
and ``make formal-sim`` run the two halves alone. Results and traces are
written to ``build/formal/``.

Proof tasks that prune assertions with ``chformal`` first check that the
kept set is not empty, so that a wrong selection fails instead of proving
nothing. The decompression proof is split into five tasks that meet at the
seam between the parser and the segment queue. The ``input`` task proves the
input bounds, and the ``push`` task proves the parser's side of the seam
(``g_push``: at most four pushes a cycle, only with queue room and not once
done, none of zero length, all ending inside the page, a match with at most
16 literals ahead of it and fewer than its length, a literal segment of at
most 16 bytes) and ``g_commit``: every match that the queue holds at its
input has a nonzero offset and starts no further back than the dictionary's
first byte, unless the parser takes the pushes back in that cycle. A match
starts at its segment's start plus the segment's literals, so the rule reads
``offset + len <= end + lits + dictionary``. Its lemma ``l_pend_pair`` ties
a held match that breaks the rule to the second sequence of a pair, which
is always in slot 1 and whose offset the parser checks a cycle late. The
``queue``, ``op`` and ``lines`` tasks
replace the parser's outputs with free values (``cutpoint``) and assume
``g_push``. The ``queue`` task also assumes ``g_commit`` and proves the
lemmas on the queue's pointers, lengths, offsets (``l_held_offsets``) and
head registers, the copy engine's page register, the literals it has placed
from a partly issued head (``l_queue_head``) and the layout's result
(``l_layout_ends``). The ``op`` task assumes these and proves
``a_op_in_page`` with the lemmas on segment ends, and ``a_read_in_dict``:
every match in the copy engine's resolve stage, whose far reads it issues,
starts no further back than the dictionary's first byte (page position 0
for a job without one), with the lemma ``l_lay_offsets`` on the layout. Both
are stated at the match's first byte in the issue (``mstart``), behind the
slot's literals. The
``lines`` task also assumes ``a_op_in_page``. No task assumes what a later
one proves, so the chain is sound. The time bounds have a proof file of their
own, ``ddecode_time.sby``, run by ``formal-ddecode_time``. Its ``stall``
task proves that a running job never spends eight counted cycles in a row
without consuming an input byte or writing an output byte (``a_stall``),
assuming ``g_push`` and the queue lemma ``l_queue_ends`` of the ``op`` task.
Its ``cycle`` task proves that a job ends within 4,240 counted cycles
(``a_cycle_bound``), assuming ``a_stall``, which the ``stall`` task proves,
and ``a_op_in_page``, which the ``op`` task proves. The completion writer proof is split the same
way into three tasks. The ``jobs`` task proves that every record in the writer
holds its own job slot (``l_jobs``) and ``a_release_held``. The ``writer`` task
assumes ``l_jobs`` and proves the lemmas over the writer's FIFOs, beat
registers and slot counters, and the ``follow`` task assumes all of these and
proves the followed record's lemmas with ``a_one_record`` and
``a_release_written``. Each harness also has a cover task that reaches a
followed token at the far end of its unit. The lemmas (``l_*``) exist only in
the proofs, except those of the completion writer, which its simulation twin
also checks.

Three injected faults were run against the proofs. A FIFO that never counts
down fails ``a_count_tokens``, and a write engine whose B job mux selects on
``tag_held`` fails ``a_b_job`` at step 6. A job table whose slot stays in
``SLOT_DONE`` after its load leaves the induction undecided, which the
target also reports as a failure.

Each new proof was also run on a copy of the RTL with one line changed. A
parser whose token check lets the literals end one byte past the stated
length (``CLIP_W'(lit_a) > rem_clip`` in place of ``CLIP_W'(1) +
CLIP_W'(lit_a) > rem_clip``) leaves the ``input`` task of ``formal-ddecode``
undecided on ``l_parse_step``. A dispatcher that does not pop the head of an
aborting queue (``o_pf_pop_valid = pop_go && !i_q_aborting[grant]``) leaves
``formal-once`` undecided on ``a_alloc_pop``. Two faulty copies of the
completion writer were run against ``formal-cpl_once``. One drops the W beat
pushed while a burst is still open (``w_push = close_old || close_new``), and
its ``follow`` task ends undecided on ``l_copies`` and ``l_follow``. The other
queues a response even when it has just retired the burst's only record
(``answer_push = i_wr_b_valid``), and its ``writer`` task ends undecided on
``l_bursts`` and ``l_records``. The target fails on both. A bounded run of the
same harness without the lemmas (``abc bmc3``, 16 cycles, outside the target)
fails ``a_release_written`` at step 10 for the first copy and at step 8 for
the second.
A copy engine whose layout ignores the remainder of a partly copied head
segment (``rem = i_seg[s].len`` in place of ``rem = (s == 0 &&
head_partial_r) ? head_rem_r : i_seg[s].len``) copies that segment again
and runs past the page. It leaves the ``queue`` task of ``formal-ddecode``
undecided on ``l_layout_ends``, while ``op``, which assumes that lemma,
still passes. A bounded run of ``a_op_in_page`` alone on that copy (24
cycles, ``smtbmc bitwuzla``, outside the make targets) fails at step 23.

The fill proof was run on two such copies. A lane that pushes an odd beat
into the fill queue whenever the beat itself is good, instead of exactly when
its even partner was pushed (``rx_r[beat_slot_r][0] ? beat_keep :`` in place
of ``rx_r[beat_slot_r][0] ? even_pushed_r :``), leaves the ``prove`` task of
``formal-fill`` undecided on ``l_word_pair``, ``l_word_parity`` and
``l_wr_parity``. The ``bmc`` task of ``fill.sby``, which drops the lemmas,
fails ``a_fill_odd_completes_line`` at step 15 on that copy: an even beat is
dropped at the queue input because its job has halted, and its odd partner is
written to the buffer. The simulation twin passes on this copy with seed 1,
because the fault needs a halt that starts after one even beat has left the
queue and before the next one arrives. A lane that writes every odd beat
(``fill_head.beat[0] ? 1'b1 :`` in place of ``fill_head.beat[0] ?
even_written_r :``) fails ``a_fill_odd_completes_line`` in the ``bmc`` task
at step 11 and in the simulation twin, and leaves the ``prove`` task
undecided.

A parser whose offset checks let an offset reach one byte before the
dictionary (``rest > bound + 1'b1`` in place of ``rest > bound`` in its
function ``beyond``) leaves the ``push`` task of ``formal-ddecode``
undecided on ``g_commit`` and ``l_pend_pair``.

The time bounds were run on two copies of the RTL with one line changed in
each. A parser that counts itself starved in the literal state while it holds
fewer than two bytes (``avail_r < 7'd2`` in place of ``avail_r == '0``) waits
forever when the last literal of the source is the only byte left in its
window. The ``stall`` task of ``formal-ddecode_time`` fails its induction on
``l_stall_body``, and a bounded run of 20 cycles reaches ``a_stall`` at step
18 with a 19-byte source whose 17 literals end at its last byte. A copy
engine that issues only while two or more segments are queued
(``i_seg_count > 5'd1`` in place of ``i_seg_count != '0``) never copies the
last segment of a page, and the ``stall`` task fails its induction on
``l_stall_queue``.

Sizes
-----

The FIFO is proved at depths 1, 3 and 4 with 8-bit data, and the register
slice with 8-bit data. The AXI engines and the job table keep the package
sizes (9 requesters, 8 bursts per ID, 32 outstanding, 32 job slots). The AXI
harnesses pass 3 address bits and 2 data bits to the engines and tie the rest
to zero. The engines only carry these bits, so narrowing them loses no case,
and it keeps the models small enough for the solvers.

The decompression harness decodes into a 256-byte page (four lines) from
sources of up to 273 bytes, the input bound of a 256-byte page. The page size
reaches the parser and the copy engine as an input, so no RTL parameter was
needed. The 16-entry segment queue, the 128-byte copy window and all widths
keep their shipped values. Every job may have a 64-byte dictionary, chosen
by a free input when it starts, which reaches the parser and the copy engine
as their dictionary size, so the proofs cover jobs with and without one. The
dictionary load itself is not in the harness, because it runs before the
parser and the copy engine start. The parser's 64-byte window register is replaced
by a free value in every cycle (Yosys ``cutpoint``), which covers every input
byte sequence. A read error, a history error and a stop all end the job in the
same drain, so one free input stands for the three. History read data and
the write side's line drain are free.

The copy engine takes every page of at most 4 KB as a 4 KB job
(``small_r``), so the 256-byte page runs its four far read ports, with up
to four far matches an issue. The two-port rules of 16 KB and 64 KB jobs
are outside the proofs. Data on all four ports is free, and no harness
property names a port. That a match starting in the dictionary reads port
0, and that ports 2 and 3 read only inside the first 4 KB, are assertions of
the copy engine itself and are checked in simulation only (the simulation
twin included). A cover of an issue with four far reads was tried in the
``cover`` task at its depth of 16. Its search of step 12 alone ran past ten
minutes, so the cover was left out, and the twin counts these issues
instead.

The exactly-once harness uses two queues with rings of eight descriptors and
one compression and one decompression lane in service, the other six being
out of service. Job slots (32) and prefetch slots (four per queue) keep the
package sizes. Each abstract lane holds one job and reports done, an error or
nothing in any cycle, so a lane can hang until the watchdog or an abort
stops it, and longer. The prefetch RAM's read data and the watchdog expiries
are free values (``cutpoint``), which covers every descriptor and every expiry
time. The completion writer harness uses two queues with eight-record
completion rings and the writer's own sizes (eight bursts outstanding, four
beats a burst, a 32-entry info FIFO). It counts the records held per queue
from the job slots that the writer holds, each slot naming the queue it was
handed over with.

The fill harness keeps the lane's shipped sizes: two 4 KB page slots or one
16 KB or 64 KB page in the 64 KB buffer with its 11-bit beat indices, the
24-beat fill queue over its RAM macro model, the two-entry
output stage and the page buffer's staging and write registers. The parts of
the lane that only read the buffer or consume its output are replaced by free
values (``cutpoint``): the scan, hash table, measurement, selector and
extension of the finder, the sequence encoder and the output packer. The
classifier keeps its timing and slot registers, and only its word compare is
free, so a page result still comes two cycles after the page's last beat. The
page buffer's banks and SECDED decoders are left out, so buffer read data,
literal responses and ECC errors are free. Every behaviour of the removed
parts is therefore covered: any sequence stream and page end of the finder,
output-limit halts at any time, a pattern result at the end of any page, and
finder ECC errors that stop a job. The beat data takes no part in the properties and
drops out of the model, which keeps about 680 bits of state.

Results
-------

Unbounded results come from ``abc pdr`` or from k-induction (``smtbmc
yices``, or ``smtbmc bitwuzla`` for the push, queue, op, lines, stall and
cycle tasks of the decompression proofs, for the completion writer and for
the read engine's induction tasks, ``mode prove``). Bounded results come from ``abc bmc3`` and hold for
the stated number of cycles after reset. Induction proofs carry lemmas
(``l_*``) that tie the harness counters to the unit's own state. The lemmas
are proved together with the properties, or in an earlier task of the same
file that the later ones assume.

.. list-table::
   :header-rows: 1
   :widths: 44 13 11 12 7 13

   * - Property
     - Unit
     - Engine
     - Depth
     - Result
     - Target
   * - No entry lost, duplicated or reordered (``a_order``), occupancy equals pushes less pops and never exceeds the depth, ready and valid follow the count, output stable while stalled, flush empties
     - ``tmc_fifo``
     - abc pdr
     - unbounded
     - pass
     - ``formal-fifo``
   * - Same token and occupancy properties, at most two entries held
     - ``tmc_reg_slice``
     - abc pdr
     - unbounded
     - pass
     - ``formal-reg_slice``
   * - Every R beat reaches the requester of its ID two cycles after the bus handshake with its data, response and last flag, AR IDs in range
     - ``tmc_axi_rd``
     - abc pdr
     - unbounded
     - pass
     - ``formal-axi_rd``
   * - Bursts open on the bus at most 32 in all and 8 per ID
     - ``tmc_axi_rd``
     - k-induction
     - unbounded (depth 4)
     - pass
     - ``formal-axi_rd``
   * - The k-th AR of an ID carries the k-th request of that requester, with its PASID, valid and privileged bits on ``ARMMUSSID``, ``ARMMUSSIDV`` and ``ARPROT[0]``, and every beat of its burst carries that request's job
     - ``tmc_axi_rd``
     - k-induction
     - unbounded (depth 4)
     - pass
     - ``formal-axi_rd``
   * - Every B reaches its requester with the job of that requester's k-th burst, one B a cycle, AW IDs in range, at most 32 in all and 8 per requester from grant to B
     - ``tmc_axi_wr``
     - abc bmc3
     - 10 cycles
     - pass
     - ``formal-axi_wr``
   * - Every B returns the beat index issued with its burst (``a_b_beat_idx``)
     - ``tmc_axi_wr``
     - abc bmc3
     - 10 cycles
     - pass
     - ``formal-axi_wr``
   * - ``o_job_wr_busy`` of a job is high exactly while a lane burst of that job is granted and not answered
     - ``tmc_axi_wr``
     - abc bmc3
     - 10 cycles
     - pass
     - ``formal-axi_wr``
   * - W beats of a burst are taken from its own requester, in AW order, with ``WLAST`` on the last beat only
     - ``tmc_axi_wr``
     - abc bmc3
     - 10 cycles
     - pass
     - ``formal-axi_wr``
   * - A slot gives exactly one completion per allocation (``a_one_completion``), is offered as free only after its release, and its record carries the tag given at issue
     - ``tmc_job_table``
     - k-induction
     - unbounded (depth 2)
     - pass
     - ``formal-job_table``
   * - A verify job carries the PASID and the dictionary flag kept in its job slot, and the job table offers the slot's queue beside it (``a_verify_dict``)
     - ``tmc_job_table``
     - k-induction
     - unbounded (depth 2)
     - pass
     - ``formal-job_table``
   * - A lane report moves the slot to write wait two cycles later, a drained write wait moves it on one cycle later, and a done slot is loaded for completion after fewer than 32 other loads, so within 32 cycles while ``i_cpl_ready`` is held
     - ``tmc_job_table``
     - k-induction
     - unbounded (depth 2)
     - pass
     - ``formal-job_table``

   * - The parser never consumes a byte past the stated length (``a_ip_in_length``), and a page is reported decoded only with the whole input consumed (``a_done_whole``), for any input bytes
     - ``tmc_ddecode_fv``
     - k-induction
     - unbounded (depth 2)
     - pass
     - ``formal-ddecode``
   * - The parser's pushes are well formed and end inside the page (``g_push``), for any input bytes
     - ``tmc_ddecode_fv``
     - k-induction
     - unbounded (depth 2)
     - pass
     - ``formal-ddecode``
   * - The copy engine's output position never passes the 256-byte page (``a_op_in_page``), given ``g_push``
     - ``tmc_ddecode_fv``
     - k-induction
     - unbounded (depth 2)
     - pass
     - ``formal-ddecode``
   * - Every match the copy engine resolves, and so every far read, starts no further back than the first byte of the job's 64-byte dictionary, or page position 0 without one (``a_read_in_dict``), given ``g_push`` and ``g_commit``, which the ``push`` task proves for any input bytes
     - ``tmc_ddecode_fv``
     - k-induction
     - unbounded (depth 2)
     - pass
     - ``formal-ddecode``
   * - Lines are written only inside the page, in order and once each (``a_line_in_page``, ``a_line_order``), given ``g_push`` and ``a_op_in_page``
     - ``tmc_ddecode_fv``
     - k-induction
     - unbounded (depth 2)
     - pass
     - ``formal-ddecode``
   * - A running job never spends eight counted cycles in a row without consuming an input byte or writing an output byte (``a_stall``), for any input bytes and memory timing, given ``g_push`` and ``l_queue_ends``
     - ``tmc_ddecode_fv``
     - k-induction
     - unbounded (depth 2)
     - pass
     - ``formal-ddecode_time``
   * - A job ends within 4,240 counted cycles (``a_cycle_bound``), given ``a_stall`` and ``a_op_in_page``
     - ``tmc_ddecode_fv``
     - k-induction
     - unbounded (depth 2)
     - pass
     - ``formal-ddecode_time``
   * - The followed descriptor is popped from its own prefetch slot behind the ones accepted before it (``a_pop_slot``, ``a_held``), every pop allocates a job slot and every allocation pops (``a_pop_alloc``, ``a_alloc_pop``), its job slot is not allocated again before its release (``a_no_realloc``), its completion is handed to the writer once (``a_one_handover``), and its slot is released only after that (``a_release_handed``). A job handed to its lane carries the PASID of the queue it was popped from
     - ``tmc_once_fv``
     - k-induction
     - unbounded (depth 3)
     - pass
     - ``formal-once``
   * - A record handed to the completion writer appears on W exactly once before its job slot is released (``a_one_record``, ``a_release_written``), and the writer releases only slots it holds (``a_release_held``)
     - ``tmc_cpl_once_fv``
     - k-induction
     - unbounded (depth 2)
     - pass
     - ``formal-cpl_once``
   * - Every record burst carries the PASID of its queue, each queue's PASID a free constant (``a_burst_pasid``, task ``pasid``)
     - ``tmc_cpl_once_fv``
     - k-induction
     - unbounded (depth 2)
     - pass
     - ``formal-cpl_once``
   * - The page buffer takes an even fill beat only into an empty staging register (``a_fill_even_into_empty_stage``), an odd beat only after the even beat of the same line and with the write register free (``a_fill_odd_completes_line``, ``a_fill_odd_same_line``), a fill write waits at most one cycle (``a_fill_waits_one_cycle``), and an offered beat stays offered and unchanged (``a_fill_handshake_stable``). The fill queue never overflows and never reads the RAM word being written, and at most three read bursts of the lane are open (five with a dictionary load, whose first and last bursts can be short). With dictionary jobs, a dictionary burst is requested only for the job that owns the load and lies in its dictionary, a load starts only for a held job with the flag that is not yet encoding and its slot is not released, the held dictionary is dropped only for a cause, and dictionary and page beats go to their own places in the buffer
     - ``tmc_fill_fv``
     - k-induction
     - unbounded (depth 3)
     - pass
     - ``formal-fill``

The page bound rests on a chain of segment ends. The harness keeps the end
position in the page of every queued segment beside the queue's storage,
and ``l_queue_ends`` states that each segment ends where the next one
starts and the last one ends at the bytes pushed, which never pass the page.
With the chain stated only at the head slot, the induction step did not
finish within 300 s. Each lemma was then proved alone, with the others
assumed, and only the head slot's end after an issue stayed open. An issue can pop four segments, so that step must relate the
layout's clipped sums to four links of the chain at once. Two lemmas close
the gap. ``l_head_ends`` states the ends of the segments in the four head
registers that the layout reads, and ``l_layout_ends`` states that the new
output position, plus the remainder of a partly copied segment, equals the
end of the last segment taken. With them the ``op`` task passes at depth 2.
At depth 1 its induction step fails on ``l_issue_in_page``. Proved in one
task, the same lemmas took about 400 s, so the queue's own lemmas form a
task of their own. Simulation checks the concurrent forms of all of these
properties.

The fill proof passes by k-induction with a depth of three. Its lemmas tie
the harness's record of the lane's open read bursts to the lane's read
counters, slot state and beat counts, and describe the fill queue as a chain
of beats from the last beat popped to the last beat pushed, in which every RAM
word holds a beat of the parity of its address and every even beat is
followed by its odd partner. Without these lemmas, ``abc pdr`` had not
converged after 14 minutes. The lemma ``l_offered`` shows that the beat held
by the lane's ``fill_offered_r`` is always an odd beat. The buffer takes every
even beat in the cycle it is offered, so the hold of an offered even beat
after its job halts never acts. The lemma ``l_big_page`` ties the lane's
whole-buffer flag to the page size of slot 0 and keeps slot 1 to 4 KB jobs.
The cover task reaches a 64 KB job taken by the lane, a line of the second
slot, an odd beat pushed after its job stopped, a dropped even beat, an odd
beat held back after its job halted, and reset with an even beat staged. The
proof takes 64 KB jobs like any other. Its base case and the cover's 24 steps
reach only the first lines of a page, but the induction holds in every
reachable state, so the fill of the lines above 16 KB is proved as well.

Run times on the shared eight-core machine, one target at a time, from
when the tasks of one ``.sby`` file ran side by side in one ``sby`` call. A
time limit counts from the start of its task, front end included, and a task
then also waited within its limit for make's job slots. In a CI run with
formal on four make jobs beside the test and coverage steps, the ``op`` and
``lines`` tasks waited about twelve minutes and ran past a 900 s limit. The
induction tasks of both decompression proof files and of the completion
writer therefore have 1,800 s. The ``op`` task's induction step alone now
takes about 13 minutes. Each task now runs in its own ``sby`` call on one process, so a
wait for a job slot no longer counts against its limit. Its time in CI on two
cores is given under Continuous integration in ``doc/verification.rst``.

==========================  ==============================================
Target                      Time
==========================  ==============================================
``formal-ddecode``          with one segment per sequence and four far
                            reads, the six tasks passed with ``make -j2``
                            on two cores beside ``formal-ddecode_time``, at
                            a load average near 5: ``op`` 819 s, ``push``
                            262 s, ``queue`` 80 s, ``cover`` 45 s, ``lines``
                            32 s, ``input`` 31 s. The three targets took
                            933 s in all.
``formal-ddecode_time``     302 s for ``stall`` and 30 s for ``cycle`` in
                            the same run
``formal-once``             165 s for ``prove`` and 201 s for ``cover``,
                            each run alone
``formal-cpl_once``         113 s for its four tasks with ``make -j2``,
                            before the ``pasid`` task was added
``formal-fill``             45 s for both tasks, and up to 125 s while
                            other jobs ran, before the 64 KB page. With
                            it, 172 s for ``prove`` and 143 s for ``cover``
                            (47 s and 40 s of process time), each run alone
                            with the machine's load average near 30. With
                            dictionaries, 46.6 and 39.8 CPU-s, and 324.7
                            CPU-s for the ``dict`` task
==========================  ==============================================

Before these three targets were added, the full ``make formal`` took four
and a half minutes with ``make -j2`` on two cores.

On the RTL of the 64 KB mode (commit 91c605d, with the widened package of the
commits before it and the page buffer still tiled from ``fakeram7_128x64``),
every task of ``formal-once``, ``formal-cpl_once``, ``formal-job_table``,
``formal-axi_rd``, ``formal-axi_wr`` and ``formal-rd_burst`` passed again
with its depth and bound unchanged, one task at a time on the shared machine
at a load average near 50. The longest were ``once.cover`` (361 s),
``job_table.cover`` (272 s) and ``cpl_once.jobs`` (271 s). ``formal-disp`` is
described under Dispatch to Compression Lanes. ``formal-fill`` was run with
the 64 KB page as given in the table above. In the CI run of commit 7f3f96a
(Continuous integration in ``doc/verification.rst``) the formal step failed
only on ``formal-rd_burst``, whose script did not yet read the models of the
two new page buffer macros (commit f843b19 adds them). On commit c905e1a,
which holds the job table's pairwise ranking of lane errors (commit 29a6a08)
and that script, the ``prove`` tasks of ``formal-rd_burst`` (15 s),
``formal-job_table`` (95 s) and ``formal-once`` (125 s) were run again one at
a time on one core and passed at the depths stated above. No other proof task
was run on that commit.

Assumptions
-----------

The harnesses assume only the seam rules listed below. Other inputs are free,
including reset, which can be asserted in any cycle after the first.

====================  ============================================================
Harness               Assumption
====================  ============================================================
``tmc_axi_rd_fv``     An R beat carries an ID that has an accepted AR without its
                      last beat. Burst lengths on R are not constrained.
``tmc_axi_wr_fv``     A requester whose burst heads the W order has a beat valid.
                      A B carries an ID that has an accepted AW without its B.
                      This allows a B before the W data, which is wider than AXI.
``tmc_job_table_fv``  Allocation takes the offered free slot. Issue, verify take
                      and release name a slot in the state that allows them
                      (``SLOT_ISSUE`` or ``SLOT_VISSUE``, ``SLOT_VQUEUE``, and
                      ``SLOT_CPL`` with its record already taken). Lane reports,
                      errors, aborts, watchdog expiries and write busy flags are
                      free.
``tmc_ddecode_fv``    A job starts only when none runs, with a source of at most
                      273 bytes. Beats come only while the job runs, and no more
                      of them than the source spans. Input bytes, beat timing,
                      stops, the length of a drain, line drain, history data
                      and whether a job has the dictionary are free.
``tmc_once_fv``       A queue is restarted only when it has nothing fetched,
                      held or running, no fetch allowed and no descriptor
                      accepted in that cycle. Descriptor beats come only while
                      the memory owes beats. The fetcher accepts only into a
                      queue with a free prefetch slot, which is its own
                      assertion ``a_slots_bounded`` and is checked in simulation
                      only. The writer releases only slots whose record it
                      holds. Lane reports, errors, aborts, halts, watchdog
                      expiries and write busy flags are free. No queue has a
                      dictionary, and no drop pulse comes.
``tmc_cpl_once_fv``   An offered record stays offered and unchanged until taken.
                      Its job slot is not held by the writer, and its queue
                      holds fewer than seven records, as the fetch credits
                      ensure. One record at a time carries the followed tag. A
                      queue is restarted only with no record of it held or
                      offered. Bursts are answered in order, after their
                      address and last beat.
``tmc_fill_fv``       A 16 KB or 64 KB job is offered only while ``o_idle`` is
                      high, a job's page size is one of the three, and a
                      job's ID differs from the IDs of the jobs the lane holds.
                      The page size is one of the three because the
                      dispatcher takes it from ``desc_page``. The other two
                      rules are proved on the dispatcher by
                      ``formal-disp``. The read engine returns the beats of the
                      lane's accepted bursts in request order, every beat of
                      each burst, with the job of its request.
                      ``formal-rd_burst`` proves this read rule at the lane's
                      ports for a memory that keeps the AXI4 rules (see Read
                      Path). Job offers, stops, request ready, beat timing,
                      responses and data, and write ready are free. In the
                      ``prove`` task no job carries the dictionary flag. In
                      the ``dict`` task a dictionary job is 4 KB or 16 KB,
                      its dictionary has 1 to 256 units and ends below
                      ``2^48``, and the encoder, which is replaced by free
                      values, offers no output while the finder primes the
                      dictionary table.
====================  ============================================================

Simulation
----------

Each testbench drives its harnesses with random traffic that keeps the
assumptions, for 4,000 to 6,000 cycles with rare reset pulses, so that the
concurrent forms of the proved properties and the units' own assertions are
all checked. A testbench fails when fewer tokens than a fixed minimum were
followed to the end, which guards against a run that checks nothing. The
write testbench answers a burst only after its AW and its last W beat.

==========================  ===========================  ==============================
Testbench                   Harnesses                    Result (seed 1)
==========================  ===========================  ==============================
``tmc_fv_common_tb``        FIFO at depths 1, 3 and 4,   pass, 1,711 tokens followed
                            register slice
``tmc_fv_axi_tb``           read and write engines       pass, 104 read beats and 44
                                                         write responses followed
``tmc_fv_job_table_tb``     job table                    pass, 40 completions followed
``tmc_fv_ddecode_tb``       parser, queue and copy       pass, 430 pages decoded, 153
                            engine                       decode errors, 19 stops, 300
                                                         jobs with the dictionary, 371
                                                         cycles reading ports 2 or 3,
                                                         50 reading all four
``tmc_fv_once_tb``          fetcher, dispatcher, job     pass, 84 descriptors followed
                            table, RAS controller        to their release
``tmc_fv_cpl_once_tb``      completion writer            pass, 820 records followed
``tmc_fv_fill_tb``          compression lane with its    pass, 8,908 lines written,
                            finder, encoder and packer   138 jobs done
``tmc_fv_rd_burst_tb``      read engine                  pass, 119 bursts followed,
                                                         207 error beats
``tmc_fv_disp_tb``          fetcher, dispatcher, job     see Dispatch to Compression
                            table, RAS controller,       Lanes
                            abstract lanes
==========================  ===========================  ==============================

The decompression testbench feeds LZ4 blocks of one 256-byte page that it
writes itself (random sequences under the end-of-block rules), half of them
corrupted by bit flips, truncation, a longer stated length or random bytes,
with random beat gaps, line drain and rare stops. Every second job has the
64-byte dictionary, and a third of its matches reach into it. A quarter of
the pages are made of sequences of 0 to 3 literals and 4- to 6-byte matches,
at offsets above 128 wherever the page allows, and the testbench fails unless
at least 10 cycles read all four far ports. The exactly-once testbench
drives the fetcher with valid and malformed descriptors, read errors, aborts
and halts followed by restarts, lanes that finish, fail or hang until
stopped, a watchdog of 6 to 15 cycles and lane write errors, and it fails
unless completions with the statuses ``SUCCESS``, ``DESC_ERR``, ``ABORTED``,
``TIMEOUT``, ``RD_ERR`` and ``WR_ERR`` were all seen. The writer testbench
offers records of two queues with random write responses, error responses
and restarts.

The fill testbench runs the whole lane, with nothing replaced, for 60,000
cycles. It offers 4 KB, 16 KB and 64 KB jobs in byte and word mode, with
pages of random words, zeros or a few small values and output limits from 16
bytes to 16 KB, so that jobs also halt as patterns or over the limit. Reads are
answered with random gaps and rare SLVERR and DECERR responses, random jobs
are stopped, write beats are pulled only for accepted bursts, and reset is
pulsed. The run fails unless lines were written, beats were dropped, and jobs
were stopped and ended with read errors. With seed 1 it drops 130 beats,
stops 17 jobs, ends 12 with read errors and resets the lane 4 times.

The first seven testbenches also pass in Verilator 5.052 (``--binary --assert``).
The fill testbench also passes in Verilator 5.052 with random reset values
(``+verilator+rand+reset+2``, seed 1).

Read Path
---------

``tmc_rd_burst_fv`` proves the read rule that the fill proof assumes, that
every requester of the read engine receives exactly the beats of the bursts
it asked for, in the order it asked, with the last flag on the last beat of
each burst and the job of its request. The harness instantiates ``tmc_top``.
The proof script reads the control block, the scheduler, the lanes and the
write engine as black boxes (``read_slang --blackboxed-module``) and turns
their outputs into free values in every cycle (``cutpoint -blackbox``). What
is left is the read engine and the logic of ``tmc_top`` between the engine
and the requesters, and every requester is observed at its own ports. The
fetcher is wired to the engine directly. The requests of every lane pass its
one-entry border register (``g_rd_border``), and the beats of the
decompression lanes pass the register ``dlane_beat_r``. The ports of a
compression lane are therefore the ``o_rd_req`` and ``i_rd_beat`` ports of
``tmc_clane`` that ``tmc_fill_fv`` drives. Because the lanes and the fetcher
are cut, their requests are free, and may change or be withdrawn before they
are taken.

A free input picks one requester at reset, and another picks one of its
bursts when the requester's port takes it. The harness counts the bursts
taken at the request port, the last beats delivered at the beat port, and
the beats delivered since the last one. These properties are proved:

==================  ==========================================================
Property            Statement
==================  ==========================================================
``a_beat_open``     A beat reaches the requester only while one of its bursts
                    has been taken and has not had its last beat.
``a_beat_last``     A beat of the followed burst carries the last flag exactly
                    when it is beat ``beats_m1`` of the burst, counted from 0
                    after the last beat of the burst before. The burst
                    therefore gets ``beats_m1 + 1`` beats, and the beat after
                    its last one belongs to the next burst.
``a_beat_job``      Every beat of the followed burst carries the job of its
                    request.
``a_beat_resp``     Every beat carries the response of the R beat it came
                    from.
``a_ar_len``        ``ARLEN`` is at most 7, so the harness keeps three bits of
                    it for each burst.
``a_ar_pasid``      The AR of the followed burst carries the PASID, valid and
                    privileged bits of its request, through the border
                    register and the AR slice.
==================  ==========================================================

Since the requester and the burst are arbitrary, the properties hold for
every burst of every requester. A beat with ``SLVERR`` or ``DECERR`` counts
as a beat of its burst like any other. The engine neither drops nor marks
it. It passes the beat on with its response (``a_beat_resp``) and its data
(``a_beat_payload`` of ``formal-axi_rd``, at the engine's ports), and the
requester records the error and discards the data (``tmc_clane`` keeps the
beat out of the fill queue but counts it). The beats of a burst at the
requester are therefore all ``ARLEN+1`` beats, whatever their responses.
This is the read model of ``tmc_fill_fv``, in which the bursts taken at the
lane's port are answered in the order taken, every beat of each, with the
last flag set by the beat's place in its burst and the job of its request,
and with free timing, data and responses.

The memory is free within these rules of AXI4, which are the only
assumptions:

* Its state is reset with the engine, so no burst is open after reset.
* Every R beat carries an ID that has an accepted AR without its last beat.
* On the followed ID, the bursts return in AR order, and ``RLAST`` is high
  on beat ``ARLEN`` of each burst and on no other, so each burst gets exactly
  ``ARLEN+1`` beats.

``ARREADY``, the timing of ``RVALID``, the interleaving of IDs, ``RDATA``
and ``RRESP`` (all four codes, per beat) are free. On the IDs that are not
followed only the second rule is assumed, which every AXI4 memory keeps.

To state the third rule, the harness keeps for the followed ID what a memory
keeps: the ``ARLEN`` of every accepted AR in order, in eight entries (the
engine holds at most eight bursts per ID, ``l_bus_open``), and the index of
the next beat. A trail of three registers records each R beat of the
followed ID (burst number, index, burst length, last flag and response)
until it reaches the port. The induction lemmas tie the harness counters to
the border register, the AR slice, the memory entries and the engine's tag
FIFO, and place the followed request's length and job in each of them.
``l_walk`` states that, starting from the port's burst number and beat count
and stepping over the beats still in the pipeline, one arrives at the
memory's burst number and beat index. The table gives the results of ``make
formal-rd_burst`` for the RTL of commit 3255d6f, whose ``tmc_top``
registers the lanes' reports.

==========  ======================  ===========  ==================  ======
Task        Engine                  Depth        Result              Time
==========  ======================  ===========  ==================  ======
``prove``   k-induction, ``smtbmc   unbounded    pass                36 s
            bitwuzla``              (depth 4)
``cover``   ``smtbmc bitwuzla``     24 cycles    all three covers    124 s
                                                 reached, the last
                                                 at step 15
==========  ======================  ===========  ==================  ======

``make formal-rd_burst`` runs both tasks side by side and took 125 s, with
the machine's load average near 38. In an earlier run, on the RTL of commit
613a4ee and with the load near 28, it took 69 s. With ``smtbmc yices`` the
two tasks took 197 s and 286 s under that load, so both use Bitwuzla.

The cover task reaches the end of an eight-beat burst that follows another
burst of its requester (``c_long_burst``), a burst of a decompression lane
that ends with an ``SLVERR`` beat (``c_dlane_error``), and the third burst
of compression lane 1 through its border register (``c_clane_border``).

Two copies of the RTL with one line changed were run against the proof. An
engine that never passes on a last beat (``r_valid_r && !r_last_r && (r_id_r
== AXI_ID_W'(r))`` for ``beat_valid_nxt[r]``) leaves the ``prove`` task
undecided on ``l_stage``, and the ``bmc`` task of ``rd_burst.sby``, which
drops the lemmas, fails ``a_beat_last`` at step 8. A border register that
takes a lane's request whenever it is valid, also while it still holds the
one before (``if (lane_ar_valid[lane]) begin`` in place of ``if
(lane_ar_valid[lane] && lane_ar_ready[lane]) begin`` in ``tmc_top``), fails
the ``prove`` task at step 3 on ``l_tracked_border``, and the ``bmc`` task
fails ``a_beat_job`` at step 8. ``make formal-rd_burst``, run in a copy of
the repository with each change, fails on both (on the first copy the cover
task fails too, because no burst ends).

The simulation twin ``tmc_fv_rd_burst_tb`` runs in ``make formal-sim``. The
simulator cannot cut units, so outside the proof (without ``FORMAL``) the
harness holds the read engine alone, observed at its own ports. The border
registers and the beat register of ``tmc_top`` are therefore proved here but
simulated only in the top-level tests. The testbench offers random requests
inside one 256-byte block on all nine requesters. Its memory answers every
ID in AR order with ``ARLEN+1`` beats, chooses among the IDs with open
bursts at random, leaves one cycle in four idle, and returns ``SLVERR`` and
``DECERR`` on one beat in sixteen each. The memory rules are checked on it
as assertions (``m_rid_open``, ``m_rlast``). It runs 20,000 cycles with rare
reset pulses and fails unless at least 80 followed bursts ended and 20 error
beats reached the followed requester. With seed 1 it passes with 119 bursts
followed and 207 error beats, and in Verilator 5.052 (``--binary --assert``)
with 103 bursts and 221 error beats. On the copy that never passes on a last
beat, it fails ``a_beat_open``, ``a_beat_last`` and ``a_beat_job``, and the
engine's own ``a_beat_from_r``.

Dispatch to Compression Lanes
-----------------------------

``tmc_disp_fv`` proves the two rules that the fill proof assumes, stated at
the job port of each compression lane, and the order in which a lane is
reserved:

- ``a_offer_big_idle``: in every cycle in which the job offer to lane l is
  valid and is a 16 KB or 64 KB job (``o_cjob_valid[l]`` and ``o_cjob.page``
  not ``PG_4K``), that lane's ``o_idle`` is high. Before the 64 KB mode this
  assertion was ``a_offer_16k_idle`` on ``o_cjob.page_16k``, and the runs
  recorded below on older RTL use that name.
- ``a_offer_id_free``: in every cycle in which the job offer to lane l is
  valid, its job ID differs from the ID of every job that lane holds. A lane
  holds a job while the slot that took it is in use (``used_r`` of
  ``tmc_clane``), from the cycle after it takes the job to the cycle before
  its done report is presented.
- ``a_resv_order``: in every cycle in which the dispatcher makes a
  reservation for a head that had the dictionary flag in the cycle before,
  and a lane in service has a tag naming that head's queue, the lane it
  reserves is the lowest such lane, and the reservation is marked as made
  on the lane holding the dictionary (``resv_hold_nxt``). Otherwise it is
  not so marked, and the lane it reserves is the lowest lane in service that
  held one 4 KB job in the cycle before, else the lowest that held two,
  else, only when every lane in service held a 16 KB or 64 KB job, the
  lowest of those. The harness computes the lanes' contents from its own
  lanes' slots and the tags from its own copy of the tag rules (set by a
  hand-off with the flag, which wins over a drop, and cleared by the lane's
  drop, the queue's drop and a 64 KB hand-off), not from the dispatcher's
  signals. The queue of the reservation is the dispatcher's.
- ``a_resv_leaves_big``: when a reservation that is not marked as made on
  the lane holding the dictionary sits on a lane that holds a 16 KB or
  64 KB job, and a lane in service held one or two 4 KB jobs in the cycle
  before, the reservation is gone in the next cycle. The harness again takes
  both from its own lanes. A new reservation is then made by the order of
  ``a_resv_order``.
- ``a_offer_dict_lane``: in every cycle in which the job offer to lane l is
  valid and has the dictionary flag, every job with the flag that the lane
  holds is of the offered job's queue. The harness keeps the flag and the
  queue of each job its lanes hold, the queue taken from the base of
  ``cjob.dict_cfg``, which names the queue in the harness's dictionary
  registers. So a job with the flag goes only to a lane that holds its own
  queue's dictionary (loaded, loading or reloading after a drop) or holds no
  job with the flag.
- ``a_offer_dict_load``: in every cycle in which the job offer to lane l is
  valid and asks for a load (``cjob.dict_load``), the lane holds no job
  with the flag.

The first two and the last two are checked in every cycle after the first, reset cycles
included, because a lane can take a job in the first cycle of a reset.
Neither depends on the lane's ready, so both are stronger than the
assumptions of ``tmc_fill_fv``, which apply only while the lane is ready.
``a_resv_order`` and ``a_resv_leaves_big`` are checked outside reset.

In ``tmc_top`` the lanes' ``o_idle`` and ``o_job_ready`` reach the
dispatcher as wires, and the offer comes from the dispatcher's issue stage
register. The lane of a 16 KB or 64 KB job is picked in the pop cycle from the idle
flags of that cycle and offered from the next cycle on, for as many cycles
as the lane keeps its ready low. The pick excludes the lane that the issue
stage holds in the pop cycle, so no job can reach the picked lane between
the pick and the offer. The descriptor offered is read from the prefetch RAM
in the pop cycle, so the proof also covers the agreement between the class
used for the pick and the page size bits seen by the lane.

The lanes' done and error reports reach the scheduler through one register
stage in ``tmc_top`` (``cdone_valid_r``, ``cdone_r``, ``cerr_valid_r`` and
``cerr_r``, and ``ddone_valid_r``, ``ddone_r``, ``derr_valid_r`` and
``derr_r`` for the decompression lanes). Each valid bit is reset, and each
payload is loaded only while its valid is high. A lane frees its slot and
raises ``o_idle`` in the cycle in which it presents the done report, so the
dispatcher can pick the lane and offer it a job one cycle before the
scheduler sees the report of the job that left. The harness has the same
register stage between the abstract lanes and the scheduler, and the lanes'
idle flags and ready reach the dispatcher as wires, as in ``tmc_top``.

The harness contains ``tmc_desc_fetch`` and ``tmc_sched`` (dispatcher, job
table and RAS controller) as shipped, with the package sizes: four
compression and four decompression lanes, 32 job slots and four prefetch
slots a queue. Two of the 16 queues are driven, with rings of eight
descriptors, and the others are held empty. Queue enables, aborts, halts
after descriptor read errors, restarts, queue weights from 0 to 3, lanes
taken out of service and returned in any cycle, watchdog expiries and reset
in any cycle after the first are free, so the reservation is followed
through all of them. Descriptor contents are free, as are write responses,
write busy flags and completion ready.

Every queue of the harness has a dictionary register set of its own, with a
size of one unit and the queue's number as its base, so a descriptor with
the dictionary flag is classed by its other fields. The head's flag
(``i_pf_dict``) is the fetcher's own ``o_pf_dict``, bit 13 of the
descriptor that the issue stage then offers. The fetcher is told that every
queue has a dictionary, so check 7 is left to ``sched_unit`` and
``ctl_unit``. The drop pulses of the queues and of all eight
lanes are free in every cycle.

The lanes are abstract. Each is an over-approximation of the real lane at
its port, so that every behaviour of ``tmc_clane`` and ``tmc_dlane`` there
is one of the abstract lane's.

====================  ============================================================
Lane                  Behaviour
====================  ============================================================
Compression           Two slots, as in ``tmc_clane``. Ready is a free input
                      while no slot is held, high while one 4 KB job is
                      held, and low while both slots or a 16 KB or 64 KB
                      job are held. An offered job is taken when ready is
                      high, into the lowest free slot.
                      ``o_idle`` is high exactly while no slot is held, so it
                      falls only in the cycle after a job is taken. In any
                      cycle the lane can end any job it holds, and its slot is
                      freed in the same cycle as its done report is presented
                      at its port. An error report for a held job can come in
                      any cycle.
                      Stops are ignored, since a job can end at any time.
Decompression         One job. Ready is free while the lane is empty, and done
                      or error reports for the held job come in any cycle.
====================  ============================================================

The real compression lane takes no job in the cycle after reset, none
beside a 16 KB or 64 KB job and none beside two jobs, takes one whenever
it holds a single 4 KB job, and it ends a job only after its reads,
classification and output. Its ready is therefore one value of the abstract
lane's, and its idle flag rises no earlier than the abstract lane's can.
Before the 64 KB mode the abstract lane could also refuse a job while it
held one 4 KB job. That freedom was removed because the reservation order
tells one 4 KB job from two by the lane's ready. The
seam rules are those of ``tmc_once_fv``: a queue is restarted only when it
has nothing fetched, held or running, descriptor beats come only while the
memory owes beats, the completion writer releases only a slot whose record
it holds, and the fetcher accepts a descriptor only into a queue with fewer
than four prefetch slots in use. The last is the fetcher's own assertion
``a_slots_bounded`` and is checked in simulation only. It also rules out a
prefetch RAM read of the row written in the same cycle, which the macro
model returns as X.

``disp.sby`` has four tasks. ``formal-disp`` runs ``idle``, ``ids`` and
``cover``, and ``bmc`` is run on faulty copies only.

- ``idle`` proves ``a_offer_big_idle``, ``a_resv_order`` and
  ``a_resv_leaves_big`` by k-induction with six lemmas. ``l_ram_class``:
  the page size bits in every row of the prefetch RAM agree with the class
  kept beside it. ``l_lane_big``: a lane that holds a job holds a 16 KB or
  64 KB job exactly when the dispatcher's ``lane_big_r`` of that lane is
  set, and then holds no other. ``l_resv_pick``: the dispatcher's registered
  reservation pick equals the harness's registered expectation.
  ``l_small_held``: the dispatcher's registered flag of a lane with 4 KB
  jobs (``small_held_r``) equals the harness's own. ``l_tags``: the
  dispatcher's tag of every compression lane is the one-hot form of the
  harness's tag. ``l_head_dict``: the dispatcher's registered blocked heads
  with the flag are its registered blocked heads whose flag the harness saw
  in the cycle before. The job table's free
  slot and the RAS controller's verify request are replaced by free values (``cutpoint``),
  and the two seam rules that refer to the job table are dropped, so any
  slot allocation and any verify traffic is covered. The prefetch RAM is
  kept with its macro model.
- ``ids`` proves ``a_offer_id_free`` by k-induction, without the assertions
  and lemmas of ``idle``. The prefetch RAM's read data is free. Its lemmas state that every job held by a lane, reported by
  a lane or registered by the job table and not yet merged is in
  ``SLOT_RUN`` (or ``SLOT_VRUN`` on a decompression lane) and that no two of
  them are the same job (``l_owners_run``, ``l_owners_differ``), and that the
  issue stage holds a slot in ``SLOT_ISSUE``, or ``SLOT_VISSUE`` with the
  verify job of the same slot (``l_stage``). A job waiting in the report
  register is one of these, so it is no longer held by its lane and still
  running in the job table. Together these also keep the offered ID apart
  from that of a job whose done report is presented, waits in the report
  register or waits in the job table's input register, so the rule holds
  until the report is taken. The same task proves ``a_offer_dict_lane`` and
  ``a_offer_dict_load``, because the dispatcher counts a lane's jobs with
  the flag by job ID, which only the real job table keeps apart. Their
  lemmas are ``l_tags`` and ``l_head_dict`` as in ``idle``, and three more.
  ``l_dict_count``: the dispatcher's count of a lane's jobs with the flag
  equals those the lane holds plus those whose done report is presented or
  waits in the report register. ``l_slot_dict``: the dispatcher's flag bit
  of every such job's slot is the job's flag. ``l_dict_queue``: two jobs
  with the flag on one lane are of one queue, and the lane's tag is empty or
  names their queue.
- ``cover`` reaches a 16 KB or 64 KB job taken by the reserved lane, a 4 KB
  job taken beside another, and a 16 KB or 64 KB job taken by a lane while
  the done report of its last job still waits in the report register
  (``c_early_16k``). It also reaches a job with the flag taken without a
  load beside a job of its queue (``c_dict_beside``), and a reservation on
  the lane holding a blocked head's dictionary (``c_dict_resv``).
- ``bmc`` checks the rules without lemmas for a bounded number of cycles.

========================================  =======  ===========================  ==========  ======
Property                                  Task     Engine                       Depth       Result
========================================  =======  ===========================  ==========  ======
``a_offer_big_idle``, four lanes          idle     k-induction, smtbmc yices    unbounded   pass
``a_resv_order``, four lanes              idle     k-induction, smtbmc yices    unbounded   pass
``a_resv_leaves_big``, four lanes         idle     k-induction, smtbmc yices    unbounded   pass
``a_offer_id_free``, four lanes           ids      k-induction, smtbmc          unbounded   pass
                                                   bitwuzla
``a_offer_dict_lane``, four lanes         ids      k-induction, smtbmc          unbounded   pass
                                                   bitwuzla
``a_offer_dict_load``, four lanes         ids      k-induction, smtbmc          unbounded   pass
                                                   bitwuzla
16 KB or 64 KB job taken by the reserved  cover    smtbmc yices                 24 cycles   step 13
lane
4 KB job taken beside another             cover    smtbmc yices                 24 cycles   step 12
16 KB or 64 KB job taken, last report     cover    smtbmc yices                 24 cycles   step 13
registered
job with the flag taken beside one of     cover    smtbmc yices                 24 cycles   step 12
its queue, without a load
reservation on the lane holding the       cover    smtbmc yices                 24 cycles   step 11
blocked head's dictionary
========================================  =======  ===========================  ==========  ======

Both induction tasks run at depth 2. The harness's first cycle is forced
into reset and its assertions are not checked there, so the first step of
an induction carries no hypothesis and depth 2 amounts to induction over one
step. Without the lemma, ``abc pdr`` had not converged on the ``idle`` task
after 21 minutes. On the ``ids`` task, before the report register was
added, Yices had not finished the induction step after ten minutes, which
Bitwuzla finished in under a minute. With the report register Bitwuzla
takes 135 s for it.

Three copies of the RTL with one line changed were run against the harness
as it was before it had the report register. A dispatcher that
picks the lane of a 16 KB job from the flags of the cycle before
(``always_ff @(posedge i_clk) c16_ok <= c_base & i_clane_idle;`` in place of
``assign c16_ok = c_base & i_clane_idle;``) fails the induction of ``idle``
on ``a_offer_16k_idle``, so ``formal-disp`` fails. The ``bmc`` task fails it
at step 11: a 4 KB job popped for lane 0 is taken by the lane in the next
cycle, a 16 KB job popped in that cycle is given lane 0 from the flags of
the pop cycle, and it is then offered to lane 0 while the lane holds the
4 KB job. A dispatcher that does not leave out the lane held by its issue
stage (``assign c_base = i_cjob_ready & ~oos_c;``) fails the induction of
``idle`` on ``a_offer_16k_idle``, and the ``bmc`` task fails it at step 11:
lane 0 takes a 16 KB job from the issue stage and still shows idle in that
cycle, so the next 16 KB job popped then is also given lane 0. The simulation testbench fails on this copy with seed
1, through ``a_offer_16k_idle`` and the dispatcher's own
``a_cjob_16k_idle``. A job table that ends a running job as soon as it is
stopped, without waiting for the lane's report (``if (done_hit ||
stop_cause) begin`` in place of ``if (done_hit) begin`` in ``SLOT_RUN``),
fails the induction of ``ids`` on ``l_owners_run``, so ``formal-disp``
fails. The ``bmc`` task, run on that copy with its depth raised to 24
cycles, fails ``a_offer_id_free`` at step 17: a write error response ends
job 0 while lane 0 still holds it, the job's record is taken and its slot
released, and the slot is allocated again and offered to lane 0 as job 0.
With the report register in the harness, the first copy (the pick from the
flags of the cycle before) was run again on the RTL of commit 3255d6f. The
``idle`` task ends undecided, with the induction failing on
``a_offer_16k_idle``, so ``formal-disp`` fails, and the ``bmc`` task fails
``a_offer_16k_idle`` at step 11.

With the reservation order, a copy of the dispatcher that reserves a lane
holding a 16 KB or 64 KB job whenever no lane holds a 4 KB job, without
checking that every lane in service holds one (``resv_pick_found = hold_big
!= '0;`` in place of ``resv_pick_found = every_big;``), was run against the
``idle`` task. Its induction fails on ``l_resv_pick``, so the task ends
without a proof and ``formal-disp`` fails.

The dispatcher of commit c905e1a kept a reservation on a lane that holds a
16 KB or 64 KB job until the head was popped or the lane left service. With
its release term put back in place of the current one, the ``idle`` task
fails its induction on ``a_resv_leaves_big``, so ``formal-disp`` fails.

The simulation testbench ``tmc_fv_disp_tb`` drives the harness for 40,000
cycles with two queues of mostly compression descriptors, a third of them
16 KB and a sixth of them 64 KB, and some decompression and malformed ones. Lanes stall and finish
jobs at random, queues are aborted, halted and restarted, lanes leave and
rejoin service, and reset is pulsed. It fails unless the lanes took at
least 100 16 KB or 64 KB jobs, 100 jobs beside another and 20 16 KB or
64 KB jobs while the done report of the lane's last job was in the report
register, and the dispatcher made at least 20 reservations, with at least
one under each rule of the order. With seed 1 the lanes take 1,999 16 KB or
64 KB jobs, 927 of them before the last report is seen, and 1,121 jobs
beside another, the dispatcher makes 1,440 reservations (906 of a lane with
one 4 KB job, 292 of a lane with two and 242 of a lane with a 16 KB or
64 KB job), and reset is held for 12 cycles in all. Seeds 2 and 3 also pass.
Before the 64 KB mode the same seed gave 1,410 16 KB jobs and 2,185 jobs
beside another, when the abstract lane still took a 4 KB job beside a 16 KB
one.

With ``a_resv_leaves_big`` and ``l_small_held`` added, ``make formal-disp``
passes on the dispatcher that releases a reservation held on a big job. The
three tasks ran one after the other on one core of the shared machine, at a
load average near 10: ``idle`` took 119 s, ``ids`` 131 s and ``cover`` 177 s,
and the covers were reached at the same steps as before. The simulation
twin ``tmc_fv_disp_tb`` passes with seeds 1 to 3, and with seed 1 the
dispatcher makes 1,416 reservations (947 of a lane with one 4 KB job, 264 of
a lane with two and 205 of a lane with a 16 KB or 64 KB job). It was not run
in Verilator.

Before that change, the results in the table were those of ``make
formal-disp`` on the RTL of the 64 KB mode (the dispatcher of commit
91c605d), each task run alone with
``make formal-disp.TASK`` on the shared machine at a load average between
17 and 51. The ``idle`` task took 212 s, ``ids`` 427 s and ``cover`` 879 s.
The figures that follow are those of the RTL of commit 3255d6f, with the
report register in the harness. The three tasks
ran side by side, each with a limit of 1,800 s, on the shared eight-core
machine with a load average between 11 and 44, and the target took 630 s.
The ``idle`` task took 161 s, ``ids`` 529 s and ``cover`` 629 s. Reading,
flattening and pruning the design took about 160 s, 390 s and 460 s of
these, and the solvers the rest. The simulation testbench passes in ``make
formal-sim`` on the same commit, and also with seeds 2 and 3 and in
Verilator 5.052 (``--binary --assert``, seed 1).

Most of the pruning time went to the selection of the cone of the checks
(``select -set coi t:$check %ci*``). ``disp.sby`` now prunes with ``opt_clean
-purge`` alone, because the harness has no outputs and the design has no
kept cells, so the same cells remain (35,493 in the ``ids`` model, the same
count of every type), and only the unused wires and one unused input port
differ. Preparing the ``ids`` model took 43 CPU-s this way against 258 CPU-s
with the selection. All three tasks passed with it, in 112 CPU-s
(``ids``), 99 (``idle``) and 137 (``cover``) on the loaded machine, against
250, 90 and 333 CPU-s in the reference run of the release 1.1 schedule.

The ``idle`` task no longer splits its cells into bit slices before the
purge. In the model script of the dictionary release, ``splitcells`` took
56 of its 69 CPU-s, and the solver needed about 7 CPU-s for the proof. Without
it the task proved the same properties by k-induction at depth 2 with
``smtbmc yices`` in 26 and 30 CPU-s (two runs, one core), against 83 CPU-s
with it on the same day.

Dictionary jobs. The table above is that of the dispatcher with
dictionaries, with every property, depth and bound of before kept. The
fetcher of the same tree still called ``desc_class`` with one argument and
did not elaborate, so the three tasks were run on a copy of the tree whose
fetcher passes 1 as the queue's dictionary presence, which is what every
queue of the harness has. ``idle`` took 104 s, ``ids`` 60 s and ``cover``
90 s, each on one core, and the exactly-once proof (``once.sby``, both
tasks) passes on the same copy. ``make formal-disp`` on the tree itself
fails while the fetcher does not elaborate. The simulation twin passes with seed 1, where the
lanes take 121 jobs with the flag beside one of their queue and 738 with a
load, and the dispatcher makes 435 reservations on a lane holding the
head's dictionary among 1,556. It fails unless there are at least 20, 20
and 5 of these. In the twin, a third of the 4 KB and 16 KB descriptors have
the flag, the lanes' drop pulses come one cycle in 200, and a queue's drop
comes with its restart. The induction lemmas of the dictionary rules were
also checked as assertions in the twin with seed 1 and held.

Two copies of the dispatcher with one line changed were run against the
harness. One that treats every compression lane as holding no dictionary
job (``cdict_free[l] = 1'b1;``) fails the induction of ``ids`` on
``a_offer_dict_load``, so ``formal-disp`` fails. The ``bmc`` task finds no
failure on it within its 12 cycles. One that never reserves the lane holding
a blocked head's dictionary (``resv_hold_lanes[l] = 1'b0;``, before the
per-queue picks were added) fails the induction of ``idle`` on
``a_resv_order``, and the ``bmc`` task again finds no failure within 12
cycles. Both faults are also caught by the unit testbench.

The proof covers the dispatcher, the fetcher, the job table and the RAS
controller, and not the lanes, which are abstract, nor ``tmc_top``, whose
report registers and lane wiring the harness copies. Two of
the 16 queues are driven, so the rules are proved with two queues in
use only. The rule that the fetcher accepts only into a free prefetch
slot is assumed, as in the exactly-once proof.

Mutant M01
----------

Mutant M01 of ``dv/mutants.tsv`` resets the classifier's done slot
(``done_slot_r`` in ``tmc_classify``) to 1 instead of 0, and no test kills
it. ``make formal-m01`` (``formal/m01_equiv.sh``) builds the mutant copy from
its table row in ``build/formal/m01`` and runs eqy on the classifier with and
without the change. Every register starts from its reset value, as after a
reset in the first cycle. The harness ``formal/tmc_classify_eq.sv`` passes
every output through except the done slot, which it shows only as the
compression lane reads it: one compare per page slot, under done valid. That
compare in ``tmc_clane`` is the only reader of ``o_done_slot``. The done flag
and slot are left unmatched, so they are proved together as one sequential
partition, and every other register is matched by name.

On the bare module the proof fails in exactly one partition, the done slot
register, because ``o_done_slot`` differs between reset and the first page
while done valid is low. Through the harness, eqy proves all 834 partitions
equal with ``smtbmc yices`` at depth 4. The run took 31 minutes with two jobs
on a shared machine (16 minutes of processor time), so the target is not part
of ``make formal``. M01 is still listed as known in ``dv/mutants_units.txt``,
because the two waivers that the mutant rules allow are held by M05 and M10.

Mutants M80 and M81
-------------------

Mutants M80 and M81 change lines of the decompression parser
(``tmc_dparse``), and ``dlane_parse_unit`` passes with either. ``make
formal-m80`` and ``make formal-m81`` (``formal/dparse_equiv.sh``) build the
mutant copy from its table row in ``build/formal`` and run eqy on the parser
with and without the change, every register starting from its reset value.
A partition that the sat strategy leaves open after a minute goes to ``abc
pdr``.

M80 resets ``rem_above_r`` to 1 instead of 0. The flag is read only through
``rem_clip``, and while the parser is idle after reset every step choice and
check that reads it is gated by the state. The state stays idle, or goes to
the error state, until a start loads the flag. The state, the flag,
``rem_clip`` and the nets that read it ahead of the state gate (``lits_rem``,
``take_b_at``, ``take_b``, ``take_c_at``, ``take_c``, ``take_d``,
``ext_ok_at``, ``head_fits_at``, ``head_whole``, ``token_starved`` and
``token_last``) are left unmatched, so that the partitions that read them
hold this invariant. Eqy proves all 5,693 partitions equal, 24 of them by
pdr after sat left them open.

M81 makes ``head_short`` true for a literal extension byte of 17 as well.
That byte means 32 literals, more than any chunk, and ``head_fits_at`` is
low for that pick, so neither ``head_chunk`` nor ``head_whole``
changes. ``head_short``, ``head_lits``, ``head_pick`` and ``head_fits_at``
are left unmatched, so that the two readers are proved from the window byte
itself. Sat proves all 5,747 partitions equal.

The runs took 14 and 11 minutes with one job each on a shared machine, so
the targets are not part of ``make formal``. Each setup was also run once on
a copy that differs in behaviour, and sat found partitions that are not
equal: ``head_whole`` for a ``head_short`` that is false for an
extension byte of 16 (``peek[1] < 8'(HEAD_RUNS) - 8'd1``), and ``bchk_nxt``
and ``err`` for a start that loads ``rem_above_r`` with 1. Those runs were
stopped there.

Limits
------

The write engine proofs are bounded to ten cycles after reset. With the
lemmas of ``tmc_axi_wr_fv`` included, k-induction did not finish within five
minutes, so those lemmas are kept in the harness but left out of the bounded
tasks. Ten cycles reach eight open bursts on one ID but not 32 in all, so the
limit of 32 outstanding writes is covered by simulation only.

The job table is proved alone. The dispatcher, the RAS controller and the
completion writer are replaced by the seam rules above, so the claim that
every popped descriptor yields one completion rests on the dispatcher
allocating one slot per pop, which is checked in simulation only. Jobs in
verify mode are outside the progress bound, because they wait for a free
decompression lane.

The exactly-once proof is split at the completion writer's input. The
fetcher-to-writer part is a full proof, but it assumes that the fetcher
accepts a descriptor only into a free prefetch slot, which is the fetcher's
own assertion and is checked in simulation only. The writer part is also a
full proof. Its lemmas state that the followed record has one copy in
the writer (input register, staged record, beat registers or W FIFO) until it
is written, that its info FIFO entry lies behind the records of every burst
answered or sent before its own, and that the last beat of its burst is still
in the W FIFO. The harness numbers the records in info FIFO order and keeps the
number that ends each sent or answered burst, so that a lemma compares a burst
only with the one before it. It also keeps the info FIFO entry of every job
slot, so that no two entries are compared. With sums over the FIFOs and
pairwise job checks instead, Yices did not finish the induction step within
ten minutes. With the present lemmas Yices still ran past 200 seconds on the
job and record lemmas, which Bitwuzla proves in under two minutes, and ``abc
pdr`` without lemmas had not converged after twenty minutes. The lanes are abstract, so the claim covers the lanes'
seam (one done report a job, errors before done) and not their internals.
Verify jobs take part, but a compression lane holds one job here instead of
two.

The input bound is proved for a 256-byte page. On that page a literal run of 270 bytes or more always
overruns the page, so the path from a second literal extension byte into the
literal state is checked only in the lane and unit testbenches on 4 KB pages.
The harness supplies the source's beats and no more, which is the input
buffer's rule, so the proof covers the parser's use of the stated length, not
the read requests. Of the destination page bound, ``g_push``, ``a_op_in_page``
and the line properties are proved.

The time bounds count the cycles of a running job that do not wait on
memory. A cycle waits on memory when the parser is starved while the source
still owes beats and none is offered, or when the copy engine is blocked for
want of a free line while the write side holds lines. A parser that is
starved after the last beat has arrived is counted, so a parser that waits
for bytes that will never come fails ``a_stall``. Cycles of a drain are not
counted, because the drain's length is a free input here. The stall proof
needs no deep induction, because its lemmas bound the stall count by the
state of the job. The count is zero while segments are queued, no more than
the beats taken before the first byte is consumed, at most one inside a
sequence, and at most four while the last lines drain. The cycle proof
carries one lemma (``l_cycle_run``), that the count of a running job stays
within eight times the bytes consumed and written, plus the stall count.

The fill proof covers the lane from its ports to the page buffer's fill port
and rests on the read rule under Assumptions. ``formal-rd_burst`` proves that
rule at the compression lane's ports, through the lane's border register in
``tmc_top`` and the read engine, for every memory that keeps the AXI4 rules
stated under Read Path. The two proofs meet at the lane's read ports and are
not run as one model. A memory that breaks those rules, for example one that
returns more or fewer than ``ARLEN+1`` beats on an ID or a beat on an ID with
no open burst, is outside both proofs. The finder, the encoder and
the packer are replaced by free values, so the proof says nothing about their
own behaviour, only that none of it can break the fill path. The proof is
two-state, and simulation is four-state. An X at the fill port in simulation
is therefore not covered, except that the read of a fill queue RAM word in the
cycle it is written, which the macro model returns as X, is proved never to
happen.

Dictionary loads are outside the fill proof. The harness offers no job with
the dictionary flag, and lemmas keep the lane without a load and its fill
queue without dictionary beats. The dictionary beats share the read path and
the fill queue with page beats, and their fill of the top lines of the buffer
is checked in simulation only (``tmc_clane_tb`` and the top-level dictionary
tests).

The rule that a 16 KB job is offered only to an idle lane is needed. On a copy
of the harness without it, the ``bmc`` task fails
``a_fill_even_into_empty_stage`` at step 11: the 16 KB job is written over a
4 KB job in slot 0 whose beats are still arriving, and those beats are then
counted for the other slot. This rule and the rule on job IDs are proved by
``formal-disp`` for the fetcher, the dispatcher, the job table and the RAS
controller, with abstract lanes (see Dispatch to Compression Lanes), so
neither is an open assumption of the fill proof any more. The read rule
still is. Neither proof contains ``tmc_top``, whose lane wiring the
dispatch harness copies. Without the rule on job IDs, the ``bmc`` task of
``fill.sby`` found no failure within 20 cycles, which proves nothing beyond
that depth.
