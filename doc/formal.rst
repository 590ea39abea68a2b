Formal Proofs
=============

SymbiYosys proves, at small sizes, the properties that simulation misses most
easily: ordering, nothing lost or duplicated, bounds on outstanding work,
exactly one completion per job and progress within a bound. Each proof has a
harness in ``formal/`` that instantiates one unit, places assumptions on its
inputs and assertions on its outputs, and follows one arbitrary token (a FIFO
entry, a burst or a job slot) chosen by a free input. Because the token is
arbitrary, a property proved for it holds for every token.

Yosys reads the sources through ``read_slang`` with ``SYNTHESIS`` and
``FORMAL`` defined, so the units' own concurrent assertions are left out and
each harness property is written as one clocked expression. The same
properties are written as concurrent SVA under ``ifndef FORMAL`` in the same
harness and run in the simulator by the testbenches in ``formal/sim/``.

Running
-------

``make formal`` runs every ``.sby`` file and then the three simulation
testbenches. ``make formal-NAME`` runs the proofs of ``formal/NAME.sby`` alone. It fails when a proof ends in anything other than a pass (a
failed assertion, an undecided induction or a tool error) and when a
testbench fails an assertion or follows too few tokens. ``make formal-proofs``
and ``make formal-sim`` run the two halves alone. Results and traces are
written to ``build/formal/``.

Proof tasks that prune assertions with ``chformal`` first check that the
kept set is not empty, so that a wrong selection fails instead of proving
nothing. Each harness also has a cover task that reaches a followed token at
the far end of its unit. The lemmas (``l_*``) exist only in the proofs.

Three injected faults were run against the proofs. A FIFO that never counts
down fails ``a_count_tokens``, and a write engine whose B job mux selects on
``tag_held`` fails ``a_b_job`` at step 6. A job table whose slot stays in
``SLOT_DONE`` after its load leaves the induction undecided, which the
target also reports as a failure.

Sizes
-----

The FIFO is proved at depths 1, 3 and 4 with 8-bit data, and the register
slice with 8-bit data. The AXI engines and the job table keep the package
sizes (9 requesters, 8 bursts per ID, 32 outstanding, 32 job slots). The AXI
harnesses pass 3 address bits and 2 data bits to the engines and tie the rest
to zero. The engines only carry these bits, so narrowing them loses no case,
and it keeps the models small enough for the solvers.

Results
-------

Unbounded results come from ``abc pdr`` or from k-induction (``smtbmc
yices``, ``mode prove``). Bounded results come from ``abc bmc3`` and hold for
the stated number of cycles after reset. Induction proofs carry lemmas
(``l_*``) that tie the harness counters to the unit's own state. The lemmas
are proved together with the properties.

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

The full ``make formal`` took four and a half minutes with ``make -j2`` on two
cores.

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
==========================  ===========================  ==============================

The three testbenches also pass in Verilator 5.052 (``--binary --assert``).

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

The decompression parser's bounds (destination page, stated input length and
a cycle bound set by the page size) are not yet proved.
