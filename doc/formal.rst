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

Yosys reads the sources through ``read_slang`` with ``SYNTHESIS`` and
``FORMAL`` defined, so the units' own concurrent assertions are left out and
each harness property is written as one clocked expression. The same
properties are written as concurrent SVA under ``ifndef FORMAL`` in the same
harness and run in the simulator by the testbenches in ``formal/sim/``.

Running
-------

``make formal`` runs every ``.sby`` file and then the six simulation
testbenches. ``make formal-NAME`` runs the proofs of ``formal/NAME.sby`` alone. It fails when a proof ends in anything other than a pass (a
failed assertion, an undecided induction or a tool error) and when a
testbench fails an assertion or follows too few tokens. ``make formal-proofs``
and ``make formal-sim`` run the two halves alone. Results and traces are
written to ``build/formal/``.

Proof tasks that prune assertions with ``chformal`` first check that the
kept set is not empty, so that a wrong selection fails instead of proving
nothing. The decompression proof is split into four tasks that meet at the
seam between the parser and the segment queue. The ``input`` task proves the
input bounds, and the ``push`` task proves the parser's side of the seam
(``g_push``: at most four pushes a cycle, only with queue room and not once
done, none of zero length, all ending inside the page). The ``op`` and
``lines`` tasks replace the parser's outputs with free values
(``cutpoint``) and assume ``g_push``, and ``lines`` also assumes
``a_op_in_page``, which ``op`` proves. No task assumes what a later one
proves, so the chain is sound. The completion writer proof is split the same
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
keep their shipped values. The parser's 64-byte window register is replaced
by a free value in every cycle (Yosys ``cutpoint``), which covers every input
byte sequence. A read error, a history error and a stop all end the job in the
same drain, so one free input stands for the three. History read data and
the write side's line drain are free.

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

Results
-------

Unbounded results come from ``abc pdr`` or from k-induction (``smtbmc
yices``, or ``smtbmc bitwuzla`` for the push, page and line tasks of the
decompression proof and for the completion writer, ``mode prove``). Bounded results come from ``abc bmc3`` and hold for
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
   * - The k-th AR of an ID carries the k-th request of that requester, and every beat of its burst carries that request's job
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
     - undecided
     - ``formal-ddecode-op``
   * - Lines are written only inside the page, in order and once each (``a_line_in_page``, ``a_line_order``), given ``g_push`` and ``a_op_in_page``
     - ``tmc_ddecode_fv``
     - k-induction
     - unbounded (depth 2)
     - pass
     - ``formal-ddecode``
   * - The followed descriptor is popped from its own prefetch slot behind the ones accepted before it (``a_pop_slot``, ``a_held``), every pop allocates a job slot and every allocation pops (``a_pop_alloc``, ``a_alloc_pop``), its job slot is not allocated again before its release (``a_no_realloc``), its completion is handed to the writer once (``a_one_handover``), and its slot is released only after that (``a_release_handed``)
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

The page task does not finish. Its final induction step was still open
after five minutes with Yices, eleven with Bitwuzla and seven with Boolector,
and ``abc pdr`` had not converged after ten minutes, so the task stops at its
limit of 300 seconds. It runs as its own target, ``formal-ddecode-op``, which
``make formal`` runs and reports as a known failure without failing, while
``formal-ddecode`` runs the other four tasks. The line task assumes
``a_op_in_page``, so its result holds only once the page task passes. Simulation checks the
concurrent forms of all of them.

Run times on the shared eight-core machine, one target at a time. The tasks
of one ``.sby`` file run side by side, and a time limit counts from the
start of its task, front end included.

=====================  ==============================================
Target                 Time
=====================  ==============================================
``formal-ddecode``     the four tasks passed within 130 s
``formal-ddecode-op``  300 s, its time limit
``formal-once``        165 s for ``prove`` and 201 s for ``cover``,
                       each run alone
``formal-cpl_once``    113 s for its four tasks with ``make -j2``
=====================  ==============================================

Before these three targets were added, the full ``make formal`` took four
and a half minutes with ``make -j2`` on two cores.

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
                      stops, the length of a drain, line drain and history data
                      are free.
``tmc_once_fv``       A queue is restarted only when it has nothing fetched,
                      held or running, no fetch allowed and no descriptor
                      accepted in that cycle. Descriptor beats come only while
                      the memory owes beats. The fetcher accepts only into a
                      queue with a free prefetch slot, which is its own
                      assertion ``a_slots_bounded`` and is checked in simulation
                      only. The writer releases only slots whose record it
                      holds. Lane reports, errors, aborts, halts, watchdog
                      expiries and write busy flags are free.
``tmc_cpl_once_fv``   An offered record stays offered and unchanged until taken.
                      Its job slot is not held by the writer, and its queue
                      holds fewer than seven records, as the fetch credits
                      ensure. One record at a time carries the followed tag. A
                      queue is restarted only with no record of it held or
                      offered. Bursts are answered in order, after their
                      address and last beat.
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
``tmc_fv_ddecode_tb``       parser, queue and copy       pass, 474 pages decoded, 109
                            engine                       decode errors, 17 stops
``tmc_fv_once_tb``          fetcher, dispatcher, job     pass, 130 descriptors followed
                            table, RAS controller        to their release
``tmc_fv_cpl_once_tb``      completion writer            pass, 820 records followed
==========================  ===========================  ==============================

The decompression testbench feeds LZ4 blocks of one 256-byte page that it
writes itself (random sequences under the end-of-block rules), half of them
corrupted by bit flips, truncation, a longer stated length or random bytes,
with random beat gaps, line drain and rare stops. The exactly-once testbench
drives the fetcher with valid and malformed descriptors, read errors, aborts
and halts followed by restarts, lanes that finish, fail or hang until
stopped, a watchdog of 6 to 15 cycles and lane write errors, and it fails
unless completions with the statuses ``SUCCESS``, ``DESC_ERR``, ``ABORTED``,
``TIMEOUT``, ``RD_ERR`` and ``WR_ERR`` were all seen. The writer testbench
offers records of two queues with random write responses, error responses
and restarts.

The six testbenches also pass in Verilator 5.052 (``--binary --assert``).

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
the read requests. Of the destination page bound, ``g_push`` and the line properties are
proved, but ``a_op_in_page``, which the line proof assumes, is undecided
within its time limit, as stated under Results. The cycle bound is not proved either. The harness
counts the cycles of a running job that do not wait on memory, and asserts
that fewer than eight of them pass in a row without a byte consumed or
written (``a_stall``), so that a job ends within 4,240 such cycles
(``a_cycle_bound``). Both are checked in the simulation twin only, because
k-induction with a depth of ten, which the stall limit needs, did not finish
its base case within five minutes.
