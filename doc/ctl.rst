Control units
=============

``tmc_ctl`` sits between the APB port and the rings in host memory. It
contains the register block (``tmc_regs``), the queue manager
(``tmc_queue_mgr`` with one ``tmc_qm_coalesce`` per queue), the descriptor
fetcher (``tmc_desc_fetch``) and the completion writer (``tmc_cpl_writer``).
The fetcher is read requester 0 of the AXI read engine and the completion
writer is write requester 0 of the write engine. Everything visible at the
ports is specified in ``interface.rst``. This section describes the
structures and pipelines, and fixes the outcomes that the specification
leaves to the design.

=====================  ========================================================
Module                 State
=====================  ========================================================
``tmc_regs``           ``CTRL``, ``WDOG_LIMIT``, ``LANE_CTRL``
``tmc_queue_mgr``      per queue: bases, ring sizes, weight, interrupt limits,
                       SQ tail and head, CQ head and tail, phase, free CQ
                       credits, stop and outcome flags, halt cause
``tmc_qm_coalesce``    per queue: record count, timer, interrupt pending
``tmc_desc_fetch``     per queue: fetch index, descriptors in flight, prefetch
                       head and count, slot classes; burst FIFO, request FIFO,
                       prefetch RAM (64 x 256, 1R1W)
``tmc_cpl_writer``     per queue: record in flight; AW, W and response FIFOs
=====================  ========================================================

All per-queue state is in flops. The only RAM is the prefetch RAM, behind
``tmc_ram_1r1w``.

Register block
--------------

Every access completes in its access phase. ``o_pready`` follows ``i_rst_n``,
so it is low during reset and high in the first cycle after it. An access
whose setup phase falls in the last reset cycle therefore completes normally
in the next one. APB holds the address, the write data and the strobes from
the setup phase, so ``tmc_regs`` decodes them in the setup cycle and
registers them. The access phase works from those registers, so no path runs
from ``PADDR`` or ``PWDATA`` to ``PRDATA`` or ``PSLVERR``. A write takes
effect at the clock edge that ends the access phase.

Global registers are decoded in ``tmc_regs``. An access to ``0x100`` to
``0x4FF`` is passed to the queue manager in its setup phase as a queue
number, a register index (``PADDR[5:2]``), the write data and the strobes.
The queue manager checks every queue in parallel against the write data
merged under the strobes with the queue's current value, selects the result
of the addressed queue and registers it. In the access phase the registered
error flag drives ``PSLVERR``, the read value is selected by the registered
queue and index, and an accepted write is merged with the current value and
applied at the end of the cycle. A write therefore reaches the state before
the setup phase of the next access. The checks see the queue state of
the setup cycle, and the reset values when the setup phase falls in the last
reset cycle. Between the check and the write, the checked state changes only
when a drain, abort or halt completes, or when a record is published (which
can only enlarge the accepted ``CQ_HEAD`` range). A ``CTRL`` write is
therefore applied as an enable or as a stop according to the state at its
check, and a stop is dropped if the queue has completed meanwhile.

The RAS registers are a window onto ``tmc_sched``. Reads come straight from
its outputs. Writes become one-cycle pulses in the access phase:

==================  =============================================
Register            Pulse
==================  =============================================
``ERR_STATUS``      ``o_ras_err_clear`` when byte 0 is written with bit 0 set
``CNT_ECC_CORR``    ``o_ras_cnt_ecc_clear`` on any write, strobes ignored
``CNT_PARITY``      ``o_ras_cnt_parity_clear`` on any write, strobes ignored
``LOG_STATUS``      ``o_ras_log_ovf_clear`` when byte 1 is written with bit 8 set
``LOG_POP``         ``o_ras_log_pop`` on any write, strobes ignored
==================  =============================================

These choices are made where the register table is silent:

* ``LOG_POP`` reads as 0 without an error.
* ``STATUS.IDLE`` is computed, not stored. It reads 1 after reset because
  nothing is outstanding then.
* A queue ``CTRL`` read returns ENABLE in bit 0. DRAIN and ABORT read as 0.
* Bits outside the defined fields are ignored on writes and read as 0. This
  includes ``SQ_BASE_LO[11:0]`` and every bit of ``RING_SIZE`` other than its
  two fields.
* A doorbell value is compared whole, so ``SQ_TAIL`` or ``CQ_HEAD`` with any
  bit set above the ring index is refused.

Queue manager
-------------

Credits
~~~~~~~

Each queue keeps one counter of free CQ credits. It equals the CQ size minus
1, minus the descriptors reserved or accepted whose records are not yet
published, minus the records published and not yet consumed. A record that is
published moves from the second group to the third, so publication leaves the
counter unchanged. The counter changes as follows:

=====================================  ==================
Event                                  Change
=====================================  ==================
enable                                 set to CQ size - 1
descriptor burst issued for the queue  minus the burst length
descriptor discarded on return         plus 1
``CQ_HEAD`` write accepted             plus the head advance
completion record write error          plus 1
=====================================  ==================

All changes of one cycle are summed into one update. Only the reservation
acts at once. The credits freed by a ``CQ_HEAD`` write are added together
with the new head, at the end of the access phase, and the credit
of a discarded descriptor or a lost record is added one cycle after the
event. A reservation in between sees the smaller value, never a larger one.

Stopping a queue
~~~~~~~~~~~~~~~~

A queue has three stop flags: draining, aborting and halting. Any of them
stops new descriptor reads. Aborting and halting also cause returning
descriptors to be discarded. The queue is busy while it has a descriptor read in
flight, an accepted descriptor in a prefetch slot, a job (``i_q_jobs_busy``),
or a prefetch pop in the previous cycle. The last term covers the cycle
between a pop and the job table's busy flag. When a stopping queue is not
busy, the queue is disabled in one step and the outcome flags are set:

=======================  =============================================
Flags at completion      Outcome
=======================  =============================================
draining only            DRAINED
aborting                 ABORT_DONE
halting                  HALTED, with the halt cause
aborting and halting     ABORT_DONE and HALTED
=======================  =============================================

A halt that occurs during a drain ends with HALTED only. ABORT written to a
halting queue aborts it, which makes the remaining prefetched descriptors
complete as ``ABORTED``. The first halt sets the cause. When a descriptor read
error and a completion write error of one queue are seen in the same cycle,
the cause is 2. A ``CTRL`` write to a queue that completes its stop before
the write is applied has no effect, and it is not refused.

Interrupt coalescing
~~~~~~~~~~~~~~~~~~~~

A record is published in the cycle in which ``o_cpl_release_valid`` is high
without a write error. ``CQ_TAIL`` and the record count change at the end of
that cycle. The first record after an interrupt also starts the timer. The
count and timer saturate at their maximum values.

==================  ====================================================
Trigger             ``o_irq[q]`` asserted from
==================  ====================================================
count               cycle ``c + 1``, where ``c`` is the publication that
                    brings the count to ``IRQ_COUNT`` or above
time                cycle ``f + 1 + IRQ_TIME``, where ``f`` is the
                    publication of the first record of the interval
==================  ====================================================

For example, with ``IRQ_TIME`` set to 40 and a single record published in
cycle 100, ``o_irq[q]`` is asserted from cycle 141. Both comparisons use
"at or above", so lowering a limit below the current count or time raises the
interrupt at the next record (count) or in the next cycle (time). On a raise,
the count and timer restart. A record published in the cycle of a time raise
opens the next interval with a count of 1. Enabling a queue also restarts the
count and timer. ``IRQ_STATUS`` is not changed by enable. A write of 1 to
``IRQ_STATUS`` clears ``o_irq[q]`` when the write is applied, and a raise in
that cycle leaves it set.

Descriptor fetcher
------------------

Pipeline
~~~~~~~~

==========  =============================================================
Stage       Work
==========  =============================================================
pick        burst length of every queue in parallel, round-robin over the
            queues with work, excluding those in the size and issue stages
size        address of the burst
issue       reservation of slots and credits, push of the read request
            and the burst record, unless the queue has stopped meanwhile
return      the beat from the read engine is registered
accept      acceptance check, prefetch RAM write and class flops, SQ head
==========  =============================================================

A queue has work when it may fetch (CTRL.ENABLE, its own ENABLE, no stop
flag), has posted entries past those in flight, has a free prefetch slot and
has a free credit, so its burst length is not 0. The burst length is the
least of:

* the posted entries past those in flight, ``(SQ_TAIL - SQ_HEAD) mod size``
  minus the descriptors in flight;
* the free prefetch slots, 4 minus the accepted and in-flight descriptors;
* the free CQ credits;
* four;
* the entries left before the end of the ring;
* the entries left before the next 256-byte boundary.

The length taken at the pick is still valid two cycles later in the issue
stage. No other burst of the queue is issued in between, because queues in
the size and issue stages are not picked. Posted entries, free slots and
free credits can only grow, and the fetch index moves only on a discard,
which stops the queue first. One queue can start a burst every third cycle,
and different queues every cycle. At most four descriptor bursts are in flight,
which keeps read ID 0 below the read engine's limit of eight. Reads of the
descriptor rings are issued with job 0.

The fetch index and the count of descriptors in flight move together. The
issue stage adds the burst length to both. An accepted descriptor moves from
in flight to the prefetch slots and advances ``SQ_HEAD``. A discarded
descriptor is taken off both counts. The fetch index is therefore always
``SQ_HEAD`` plus the descriptors in flight, and it is back at ``SQ_HEAD``
once the last discarded descriptor has returned.

Acceptance
~~~~~~~~~~

Read data for ID 0 returns in order, one descriptor per beat, so the burst
FIFO gives the queue of every beat. A beat is accepted when its response is
OKAY and its queue is neither aborting nor halting, as registered at the
start of the accept stage. An error beat sets halting for the next cycle,
so every later descriptor of the queue is discarded. One descriptor read
error event is raised for each burst with an error beat, from the first such
beat, one cycle after it.

Same-cycle outcomes:

* A descriptor checked in the cycle of an ABORT write is accepted. It is then
  popped as a prefetched descriptor of an aborting queue and completes as
  ``ABORTED``.
* A burst issued in the cycle in which an error beat of the same queue is
  checked is still read. Its descriptors are discarded as they return.
* A doorbell is seen by the pick stage in the cycle after its access phase.

Prefetch slots
~~~~~~~~~~~~~~

Queue ``q`` owns RAM words ``4q`` to ``4q + 3``, used as a ring with a 2-bit
head and a 3-bit count. An accepted descriptor is written at head plus
count. A pop reads the head word, and ``o_pf_desc`` is the RAM output
register. Its ring index is ``SQ_HEAD`` minus the count (modulo the SQ
size), computed at the pop and registered beside it, so no index is stored
per slot. The class of each slot is kept in flops and the head's class is
driven on ``o_pf_class``. An accept and a pop of the same queue in one cycle
never touch the same word, because an accept needs a slot that was reserved
while the head was still held.

Completion writer
-----------------

The writer registers one completion at a time from ``tmc_sched``. From the
register it builds the record at the queue's ``CQ_TAIL`` with the queue's
current phase and offers one 1-beat burst on write ID 0. ``o_cpl_ready`` is
high while the register is empty or its record is being taken. The beat
holds the record in both halves, and ``WSTRB`` selects the upper 16 bytes
for an odd slot and the lower 16 bytes for an even one. AW and W are pushed together into their own FIFOs, so
a burst is never offered before its beat. Up to eight records are in flight.

Each queue has at most one record in flight. A completion for a queue whose
record is still in flight waits in the input register. This follows from the
rule that a lost record's slot is reused. If a later record of the same queue were
already written past the lost slot, software would find a valid record after
a stale one, and the rewrite of the lost slot would be followed by a second
copy of that later record. The cost is a limit of one record per queue per
write round trip (about 85 cycles with an 80-cycle memory), and a completion
of a busy queue holds back the completions behind it.

Write responses are registered. In the next cycle the writer pulses
``o_cpl_release_valid`` and either publishes the record (``CQ_TAIL``
advance, phase toggle on wrap, coalescer count) or, on SLVERR or DECERR,
pulses ``o_evt_cpl_err_valid``, halts the queue with cause 2 and returns the
record's credit. The queue's next record goes to the same slot.

Verification
------------

The unit testbench is ``dv/unit/ctl/tmc_ctl_tb.sv`` with its test sequence
in ``tmc_ctl_tests.svh`` and its file list ``tmc_ctl_tb.f``. It runs in the
simulator and in Verilator. It contains a host memory, a read responder and
a write responder for ID 0 with set latency, jitter, random ready and gaps,
and error injection by address, and a stand-in for ``tmc_sched`` that pops
prefetch heads, runs jobs for a random time and offers their completions.
Its checks are written from ``interface.rst`` and this section:

* every descriptor read starts at the next unread ring entry, stays within
  the posted entries, the ring, four descriptors and one 256-byte block;
* every pop returns the next posted descriptor, its ring index and its class;
* every record is written at the expected slot with the expected phase,
  strobes and fields, and never over a slot that software has not consumed;
* releases follow the record responses in order.

======================================  ======================================
Test                                    Main checks
======================================  ======================================
reset values                            every register of every queue; an
                                        access in the first cycle after reset
access rules                            read-only, misaligned and unmapped
                                        addresses, strobes, refused values,
                                        RAS pulses and read-back
ring setup and enable                   pointers, phase, wrap of both rings
doorbells racing fetches                tail written while a read is in flight
CQ nearly full (DR-1)                   3 credits, three doorbells, no more
                                        than 3 descriptors read
abort (DR-2)                            reads in flight, prefetched
                                        descriptors, a running job, abort
                                        during a drain
drain (DR-2)                            reads in flight, tail written while
                                        draining, drain by ENABLE = 0
read error                              SLVERR on the second descriptor of a
                                        burst with a second burst in flight,
                                        DECERR on the first
CQ wrap                                 phase over three passes of a 4-entry CQ
coalescing                              count, time, timer from the first
                                        record, both limits 0
completion write error                  event, release, halt cause 2, next
                                        record in the same slot
stop combinations                       abort of a halting queue, halt
                                        during a drain
random traffic                          four queues with random ring sizes,
                                        kinds, latencies and backpressure
reset in mid-traffic                    reads in flight, first-cycle access,
                                        traffic afterwards
one-cycle reset                         a write whose setup phase is the only
                                        reset cycle is checked against the
                                        reset state (accepted base write,
                                        refused ``CQ_HEAD``)
======================================  ======================================

The random phase runs 300 iterations unless ``+iterations=N`` is given. The
testbench passed in the simulator on seeds 1 to 6, on seed 11 with 2,000
iterations, and on seed 3 from a random two-state start of ``tmc_ctl``. It
passed in Verilator on seeds 1 to 8. The design's assertions were on in
every run. These runs were repeated after the setup-phase checks were added.
Line and branch coverage were not measured.
