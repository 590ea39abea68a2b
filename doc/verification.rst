Verification
============

The top-level testbench holds two ``tmc_top`` instances that share one AXI4
memory model, as two instances of a CPU share the fabric. Each instance has
its own reset, APB driver, host driver and interrupt sink, and both run from
one 425 MHz clock. Every expected value comes from the reference model
(``dv/model``), the lz4 library or zlib, called through DPI-C. The RTL's own
outputs never serve as a reference.

The testbench runs in the simulator and in Verilator 5.052 from the same
sources. Classes sit in packages and use no UVM. ``randomize()`` is not used,
so every random choice comes from ``$urandom`` on the test's seed.

Testbench
---------

==================  ========================  ================================================
Component           Source                    Role
==================  ========================  ================================================
Top level           ``dv/tb/tb_top.sv``       clock, two instances, run watchdog, test choice
Interfaces          ``tb_ctl_if.sv``,         APB, reset and interrupt signals with the APB4
                    ``tb_axi_if.sv``          rules; AXI signals with the AXI rules
Burst checker       ``tb_axi_burst_check``    AXI burst framing, response order and
                                              outstanding limits on each port
Memory              ``tb_memory.svh``         sparse 48-bit memory, allowed regions, error
                                              injection rules
IOMMU               ``tb_iommu.svh``          page tables per PASID and untagged, walk
                                              latency, fault termination, one per instance
AXI port            ``tb_axi_port.svh``       one subordinate port per instance
APB driver          ``tb_apb_driver.svh``     APB4 transfers, access in the first cycle
                                              after reset
Host driver         ``tb_host.svh``           rings, descriptors, doorbells, polling,
                                              queue control, reset
Scoreboard          ``tb_scoreboard.svh``     record and data checks, exactly-once
Record meter        ``tb_record_meter.svh``   record burst rules, records written and
                                              published per queue
Interrupt sink      ``tb_irq_sink.svh``       coalescing model and check
Reference bridge    ``tb_ref.svh``            model, lz4 library, zlib and corpus calls
Dictionary watch    ``tb_dict_watch.svh``     dictionary loads seen on the AR channel
Coverage            ``tb_coverage.svh``       cover points of this plan
==================  ========================  ================================================

Every component drives at the falling edge of the clock and samples a quarter
period later, so the values seen are those that the next rising edge
transfers. The watchdog in ``tb_top`` fails a run that passes 2,000,000 cycles,
and every wait inside a test carries its own cycle limit.

Memory model
~~~~~~~~~~~~

Each port answers with a latency drawn per burst between two limits (fixed at
80 cycles for the target measurements). It drops ``AWREADY``, ``WREADY`` and
``ARREADY`` at random and inserts gaps into R and B at the percentages a test
sets. Read data of different IDs is interleaved beat by beat, and bursts of
one ID answer in order. Each beat comes from a burst chosen at random among
those due, or, with the port's ``interleave_max`` set, from a burst of another
ID than the last beat whenever one is due. Write data becomes visible when its
B response is given, and a burst answered with an error writes nothing.
Listeners on the port see every read burst as it is accepted and every read
beat as it is taken, besides the write bursts and their responses.

Each port translates every burst through its instance's IOMMU model before
it reaches memory. The model keeps a 4 KB-granule page table for each PASID
and one for untagged requests, which by default passes I/O addresses through
unchanged, so that tests without PASIDs run as before. A request misses when
its page has no entry in the model's translation cache and then waits the
walk latency that the test sets (0 unless a test sets it). A burst on an
unmapped page, or one whose rights forbid it, ends with ``SLVERR`` or
``DECERR``. All its read beats carry the response, and its write data is
accepted and dropped. Write data of a burst whose translation is pending is
accepted and held, as the specification requires of the IOMMU. The host
allocates the rings and buffers of a PASID queue at I/O addresses of that
PASID, maps them to physical pages of its own choice, and reads results
through the same tables, so the scoreboard checks every byte at its
physical place and the memory's region check catches a byte written
anywhere else.

The reference model predicts the outcome of a job whose buffers meet an
unmapped page: ``RD_ERR`` or ``WR_ERR`` and the fault address, which is the
start of the first burst that touches the first unmapped page in issue
order, ``max(buffer start rounded down to 32 bytes, page start)``. Where the
page tables allow both a read and a write fault, the scoreboard accepts
either status, each with its own address, because which one is detected
first depends on timing.

A test can hold the B responses of chosen write IDs, so that completion
records queue up behind their held responses. An error rule names an
instance, reads or writes, an address range, a number of matches to skip and
a number to answer. A read rule answers per beat, and
a write rule answers the B response of every burst that touches the range.

The port reports these as errors:

* a burst longer than 8 beats, not 32-byte aligned, crossing a 256-byte
  boundary, or with an ID above 8;
* ``WLAST`` on any beat but the last of its burst, or missing on the last;
* more than 32 reads or 32 writes outstanding, or more than 8 on one ID;
* a read beat holding no byte of a readable region, or a strobed write byte
  outside every writable region of that instance.

The assertions in ``tb_axi_if`` check handshake stability on all five
channels, ``AxSIZE`` 5, INCR, ``AxCACHE`` ``0011``, ``AxPROT`` ``010``,
``AxLOCK`` and ``AxQOS`` 0, ``RREADY`` and ``BREADY`` high from the second
cycle after reset ends, and every valid and ready output low from the second
cycle of reset.

The host driver registers the regions. The SQ is readable and the CQ writable
while the queue is set up. A job adds its source (readable) and its
destination (writable, and readable for verify) when it is posted, and the
scoreboard removes them when the record arrives. A descriptor that the model
refuses registers nothing, so any access for it is reported.

Host driver and interrupt sink
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The host driver writes descriptors into the SQ by back door, rings
``SQ_TAIL`` and keeps at most ``min(SQ size, CQ size) - 1`` jobs in flight
per queue. It polls the CQ for records whose phase bit matches the pass,
hands each to the scoreboard, and writes ``CQ_HEAD`` no further than the
``CQ_TAIL`` that it reads back. Setting up or enabling a queue clears its CQ
memory first.

The APB driver serializes accesses from every thread of the testbench. The
access in the first cycle after a reset reserves the bus before the reset is
asserted and takes it while the reset is low, because accesses that the reset
cuts short can otherwise keep the bus past the first cycle after it. If the bus
is still not free when the reset ends, that access reports an error.

The interrupt sink gives every record of a record burst a publication cycle,
one a cycle from the B response. Records retire one a cycle whatever their
queue, so a burst answered while an earlier one is still retiring follows it.
The sink counts the records with an OKAY response per queue and predicts each
raise from ``IRQ_COUNT`` and ``IRQ_TIME``, with the specification's rule for a
record published in the cycle of a time raise. A time raise is taken one
cycle after it is due, once every record of that cycle has been counted.
Because ``CQ_TAIL`` moves a few cycles after the B response, a raise is
accepted from 2 cycles before to 12 cycles after the predicted cycle. A raise
with no prediction in that window is an error, and so is a predicted raise
that does not come while the line stays low through the window. A predicted
raise in a window where the line was high is counted as hidden. The window
also hides a shift of a few cycles, so a record counted in the wrong interval
is caught only where it changes whether a raise comes, not where it moves one.
``irq`` therefore also lets two held records through exactly ``IRQ_TIME``
cycles apart, with the port's hold changed between its drive and its sample,
so that the rule decides whether a second interrupt comes after the first has
been cleared.
After a record burst of a queue gets an error response, the queue's later
records are lost, and the sink counts none of them until the queue is
configured again. The sink clears ``IRQ_STATUS`` as soon as it sees the line
high.

Scoreboard
~~~~~~~~~~

The record of every accepted descriptor is predicted by the model when the
descriptor is posted, from the memory it will read. Each record is matched by
queue, SQ index and tag. The tag is needed because an SQ slot is reused as
soon as its descriptor is accepted, so two jobs of one queue can hold the same
index. A second record for one descriptor, or a record for a descriptor that
was never posted, is an error, and so is a posted descriptor without a record
at the end.

The record meter, used by ``random``, ``cpl_rate`` and ``cpl_err``, checks
every write on ID 0 when its last W beat arrives. Its strobes must cover a
run of whole 16-byte records, at most eight, inside one 128-byte block of one
CQ and not past the end of the ring. The run must start at the slot after the previous burst of that
queue (slot 0 after enable), and each record's phase bit must be the phase of
the ring pass its slot falls in.

==================  ===========================================================
Status              Further checks
==================  ===========================================================
compress SUCCESS    destination bytes equal the model's; ``LZ4_decompress_safe``
                    gives back the page, or ``LZ4_decompress_safe_usingDict``
                    with the job's dictionary for a job with the flag; zlib's
                    CRC-32 of the page and of the stream equal the record's
decompress SUCCESS  destination page equals the model's and the original;
                    zlib's CRC-32 of the page and of the input equal the
                    record's
PATTERN             the 64-bit word equals the page's first word, and the
                    destination still holds its fill value
INCOMPRESSIBLE      zlib's CRC-32 of the page equals the record's; nothing at
                    or past the limit was written (region check)
injected errors     status and detail as the injection sets, with size and CRC
                    fields 0, except ``VERIFY_ERR``, which carries the
                    model's ``SUCCESS`` fields
==================  ===========================================================

Dictionaries
~~~~~~~~~~~~

The host driver places a queue's dictionary in the queue's address space (at
an I/O address of its PASID where it has one), writes ``DICT_BASE_LO``,
``DICT_BASE_HI`` and ``DICT_SIZE`` while the queue is disabled and idle, and
registers the dictionary as a readable region of the queue. A job with the
dictionary flag takes a copy of its queue's dictionary bytes, read back
through the IOMMU, when it is posted, and the model predicts it with that
copy. A queue whose ``DICT_SIZE`` is 0 gives an empty copy, so the model
refuses the job with detail 7. Software may change the bytes only while the
queue is disabled and idle, so the copy is what the engine must use.

The dictionary watch counts loads per instance, queue, lane kind and read ID.
A read burst whose first beat lies in a queue's dictionary, in that queue's
address space, is a dictionary burst. A load is a run of dictionary bursts on
one read ID. The next load starts at a burst of another queue's dictionary,
of a dictionary programmed again since the last load, or at one whose address
is not above the last dictionary burst of that ID. Page bursts of a job
without the flag may fall between the bursts of one load, because a
compression lane may fill a dictionary beside such a job.

A dictionary burst belongs to its queue, not to a job. The failing
dictionary burst of a queue that was issued first since a job was posted is
charged to that job when it comes before the job's own first failing burst,
so a job that ends ``RD_ERR`` in its dictionary is checked against that
burst's address and response. Error responses of one load can return out of
issue order, so the burst issued first is kept. Error rules
of the memory model and holes in the IOMMU tables work on dictionary
addresses as on any other. A hole in a dictionary allows ``RD_ERR`` at the
fault address of the hole besides the model's record, because a lane that
already holds the dictionary reads none of it.

AXI burst checker
~~~~~~~~~~~~~~~~~

``dv/tb/tb_axi_burst_check.sv`` is placed beside each of the two AXI
interfaces in ``tb_top``. It numbers the bursts that its port accepts and
keeps, for every ID, the lengths of the open reads and the numbers of the open
writes. A read is open from its AR to its last beat, and a write from its AW
to its B response. A request accepted in the cycle in which another burst
completes still counts that burst, as the memory model's own count does. The
assertions below check the memory side and the engine side of the port.

==================================  ================================================
Assertion                           Rule
==================================  ================================================
``a_r_on_open_burst``               an R beat names an ID with an open read
``a_r_last_on_last_beat``           ``RLAST`` is set on beat ``ARLEN`` of the
                                    oldest open read of its ID, and on no other
                                    beat
``a_b_on_open_burst``               a B response names an ID with an open write
``a_b_after_last_w``                the oldest open write of that ID had its last
                                    W beat accepted in an earlier cycle
``a_responses_quiet_in_reset``      ``RVALID`` and ``BVALID`` are low from the
                                    second edge of reset
``a_ar_id_assigned``,               every ID is 0 to 8
``a_aw_id_assigned``
``a_reads_in_limit``,               at most 32 reads and 32 writes open, and 8 on
``a_writes_in_limit``               one ID
``a_w_last_on_aw_length``           ``WLAST`` is set on beat ``AWLEN`` of the burst
                                    whose AW is next in AW order, and on no other
                                    beat
``a_w_ahead_in_length``             a W burst taken before its AW ends by its
                                    eighth beat
``a_aw_matches_w_ahead``,           an AW that arrives after some or all of its W
``a_aw_covers_w_started``           beats has the length of that W burst, or room
                                    for the beats already taken
``a_w_ahead_tracked``               fewer than 64 W bursts are ahead of their AWs
==================================  ================================================

The AXI interface of each instance (``tb_axi_if.sv``) also checks that every
AR and AW request carries the PASID, the valid bit and the privileged bit of
the queue it serves (``a_ar_space_match``, ``a_aw_space_match``), and a
PASID of 0 whenever the valid bit is low (``a_ar_untagged_zero``,
``a_aw_untagged_zero``). The queue is found from the request's address within
the request's own address space: a ring address for descriptor reads and
record writes, a job's buffer for data. A request whose address matches no
ring or buffer of its space is not checked by this rule, and the region check
and the data checks report it instead.

The counts are cleared in reset, so a response to a request made before a
reset finds no open burst and is reported. The specification does not keep W
behind AW, so W beats that arrive first are held to the longest burst and
compared with their AW when it comes. The last assertion is a limit of the
checker, not an AXI rule. R carries no address, so bursts of one ID answered
out of AR order are seen only where their lengths differ. A beat or response
that never comes is not reported by the checker. The engine then waits for it
and the run watchdog fails the test.

Each memory-side assertion was made to fail by a copy of ``tb_axi_port.svh``
with one rule broken, built outside the repository with the checker of commit
55fdd4a and the run watchdog at 200,000 cycles, and run in the simulator. The
two ``reset`` runs were stopped after 420 s. The table gives the first report
of the checker in each run.

==============================================  ===========  ===============================
Fault in the memory model                       Test, seed   First report
==============================================  ===========  ===============================
``RLAST`` one beat early                        smoke, 1     ``a_r_last_on_last_beat``
third beat of every longer burst skipped        smoke, 1     ``a_r_last_on_last_beat``
a ninth beat on every 8-beat burst, with        smoke, 1     ``a_r_last_on_last_beat``
``RLAST`` moved to it
third beat of every longer burst on ID 15       smoke, 1     ``a_r_on_open_burst``
newest due burst of each ID answered first      smoke, 1     ``a_r_last_on_last_beat``
B responses of ID 0 sent on ID 15               smoke, 1     ``a_b_on_open_burst``
an extra B at the AW of every burst of two or   smoke, 1     ``a_b_after_last_w``
more beats
open reads and writes kept through reset        reset, 13    ``a_r_on_open_burst``,
                                                             ``a_b_on_open_burst``
R and B driven through reset                    reset, 13    ``a_responses_quiet_in_reset``
==============================================  ===========  ===============================

In the run with the ninth beat, the engine's own ``a_beat_expected`` in the
compression lanes and then ``a_fill_count_in_page`` in the match finder fired
as well, about 400 cycles after the checker.

The engine-side assertions cannot be reached through the memory model, so a
small testbench outside the repository drove one interface and its checker
directly. Its legal sequence raised nothing: read bursts interleaved across
IDs, W bursts before, with and after their AW, 32 reads and 32 writes open, 30
W bursts ahead of their AWs, and one write held while 200 later writes were
answered. Each of twelve broken sequences raised its own assertion and no
other: an AR on ID 9, an AW on ID 12, a 33rd read, a 33rd write, a ninth read
and a ninth write on one ID, ``WLAST`` on beat 1 of a 4-beat burst, no
``WLAST`` on beat 1 of a 2-beat burst, nine W beats with no AW, a 3-beat W
burst followed by an AW of 2 beats, three W beats without ``WLAST`` followed
by an AW of 2 beats, and 65 W bursts with no AW.

With the checker in place, ``make test ONLY='top_' JOBS=2`` at commit bc3c4d5
gave 34 passed and 5 failed. ``random`` 1 to 4 and ``cpl_rate`` failed on
``a_b_after_last_w`` while every record and byte was correct. The fault was
the checker's. It numbered write bursts with 8 bits, so a record write whose
B response was held while more than 127 later writes were answered looked
younger than the W bursts behind it. The numbers now have 32 bits, and the
held write of the legal sequence above fails with 8. ``make test
ONLY='top_(random|cpl_rate)' JOBS=2`` at commit 55fdd4a then passed all five
rows, and the other 34 passed at that commit with the same command run in
three further groups chosen by ``ONLY``. ``make coverage
ONLY=top_smoke JOBS=2`` at the same commit built the testbench with the
checker in Verilator 5.052 and passed ``top_smoke``. The target itself
reported a failure, because one row reaches 86.6% of lines and 84.7% of
branches and leaves 100 bins empty. The planted faults were not run in
Verilator.

Test plan
---------

The tests and what each checks are listed in ``dv/tests/README.rst``. The
table maps the features of the specification to them.

================================================  ==========================================
Feature                                           Tests
================================================  ==========================================
register reset values and APB access rules        ``regs``, ``reset``, ``rand_init``
queue setup, enable, doorbell limits              ``regs``, every traffic test
byte-mode and word-mode compression               ``smoke``, ``corpus``, ``corners``,
                                                  ``throughput``, ``ratio``
decompression of any conforming encoder           ``lz4_decomp``, ``corners``,
                                                  ``parse_pairs``
decode causes and CRC checks                      ``detect``, ``decode_causes``,
                                                  ``crc_check``, ``parse_bounds``
pattern pages and the output limit                ``corners``, ``corpus``
descriptor checks                                 ``desc_err``
AXI error responses                               ``axi_err``, ``verify``
watchdog                                          ``watchdog``
abort and drain                                   ``abort``, ``abort_decomp``, ``drain``,
                                                  ``regs``
verify mode                                       ``verify``, ``verify_err``, ``dual``
weighted round-robin                              ``wrr``
interrupt coalescing                              ``irq``, ``irq_pending``, ``random``,
                                                  and the sink in every test
error log, ``ERR_STATUS``, ``o_irq_err``          ``axi_err``, ``watchdog``, ``ras_parity``,
                                                  ``ras_pbuf``, ``ras_dobuf``
hash table parity                                 ``ras_parity``
page buffer and history SECDED, ``CNT_ECC_CORR``  ``ras_pbuf``, ``ras_dobuf``
reset under traffic, access after reset           ``reset``
random initial state                              ``rand_init``
two instances on one fabric                       ``dual``, ``reset``, ``detect``
lanes out of service                              ``lanes``
32 reads and 32 writes outstanding                ``write_depth``
record bursts and the writer's rate under a       ``cpl_rate``, ``random``
backlog
record write errors with later records in flight  ``cpl_err``
every job kind, limit and AXI error mixed on      ``random``
both instances and all queues
16 KB compressions among 4 KB streams on every    ``fill_mix``, ``fill_stop``,
compression lane, with abort, drain, descriptor   ``fill_reset``
read halts, lanes out of service and reset
read errors on source bursts beside the other     ``fill_read``, ``axi_err``
job of a lane, under full read interleaving
every compression ending on all lanes and both    ``lane_mix``, ``lane_stops``
page slots at once, with long write holds
``PASID`` register rules, ``AXI_IDLE``             ``pasid_regs``, ``axi_idle``
queues in different address spaces with the same  ``pasid_spaces``, ``pasid_random``
I/O addresses, beside untagged queues
data faults: ``RD_ERR`` and ``WR_ERR`` with the    ``pasid_faults``, ``pasid_random``,
fault address, resubmission                       ``axi_err``, ``verify``
ring faults of a PASID queue                      ``pasid_rings``
two PASIDs in one compression lane, one faulting  ``pasid_share``
a table walk on one lane's write                  ``pasid_walk``
64 KB jobs of both kinds and modes, with verify,  ``page64_mix``
beside 4 KB and 16 KB jobs on the same lanes
64 KB decompression with far offsets, and far     ``page64_far``
matches on one bank of copy A in one cycle
length extensions of 256 or more 255-bytes, in    ``page64_lengths``
both directions
decode causes, the limit and pattern pages at     ``page64_edges``
64 KB
descriptor rules of page 64K and bit 48, record   ``page64_desc``
sizes above 32,767
64 KB throughput, latency and byte-mode size,     ``page64_throughput``, ``page64_latency``,
printed without a target                          ``page64_ratio``
abort, read and write errors with the fault       ``page64_faults``
address, and watchdog expiry in mid-page of
64 KB jobs of both kinds, each lane in service
afterwards
SECDED errors in a 64 KB page buffer and in the   ``page64_ecc``
history above 16 KB
reset in mid-page of 64 KB jobs, access after     ``page64_reset``
reset
reservation for a 16 KB head beside a 64 KB job   ``page64_reserve``
``WDOG_LIMIT`` for 64 KB jobs, verify waiting     ``page64_wdog``
behind 64 KB decompressions
dictionaries of 64 bytes and 16 KB, both modes,   ``dict_basic``
both directions, every page decoded with its
dictionary by the lz4 library
dictionary registers: reset values, writes taken  ``dict_regs``
only while disabled and idle, every refusal,
``CAPABILITY[26]``, ``VERSION``
descriptor bit 13 with page 64K, on a queue of    ``dict_desc``
size 0, bits 14 and 15
offsets to the dictionary's first byte and one    ``dict_edges``
beyond, copies from the dictionary into the page
at offsets 1 to 15, up to 128 and above from
every output position below 16, 16 KB page with
16 KB dictionary
a job without the flag on a lane holding another  ``dict_noflag``
queue's dictionary
a 64-byte dictionary after a 16 KB one and after  ``dict_switch``
64 KB jobs, on both lane kinds
dictionary and plain jobs in the two page slots   ``dict_slots``
of one compression lane
four queues with their own dictionaries settling  ``dict_queues``
on four busy lanes, loads counted
changed dictionary bytes taken after a drain and  ``dict_change``, ``dict_random``
enable, on an untagged and a PASID queue
verify with cold dictionaries on both lane kinds  ``dict_verify``
under load, ``WDOG_LIMIT`` by the guidance
random dictionary traffic with changes, PASID     ``dict_random``
queues and 64 KB jobs
================================================  ==========================================

Hash table parity errors and SECDED errors are driven by the testbench's RAM
fault hooks, described below.

The ports do not show a lane's done report, so ``lane_mix`` and
``lane_stops`` take a job's last page beat or last output burst in its place
and print how many pairs of jobs ended within 4 and within 16 cycles of each
other. In the simulator on the seed of its row, ``lane_mix`` had 6 such pairs
on different read IDs within 4 cycles, and one pair on one read ID (the two
page slots of a lane) within 16 cycles. Both tests pass in the simulator on
the seeds of their rows (26 and 27) and on seeds 1 to 3, and in Verilator
5.052 on the seeds of their rows. On one core in the simulator the rows took
33 s and 40 s.

The rows of the 64 KB page mode were run in the simulator at commit 696a2e7,
which holds its RTL. ``page64_faults``, ``page64_ecc``, ``page64_reset``,
``page64_reserve``, ``page64_wdog`` and ``random_64k_6`` pass, and so do
``random`` 1 to 4. These draw the same jobs as before the plusarg was added,
and only their cycle counts and the figures that depend on timing changed
with the RTL. On an earlier merge of the same RTL, ``page64_faults`` and
``page64_reserve`` also passed seed 1, and ``random_64k_5`` seeds 7 and 8. In
``page64_reserve`` the 16 KB page started on read ID 2, 2,280 cycles after its
descriptor returned, while the 64 KB page ran for 21,536 cycles. In
``page64_wdog`` the verify pass started 6,775 cycles after the last write
response of its output, and the verified job took 8,901 cycles. On the RTL
before the 64 KB mode, which kept the earlier reservation rule,
``page64_reserve`` failed with the 16 KB page on the lane of the 64 KB page.

``random_64k_5`` failed on that commit. The assertion ``a_cycle_bound`` of
decompression lane 0 in instance 0 fired at about cycle 10,645, at the end of
a 64 KB decompression of a 27,984-byte stream (queue 0, SQ index 2) whose
record and page were correct. The job read its stream from cycle 2,143 to
8,928 at a memory latency of 80 to 284 cycles with R valid in 77% of the
cycles. The fault was the assertion's. In the first cycle of a job it still
compared the count of the job before with the bound of the new one, and
commit 58c66bb checks it only after that cycle. The row is no longer marked
as known (commit 6aaaf26), and it passed in the test step of the CI run of
commit 7f3f96a, in which all 104 rows passed.

Injected RAM errors
~~~~~~~~~~~~~~~~~~~

``dv/tb/tb_ram_sp_inject.sv`` and ``tb_ram_1r1w_inject.sv`` bind a hook into
every ``tmc_ram_sp`` and ``tmc_ram_1r1w`` instance. The hook sees only the
wrapper's ports, so it keeps working when a wrapper holds a PDK macro model
instead of its array, and the product has no port or switch for it. A test arms the hooks whose
instance paths contain given parts (``u_dut0.`` and ``u_pbuf.``, for example)
with a mask, a value and a flip mask through ``tb_inject_pkg``. The first read
through an armed hook whose data equals the value under the mask is returned
with the flip bits inverted, and the fault is then disarmed. Matching on data
written only by the target page makes the fault land on that page, whatever
lane it runs on and whatever else runs beside it, and the path of the hook
that fired gives the lane to expect in the error log. A fault that never
fires fails the test.

The corrupted word is forced on the wrapper's read data output from half a
cycle after the read until the next clock edge has been sampled, and the
clean word is then forced back and released, so the next read comes through
unchanged. The hooks use only bind, force and release with an upward module
reference, which the simulator and Verilator 5.052 both accept.

The word and entry layouts come from the unit documents: 64-bit words with
the check byte above them (``{check, data}``, word ``w`` at bits ``72w`` of a
line), and hash entries as ``{parity, word, pos}``.

=================  =====================================================================
Test               Fault and checks
=================  =====================================================================
``ras_parity``     Parity bit flipped in the hash entry that a mid-page position reads
                   back from an earlier position holding the same random word, chosen by
                   the table's bank and order rules, once in byte mode and once in word
                   mode. The job must end ``SUCCESS`` within the limit (set to the
                   4 KB bound), the lz4 library must decode the output to the page, and
                   both CRCs must equal zlib's. The bytes are not compared with the
                   model's, because the lost match may change them. ``CNT_PARITY`` is
                   1, the log holds one parity entry for the lane, and ``ERR_STATUS``
                   stays clear.
``ras_pbuf``       One flipped bit, then two, in one word of a random line in the middle
                   of a compression page. One bit: record and output equal the model's,
                   ``CNT_ECC_CORR`` is 1, one corrected entry for the lane, and
                   ``ERR_STATUS`` stays clear. Two bits: ``ECC_ERR`` with zero size and
                   CRCs, one job error entry (``{ECC_ERR, 0}``), ``ERR_STATUS`` and
                   ``o_irq_err`` set. That lane then runs four pages alone, with the
                   other compression lanes out of service.
``ras_dobuf``      The same two faults in the first word of a decompression history
                   line read by the page's only far match (offset 1,216, 64 bytes, in
                   a hand-built stream). One bit: the page equals the original and the
                   model's. Two bits: ``ECC_ERR``. The lane then decodes four pages
                   alone, one of them with the same far match.
``page64_ecc``     The faults of ``ras_pbuf`` (two bits in word mode, then one in byte
                   mode) in a random line of a 64 KB compression page, and those of
                   ``ras_dobuf`` in the first word of a history line of a hand-built
                   64 KB stream, which the page's only far match (64 bytes) reads from
                   copy A. The seed places each fault. A page buffer line is drawn
                   from lines 256 to 1023 with its parity, and so its bank, drawn
                   first. The history line is drawn the same way from lines 256 to
                   956, and the far match copies it to a line at least 64 lines
                   later and no later than line 1020. The test prints the line, the
                   bank and the hook that fired. The checks of ``ras_pbuf`` apply,
                   with ``ERR_STATUS`` and ``o_irq_err`` set after two bits, clear
                   after one, and ``o_irq_err`` low once ``ERR_STATUS`` is cleared.
                   The lane that took each fault then runs 64 KB and 4 KB jobs of
                   its kind alone.
=================  =====================================================================

The faults of ``ras_parity``, ``ras_pbuf`` and ``ras_dobuf`` are injected
under traffic on all eight lanes. A background of corpus jobs in both
directions and both modes runs on three other queues, and the test fails if
``LANE_STATUS`` has not shown every lane busy during the run. ``page64_ecc``
runs no background traffic. Each faulted job runs alone on an idle instance,
so the seed moves the fault between banks and along the page, but the lane
that takes it is the one the dispatcher picks first for a lone job.

The three tests pass in the simulator on the seeds of their rows (17, 18 and
19) and on seeds 21 and 22, and in Verilator 5.052 on the seeds of their rows.
Every parity fault cost its page one match, so the stream came out one to
eight bytes longer than the model's, and the lz4 library decoded each one to
its page. Each row took 55 to 100 s in the simulator on a shared machine and
10 to 17 s in Verilator (``make test-top ONLY=ras``, ``make
test-top-verilator ONLY=ras``).

The input buffer of a decompression lane and the fill queue of a compression
lane carry no protection in the specification, so no test injects errors
there. An error in the input buffer ends as a decode error or fails the page
CRC. An error in the fill queue changes the page that is encoded but not its
page CRC, which is taken as the page arrives, so it is found by verify mode or
when the page is decompressed.

Cover points
~~~~~~~~~~~~

The covergroups of ``tb_coverage`` are sampled in every test. Verilator
writes them to its coverage data with ``--coverage-user``, and ``make
coverage`` lists the count of every bin (see Coverage below).

========================  ===================================================
Cover point               Bins
========================  ===================================================
record status             every code 0 to 12, crossed with the opcode
record detail             0 to 6, crossed with the status
page size                 4 KB, 16 KB or 64 KB, crossed with byte or word
                          mode and with compress or decompress; verify
page rules                bit 48 without page 64K, both page flags, a 64 KB
                          page off 64 KB, a 64 KB length above the bound, and
                          bit 48 taken as a length bit
burst                     length 1 to 8 beats for reads and for writes, every
                          requester ID
outstanding               1, 2 to 8, 9 to 16, 17 to 31 and 32, for reads and
                          for writes
events                    read error, write error, interleaved read data,
                          partial write strobe, CQ wrap, interrupt raise,
                          raise while pending, a record in the cycle of a
                          time raise that opens the next interval or
                          reaches the count and closes the current one, a
                          dictionary load on a compression lane and on a
                          decompression lane
dictionary jobs           records of jobs with the flag: opcode, status,
                          descriptor detail 2, 3 or 7, dictionary size (none,
                          64 bytes, 128 bytes to 16,320, 16 KB) crossed with
                          the opcode and with the mode, page size crossed
                          with the opcode, verify
========================  ===================================================

Target measurements
-------------------

Each target test prints its figures on ``FIGURE`` lines and fails when the
target is missed. All run at a fixed memory latency of 80 cycles with no
backpressure, on corpus seed 1.

=================  ======================  ============================================
Target             Test                    Measurement
=================  ======================  ============================================
throughput         ``throughput``          512 corpus pages of 4 KB over four queues,
                                           first in byte mode, then in word mode. Input
                                           bytes divided by the cycles from the first
                                           SQ doorbell to the last record seen (at least
                                           12 in byte mode and 26 in word mode).
latency            ``latency``             One corpus page of each kind whose byte-mode
                                           stream is within 10% of 2,048 bytes, then
                                           two built A pages, eight built B pages,
                                           four D pages and two E pages whose streams
                                           are 2,028 to 2,068 bytes (below and
                                           ``dv/tests/README.rst``), one at a time on
                                           an idle instance, from the cycle the
                                           ``SQ_TAIL`` write starts to the B response
                                           of the record. The start is up to two
                                           cycles early, which can only overstate. The
                                           worst page of all must take at most 700
                                           cycles.
ratio              ``ratio``               The same 512 pages in byte mode with the limit
                                           at the page size against
                                           ``LZ4_compress_default``. Pattern pages are
                                           left out and an incompressible page counts
                                           as 4,096 bytes on both sides. The engine's
                                           total must be at most 1.08 times the
                                           library's.
PASID throughput   ``pasid_throughput``    As ``throughput``, with each of the four
                                           queues bound to a PASID of its own, the
                                           buffers and rings mapped, and no walk
                                           latency.
PASID latency      ``pasid_latency``       As ``latency``, on a queue bound to a PASID,
                                           with no walk latency, so translation adds
                                           no cycles. The built pages are drawn on
                                           other seeds than those of ``latency``.
detection          ``detect``              20,000 corrupted streams of 64 corpus pages
                                           (single and multiple bit flips, truncations,
                                           splices of two streams) decompressed on both
                                           instances with the original stream CRC and
                                           page CRC. Each is counted by what flagged it
                                           (parser, stream CRC, page CRC), and every
                                           miss is printed. At least 99.9% must be
                                           flagged.
=================  ======================  ============================================

The D and E pages of the latency rows are made almost wholly of short
sequences. A D page holds 20-byte records from its start, each a random tag
that is the same in every record followed by random bytes, and zeros after
the last record. With a 4-byte tag it has 101 records, and nearly every
record gives a sequence of 16 literals and a 4-byte match at offset 20. With
a 5-byte tag it has 106 or 107 records, which give 15 literals and a 5-byte
match.
An E page holds 16 random words, then copies of words drawn from them up to
2,800 to 2,860 bytes, and zeros. Its stream has about 600 sequences of a
4-byte match without literals and a few of 8 bytes. Both streams end with
one long match over the zeros. Each row times two D pages of each tag and
two E pages (``+DE_PAGES=n`` sets the count of each). As for the B pages,
each draw takes its seed from the row's seed, the row, the kind and the draw
number, through the test's own generator, so the pages are the same in every
simulator and differ between the two rows. A draw is kept only when the
model's stream is 2,028 to 2,068 bytes, and a row that finds too few pages
in 40 draws per page fails.

``latency_shapes`` times half-size pages of eight other repeated shapes, two
of each (``+PAGES=n``), and prints the sequences that each stream really
holds, counted by literal and match length from the stream itself. It is
not a row of ``dv/tests/top_tests.txt``. It is run by hand through the
simulator's script ``tools/sim.sh``, with the model library and
``+TEST=latency_shapes``. Its pages are described in ``dv/tests/README.rst``,
and it fails when its worst page takes more than 700 cycles.

``page64_throughput``, ``page64_latency`` and ``page64_ratio`` measure the
same quantities on 64 KB pages (8 pages, one page and 16 pages) and print
them with no target. Their figures are given in ``dv/tests/README.rst``.

Completion writer rate
~~~~~~~~~~~~~~~~~~~~~~

``cpl_rate`` measures how fast the writer empties a backlog of records on one
queue, at the fixed latency of 80 cycles. It posts four batches of 24 jobs,
zero pages and decompressions of the zero page's stream, and holds the B
responses of write ID 0 until ``SQ_HEAD`` shows every descriptor accepted
and no data read or write has been open for 400 cycles. Every job of the
batch is then done and waits for its record. The rate is the number of
records written after the release, divided by the cycles from the release to
the last of them. It must be at least 250 records per 1,000 cycles, the
writer's limit of one record every four cycles. A read seen
after the release means a job was not done, and fails the run. The test also
prints the completions per 1,000 cycles of a plain stream of 96 such jobs,
which the lanes limit, for information.

Running the tests
-----------------

``dv/tests/top_tests.txt`` lists every top-level test with its seed, in the
format of ``dv/tests.txt``. ``make test-top`` runs it in the simulator through
``dv/regress.py``, and ``make test-top-verilator`` builds the testbench once
in Verilator and runs the same rows. Both print one line per test and a
total. A row with ``random-init:N`` starts both instances from a random state
(``+verilator+rand+reset+2`` in Verilator). A row whose file list is
``total`` runs the script in its top column on the logs of the rows that it
names, once they have finished. The 20,000 pages of ``detect`` run this way,
as four rows of 5,000 pages each in parallel and the ``top_detect`` row,
which adds them up, lists every miss and applies the 99.9% target.

``make seeds TEST=name FIRST=n COUNT=m`` runs the row of one top-level test
over seeds ``n`` to ``n + m - 1`` in the simulator, ``JOBS`` at a time, and
ends with the pass and fail counts and the failing seeds. It is not part of
CI. A seed that fails there is added to ``top_tests.txt`` as a row of its own.
With ``LIST=dv/tests.txt`` it runs a unit row instead. The unit testbenches
take their seed from ``+seed``, which replaces the row's own or is added to a
row that has none.

The target tests are the long ones, and they are slower in Verilator than in
the simulator. At a load average of about 20 on 8 cores, 1,000 pages of
``detect`` took 59 s of CPU time in Verilator without coverage and 105 s in
the coverage build, run side by side, against 29 to 50 s of wall time in the
simulator. Profiling the coverage
build put 98% of the time in the evaluation of the two instances, about 12% of
it in Verilator's checks that assertions are enabled, and under 2% in
testbench classes and DPI-C calls. In the coverage build ``throughput`` took
520 s of CPU time, the longest of any row.

Verilator's build options were measured on the coverage build of the top
level, with the machine shared by other work (load average 10 to 25 on 8
cores). Compiled with ``OPT_FAST=-O1 OPT_SLOW=-O0`` and ``-j 4`` the build took
308 s, 44 s of it in Verilator itself. With ``OPT_FAST=-O2`` two of the three
fast-path files were still compiling after 21 CPU-minutes each, against at
most 4.3 minutes at ``-O1``, so ``-O2`` cannot pay for itself. With
``--threads 2`` the build took 735 s at ``-j 3``, and 1,000 pages of
``detect`` took 171 s of wall time and 260 s of CPU time against 109 s for one
thread at the same load. The builds therefore stay at ``-O1``, ``-O0`` and one
thread, and the long rows run in parallel instead.

Coverage
--------

``make coverage`` measures line and branch coverage of ``rtl/`` and the cover
points of this plan in Verilator 5.052. It reads the rows of ``dv/tests.txt``
and ``dv/tests/top_tests.txt``, the same rows that ``make test`` runs, and
builds each testbench that they name once, from its own file list, with
``--coverage-line --coverage-user``. The top-level testbench is built once and
every top-level row runs from that binary with its own seed and plusargs. The
rows that run no RTL (``model_selftest``, ``model_dpi_smoke``) are listed as
not run. ``verilator_coverage`` merges the data of every run, and
``dv/coverage.py`` reports each module and the total. ``COV_JOBS`` sets the
number of builds and runs at once (the number of cores by default). The
build of the long rows, which is the top-level testbench, is started first
and compiles with all of them at ``OPT_FAST=-O1 OPT_SLOW=-O0``. The match
finder's testbench is also compiled at ``-O1``, because ``cmf_seed3_unit``
took 80 CPU-s at ``-O0`` and takes 13 CPU-s at ``-O1``, for about 50 CPU-s
more of build. Every other testbench is compiled at ``-O0`` on one job,
because its rows run for seconds or, as ``dlane_unit`` does, would save less
run time at ``-O1`` than the build would add (54 CPU-s of run at ``-O0``
against 5.5 at ``-O1``, for 66 CPU-s more of build).
All builds compile through ccache when it is installed (``.ci/run`` installs
it), because each of them would otherwise compile the same run-time library
of Verilator. A row is queued only once its binary exists, so no job waits on
a build. ``make coverage-report`` prints the figures again from the data of
the last run.

Nearly every point is reached by many rows, so the step runs only part of
the list. ``dv/coverage_skip.txt`` names the rows that it leaves out, and
each of them is printed as ``NOT RUN`` with that file as the reason. Every
row that the file does not name runs, so a new row is measured from the day
it is added. A testbench none of whose rows runs is not built.
``make coverage COVERAGE_ALL=1`` runs the whole list, and ``make
coverage-rank`` then writes the file again from that run's data. The ranking
takes rows greedily by the number of points still wanted per CPU second of
run, as each run prints it, until every line and branch point of ``rtl/``
(by file, line, column and arm, without the instance) and every bin that the
whole list hits is hit by two of the kept rows, or by one where only one row
hits it. Kept rows that the others can spare are then dropped, longest first.
The ranking merges the data of the kept rows and stops with an error unless
their report equals that of the whole list, bin counts aside. It refuses data
that is not from a whole-list run. The ranking should be taken again when
the RTL or the rows change much, because a point that loses both of its
kept rows is reported as missed.

The file in the repository was ranked from the data of ``make coverage
COVERAGE_ALL=1`` at commit febe008, whose RTL is that of commit e2ae441, with
the parser's whole sequences of 15 to 31 literals and its third and fourth
sequences. It keeps 34 of the 130 rows that leave data, 1,721 of their 4,792
CPU-s of runs. The whole list reached 1,119 of 1,133 line points (98.8%),
1,484 of 1,496 branch points (99.2%) and 275 bins with 73 empty, and the kept
rows, merged, reach exactly the same. That run took 37.5 minutes and 6,243
CPU-s on three jobs held to three cores. ``ram_1r1w`` and the known row
``dlane_short_rate`` leave no data, so they are not ranked and always run. A
plain ``make coverage`` with the new file then ran the 34 kept rows and those
two on one job, its builds taken from the whole-list run's ccache, in 43
minutes and 2,571 CPU-s, and gave the report of the whole list, module by
module and bin by bin. ``parse_ext``, the longest row at 762 CPU-s, stays
among the kept rows, because it alone reaches three points of the parser: the
saturated extension run and the output overrun checks of a match behind a
literal run and behind an offset step.

Every line and branch point on the lines of ``rtl/tmc_dparse.sv`` changed
since commit eaf62fe is hit in that run (25 line and 60 branch points). The
parser's two missed points are older. The else arm of the bound in
``lit_seg`` cannot be reached, because no caller reads beyond byte 34 of the
36 window bytes. The end-of-block check of the match extension state is
reached by a sequence whose match nibble is 15, whose extension byte is 255
or arrives after its token, and which starts fewer than 12 bytes before the
page end. No row reached it. A copy of the parser testbench with one such
stream (4,082 literals and a 4-byte match, then a token of 0x0F with offset
1 and extension bytes 255 and 0) reached the check with the cause that the
model gives, and the case was not added.

On the lane of commit f14c9be, whose parser sends one segment per sequence
and whose copy engine has four far read ports, a plain ``make coverage`` with
``COV_JOBS=3``, held to three cores, ran the 34 kept rows and
``ram_1r1w``, ``dlane_short_rate`` and ``dlane_short_fuzz``, which the
ranking has not seen. It reached 1,147 of 1,162 line points (98.7%), 1,512
of 1,526 branch points (99.1%) and 202 of 275 bins, each empty bin with its
reason, and ended with ``35 passed, 2 failed``. ``ram_1r1w`` is the known
failure. ``rand_init`` stopped at the first clock edge on the
``a_replica_write`` assertion of the output history, which is not disabled in
reset and sees the random register values of that row, so its points count as
not hit. The row fails in the simulator as well, on ``a_replica_read`` and
``a_replica_write``, and passes on the RTL of commit b3f45e2. From an empty
build folder and without ccache the step took 40.1 minutes and 3,636 CPU-s
on a shared machine, of which the top-level build took 15 minutes,
``parse_ext`` 19.5, ``dlane_short_fuzz`` 5.5 and ``dlane_unit`` 2.5.

=================  ============  ============  ==================  =====================
Module             Lines         Branches      Changed lines hit   Changed branches hit
=================  ============  ============  ==================  =====================
``tmc_dparse``     169 of 170    143 of 144    17 of 17            14 of 14
``tmc_dcopy``      78 of 78      116 of 118    25 of 25            60 of 62
``tmc_dsegq``      20 of 20      10 of 10      none                none
``tmc_dobuf``      4 of 4        12 of 12      4 of 4              12 of 12
``tmc_dlane``      26 of 27      60 of 62      none                none
=================  ============  ============  ==================  =====================

The changed columns count the points that stand on lines changed since
commit b3f45e2. Points of the pattern index function of ``tmc_dcopy`` are
excluded, as the table below says. Every point missed in these files has a
reason:

- ``tmc_dcopy`` line 365, the then arm of ``s == 0`` for the literals of a
  waiting far match. Slot 0 never waits, because no far read is counted
  ahead of it, so its literals never go alone.
- ``tmc_dcopy`` line 934, the then arm of the dictionary port check. It is
  part of the check code of ``a_far_in_dict`` and is reached only by a
  dictionary read on a port other than copy A.
- ``tmc_dparse`` line 688, the else arm of the window bound in ``seq_seg``.
  No caller reads beyond byte 33 of the 36 window bytes (``seg_b`` starts at
  most at byte 18 and takes at most 16 bytes).
- ``tmc_dparse`` line 894, the end-of-block check of the match extension
  state, which was missed before for the reason given above.
- ``tmc_dlane`` lines 238, 248 and 258, a stop in the one-cycle states
  ``LS_LOAD_START`` and ``LS_START`` and in ``LS_CHECK``. These lines did not
  change. A stop must reach the lane in exactly that cycle, and no kept row
  times it so. Whether a row of the skip list reaches them was not measured.

No whole-list run was made on the new RTL, so the ranking was not taken
again. Every point on the changed lines
is hit apart from the two arms above. ``dlane_short_fuzz`` and
``dlane_short_rate`` run until a new ranking weighs them.

The target rows run on fewer pages here than in ``make test``, which measures
the targets on the full rows. Each ``detect`` part runs on its first 500
pages, 2,000 of the 20,000 in all, and ``throughput``, ``pasid_throughput``
and ``ratio`` run on 128 of their 512 pages, with their targets still
checked. ``latency`` and ``pasid_latency`` time two built B pages in place
of eight and one D page of each tag and one E page in place of two, beside
their corpus and A pages. The ``top_detect``
total, which needs all 20,000 pages, is listed as not run. In the coverage
build the full rows took about 35 CPU-minutes (``detect``) and 9
(``throughput``). On the release RTL the short rows reached 878 of the 884
line points, one fewer than the full rows, and the same 1,142 branch points
and 137 bins (CI runs at commits abe078c and 42b5a85).

Verilator places a line point on every statement block and a branch point on
each arm of every ``if`` and ``case``. A point counts as hit when any
instance of its module reached it in any run. Toggle coverage is not
measured, and testbench code is not instrumented (``dv/coverage.vlt``).

The target fails when the lines or the branches of ``rtl/`` fall below 90% in
total, when a build fails, a run leaves no coverage file or a line of the data
cannot be parsed, when an exclusion matches no point or matches a point that
a test reached, and when an empty bin has no written reason. Every test also
passes or fails in Verilator as in the simulator, and the run ends with
``N passed, N failed``. A test that fails only in Verilator is named in
``dv/coverage_known.txt`` with its reason. Such a test, and a row marked
known in its manifest, counts as failed but does not fail the target, and its
missing coverage file counts as points not hit.

Exclusions
~~~~~~~~~~

Every point left out of the figures is named in ``dv/coverage_exclude.txt``
with its reason, by module and by source text or function name rather than by
line number, so the exclusions follow the RTL as it changes.

=================  ===================================================
Module             Points left out
=================  ===================================================
``tmc_crc32``      the functions that build the CRC matrix constant
``tmc_clane_crc``  the functions that build the two CRC mask constants
``tmc_dcopy``      the function that builds the pattern index constant
``tmc_dcrc``       the function that builds the CRC head constant
=================  ===================================================

These functions are evaluated only while the design is elaborated, so no run
can reach them.

Empty bins
~~~~~~~~~~

The report lists every bin with its count. An empty bin is either hit by a
test or named in ``dv/coverage_exclude.txt`` with its reason. Every empty bin
is a crossing that the specification rules out. The ``ECC_ERR`` bins are hit
by the RAM fault hooks of ``ras_pbuf``, ``ras_dobuf`` and ``page64_ecc``.

=====================================  =====  =======================================
Empty bins                             Count  Reason
=====================================  =====  =======================================
status 0, 1, 2, 4, 5, 8, 10, 11 with   48     these statuses carry detail 0
detail 1 to 6
``DESC_ERR`` or ``DECODE_ERR`` with    2      both always carry a check or cause
detail 0
``RD_ERR``, ``WR_ERR`` with detail     10     both carry the AXI response, 2 or 3
0, 1, 4, 5, 6
``VERIFY_ERR`` with detail 0 to 3      4      a failed verify decompression never
                                              ends with these
``VERIFY_ERR`` with detail 4 or 5      2      an abort or a watchdog expiry during
                                              verify ends the job as ``ABORTED`` or
                                              ``TIMEOUT``
``VERIFY_ERR`` with detail 6           1      a read error of the verify pass ends
                                              the job ``RD_ERR``
compression with status 9, 10, 11      3      decode and CRC results belong to
                                              decompression
decompression with status 1, 2, 12     3      pattern, output limit and verify
                                              results belong to compression
=====================================  =====  =======================================

Measured coverage
~~~~~~~~~~~~~~~~~

These figures are from ``make coverage`` on the RTL and tests as they stood
when this section was written, with ``COV_JOBS=4``. The latest figures, 1,119
of 1,133 line points, 1,484 of 1,496 branch points and 202 of 275 bins, come
from the whole-list run of commit febe008 (see Coverage). Every one of the 44
rows that run RTL was built and run. 43 passed and ``regs_header`` failed in
Verilator only, for the reason given below. From an empty build folder the run
took 40 minutes on a machine shared with other work (load average 33 to 46 on
8 cores), of which the top-level build took 26 minutes and ``detect`` 12. How
long the step takes on an idle 8-core machine, as in CI, was not measured.

===================  =================  ==================
Scope                Lines              Branches
===================  =================  ==================
``rtl/``, total      823 of 827, 99.5%  1,024 of 1,038,
                                        98.7%
``tmc_dlane``        17 of 19           31 of 32
``tmc_dparse``       82 of 83           55 of 58
``tmc_job_table``    57 of 57           71 of 74
``tmc_qm_coalesce``  4 of 4             18 of 20
``tmc_clane_pack``   39 of 39           58 of 60
``tmc_regs``         33 of 34           10 of 10
``tmc_cenc``         71 of 71           65 of 66
``tmc_cmf``          12 of 12           27 of 28
``tmc_cmf_pbuf``     27 of 27           51 of 52
===================  =================  ==================

Every other module reached every point. The annotated sources that the run
leaves in ``build/coverage/annotated`` mark each point missed. Of the 207
bins, 131 were hit and 76 are empty, each with the reason given above.

``regs_header`` failed in that run because its testbench, reading the
registers in a loop, gave the APB select two nonblocking assignments in one
time step, 0 at the end of one read and 1 at the start of the next. Verilator
5.052 kept 0, the assignment that comes later in the source, where the
simulator keeps the one executed last. A small testbench with no design shows
the same in Verilator when the reads are called from a loop, and not when
they are written out one after another. Every
second setup phase therefore had the select low, the read returned 0, and the
top's ``a_apb_enable_selected`` assertion fired. The testbench now drives the
bus with blocking assignments at the falling edge and samples a quarter period
before the rising edge, as the other testbenches do. It passes in Verilator
(``make coverage ONLY=regs_header``) and in the simulator (``make test
ONLY=regs_header``), and it is no longer listed in ``dv/coverage_known.txt``.

Continuous integration
----------------------

``make ci`` runs ``dv/ci.sh``. It builds the model and DPI libraries once and
then runs the six steps side by side, each into its own log in ``build/ci``.
The steps share one job slot per core, as ``nproc`` counts them. A slot is a
lock file in the folder that ``JOB_SLOTS`` names, and every simulation of the
test step, every coverage build and run, every proof task and simulation twin
and every mutant copy holds one while it runs (``dv/regress.py --hold`` runs a
command of another step in a slot). Slot N belongs to the Nth CPU that the run
may use, and a job starts bound to the CPU of its slot. The steps together
therefore keep to one job a core on any machine, and none waits for another to
end. The coverage build of the long rows holds no slot. It starts at once and
compiles on every core, because it and the coverage runs after it form the
longest chain of the run. Lint and elab take under a minute together and hold
no slot either.

A job that waits for a slot queues on a lock file, one for long jobs and one
for short ones, and only the first job of each queue looks for a free slot.
The long rows (``throughput``, ``ratio``, the ``detect`` rows,
``pasid_throughput``, the ``pasid_random`` rows, the ``page64_`` rows, the
two ``random`` rows with 64 KB jobs and the dictionary ``throughput``,
``ratio``, ``slots`` and ``verify`` rows) and the longest proof
tasks (``FORMAL_LONG`` in ``formal/formal.mk``) look twenty times as often as
other jobs, so they take a freed slot first. A job that frees a slot waits 0.3
s before it can take one again.

A mutant's simulation runs in a session of its own, and one that passes its
time limit is killed with its whole process group, so no simulator runs on
after its script has ended. A mutant row whose line has moved is applied at
the nearest line that holds its old text, as ``dv/mutants.py follow`` moves
it, and counts as gone only when no line holds that text.

Each proof task is a make target of its own (``formal-ddecode.op``, for
example) and runs in its own ``sby`` call on one process. ``make formal`` runs
them with one make job a core. A task's time limit therefore counts only its
own run, and not a wait for a slot or for the other tasks of its file.

Each step keeps its own exit code, wall time and CPU time (that of its
processes once they have ended). Once all have ended, the logs are printed in
step order, each followed by ``STEP PASS`` or ``STEP FAIL``. Lint, elab and
formal count one each. Test, coverage and mutants add the counts of their own
last line, and such a step fails when that line is missing. The run ends with
its wall and CPU time and ``N passed, N failed``.

CPU time
~~~~~~~~

A CI machine may have two cores, and a run of ``.ci/run`` must end within 75
minutes there, so that a day on which the machine runs twice as slow still
ends within the 120 minutes that CI allows. The run must also use at most 60%
of the CPU time of the release 1.1 schedule, measured on the same machine on
the same day, and on eight cores it stays near half an hour. Every step, row,
proof task, mutant and target measurement of that schedule is kept, each row
still runs in the simulator, and the rows that coverage runs still reach
every point that the whole CI test list reaches. CPU time was saved in the
places below. Each was measured in CPU seconds (user and system), because the
wall time on the shared machine varied by a factor of three.

- The simulator starts one thread for each CPU that it may use. With two or
  more it compiles the design on a second thread while the first simulates,
  and that thread stays busy for most of a run. Started on one CPU, it
  compiles on the simulation thread. ``top_ratio`` took 61 to 69 CPU-s on one
  CPU against 71 to 107 CPU-s on two (``tools/README.rst`` lists the runs). A
  job now starts bound to the CPU of its slot, so every simulation runs on one
  thread. Ten rows of the test step (``ratio``, ``random_2``,
  ``pasid_random_2``, ``fill_mix``, ``corpus``, ``lz4_decomp``, ``irq``,
  ``regs``, ``dlane_unit`` and ``cmf_unit``) were run both ways at the same
  time on two slots each, on cores 2 to 7 at a load average of about 55. They
  took 371 CPU-s bound and 453 CPU-s unbound (18% less). Their wall time was
  11 minutes against 7, because on a machine shared with other work a job of
  one thread gets a smaller share than a job of two. On a machine of its own
  every slot keeps its core busy either way.
- A waiting long job looked for a free slot every 10 ms on its own, which cost
  0.05 CPU-s for each second that it waited, and up to six jobs waited at once
  on two cores. Only the first job of each queue looks now.
- Each of the 19 coverage builds compiled Verilator's run-time library, about
  20 CPU-s, which is most of a unit testbench's build (``fifo`` took 25 CPU-s,
  and 5 CPU-s with the library from ccache). The builds now go through ccache,
  so the library is compiled once a run.
- Every coverage build compiled at ``-O1``, although only the top-level
  testbench runs rows of minutes. The unit testbenches, ``tb_env_check`` and
  ``regs_header`` run for 0.3 to 4 s each, so they are compiled at ``-O0``,
  each on the CPU of its slot. ``ctl_unit`` took 279 CPU-s to build and 3.1
  CPU-s to run at ``-O1``, and 62 and 5.1 CPU-s at ``-O0``. The top-level
  build keeps ``-O1`` and took 920 CPU-s with two jobs, the run-time library
  taken from ccache. Verilator groups its C++ into as many files as the build
  has jobs. A group of eight files took 66 CPU-s against 62 CPU-s for the same
  files one by one, each of which also loads the 140 MB precompiled header
  (1.3 CPU-s), so the grouping is left as it is.
- In ``formal/disp.sby`` the selection of the cone of the checks took 153 and
  204 CPU-s of the ``ids`` and ``cover`` tasks before any solver started.
  ``opt_clean -purge`` now prunes the model instead and leaves the same cells
  (``doc/formal.rst``). The three tasks took 112, 99 and 137 CPU-s (``ids``,
  ``idle``, ``cover``) against 250, 90 and 333 CPU-s in the reference run
  below, and each still proves the same properties at the same depth.
- The coverage step runs only the ranked rows (see Coverage). At commit
  0d76c70, ``make coverage JOBS=2`` with the skip list took 14 minutes 50
  seconds and 1,728 CPU-s (``/usr/bin/time``, ``nice -n 10``, load average 3
  to 10 on 6 cores), against 5,029 CPU-s for the whole list in the two-core
  run of commit 2d53619 below. Its 35 rows ran for 876 CPU-s, and the rest
  went to nine builds, the top-level one the largest. It reached 1,062 of
  1,077 line points (98.6%), 1,409 of 1,422 branch points (99.1%) and 275
  bins with the same 75 empty. ``tmc_dparse`` and ``tmc_dcopy`` had changed
  since the whole-list run that was ranked, and every module still missed
  exactly as many points as in that run. A whole CI run with the ranked list
  has not been made.
- ``dict_throughput`` with one queue took 512 s in the test step of that
  two-core run, but 101 CPU-s when run alone on one core, against 88 CPU-s
  for ``throughput`` on the same 512 pages a mode. Its 2,048 compressions in
  the model take 0.2 CPU-s, so the testbench's own work leaves nothing worth
  cutting. The row started last in that run and now starts with the long
  rows.

Some places gave nothing to take. The simulator keeps no build of the
top-level testbench in its cache folder, so every run builds it again. The
model and DPI libraries are already built once, before the steps start, and
each step only finds them up to date. Each proof task keeps its engine.
``abc pdr`` had not proved ``once`` ``prove`` after 500 CPU-s, against 56
CPU-s by k-induction with yices, and yices did not finish ``ddecode_time``
``stall`` or ``cpl_once`` ``writer`` within their 1,800 s limit on the loaded
machine, where bitwuzla needs about 130 and 80 CPU-s.

Timing
~~~~~~

The runs below were made on one day on the eight-core machine, each in a
clean clone with an empty ``HOME`` and held to two cores::

   env -i PATH="$PATH" HOME=$(mktemp -d) CI=true taskset -c 0,1 /usr/bin/time -v bash .ci/run

They ran in two pairs, each pair started together on cores of its own, so
that the runs compared share the machine, the day and the load. The first
pair is the release 1.1 schedule (commit 6aea93f, the reference, cores 2
and 3) beside this release's commit c905e1a (cores 0 and 1), which holds
the new schedule and the 64 KB rows. The second pair is commit 6aea93f
again (cores 4 and 5) beside commit 7c09888 (cores 2 and 3), which holds
the new schedule with the test list of release 1.1. The other cores ran
synthesis, layout, lint and single simulations of other work, at a load
average of 2 to 13 over the four runs. Every step of every run passed. The
release 1.1 test list gave ``215 passed, 1 failed`` and the list of commit
c905e1a ``261 passed, 1 failed``, the one failure being ``ram_1r1w`` in
Verilator, a known failure.

The tables give the CPU time and the wall time of each step in seconds, as
``dv/ci.sh`` records them in ``build/ci/*.status``, and of the whole run as
``/usr/bin/time`` gives it. The steps run side by side, so their wall times
overlap, and each includes the waits of its jobs for a slot.

========================  =======  =====  ====  ====  ======  ======  ========  =======  =========
CPU time (s)              Commit   Cores  Lint  Elab  Formal  Test    Coverage  Mutants  Whole run
========================  =======  =====  ====  ====  ======  ======  ========  =======  =========
Reference, first pair     6aea93f  2      15    1     1,003   1,595   2,451     94       5,164
Release 1.2               c905e1a  2      17    1     813     2,024   3,149     163      6,171
Reference, second pair    6aea93f  2      14    1     992     1,555   2,359     90       5,016
New schedule, 1.1 rows    7c09888  2      15    1     787     1,142   1,971     72       3,991
========================  =======  =====  ====  ====  ======  ======  ========  =======  =========

========================  =======  =====  ====  ====  ======  ======  ========  =======  =========
Wall time (s)             Commit   Cores  Lint  Elab  Formal  Test    Coverage  Mutants  Whole run
========================  =======  =====  ====  ====  ======  ======  ========  =======  =========
Reference, first pair     6aea93f  2      32    5     1,889   2,400   2,600     1,928    2,601
Release 1.2               c905e1a  2      35    4     2,229   2,977   3,123     2,400    3,126
Reference, second pair    6aea93f  2      30    4     1,794   2,416   2,523     1,783    2,525
New schedule, 1.1 rows    7c09888  2      31    3     1,399   1,877   2,021     1,392    2,022
========================  =======  =====  ====  ====  ======  ======  ========  =======  =========

With the test list of release 1.1, the new schedule used 3,991 CPU-s
against 5,016 for the reference beside it, 80% of it, where the limit is
60%. It ended after 33 minutes 42 seconds against 42 minutes 5 seconds. With
the 64 KB rows (15 top-level and 2 unit rows more) this release used 6,171
CPU-s, 120% of the reference beside it, and ended after 52 minutes 5
seconds, within the 75 minutes allowed on two cores. Its coverage step
reached 973 of 986 line points (98.7%), 1,223 of 1,234 branch points
(99.1%) and 225 bins with 73 empty, each with its reason.

The earlier record of the same two commits, on another day, gave 9,506
CPU-s for the reference and 5,639 CPU-s for the new schedule (59%), the
reference with the other six cores fully loaded (load average up to 60) and
the trial at a load of up to 28. Today the reference took 5,016 and 5,164
CPU-s and the new schedule 3,991, so most of what the release 1.1 schedule
spent beyond the new one on that day came with the load, and on a quiet
machine the schedule saves a fifth of the CPU time. The largest single
part left is the top-level coverage build, 603 s of wall time on two jobs
(93 s of it in Verilator itself and the rest compiling 533 C++ files at
``-O1``), then the coverage and simulator runs of the long rows. The 64 KB
rows run for 56 to 117 s each in Verilator.

``.ci/run`` was also run on all eight cores (``taskset -c 0-7``), in clean
clones with an empty ``HOME`` and nothing else running after the first
minute, at commit 7420e95, which holds the release RTL, and again at commit
1d9c3bb, whose testbench waits 16 cycles past the end of every test and in
which ``cpl_err`` waits for its last record's interrupt. Both had every step
passing and ``265 passed, 1 failed`` (again ``ram_1r1w`` in Verilator).
Coverage reached 975 of 988 line points (98.7%), 1,223 of 1,234 branch
points (99.1%) and 225 bins with 73 empty, each with its reason, in both,
and every figure of the test step was that of the two-core run of commit
c905e1a.

========  =================  =================
Step      7420e95 wall, CPU  1d9c3bb wall, CPU
========  =================  =================
lint      32 s, 16 s         31 s, 15 s
elab      4 s, 1 s           3 s, 1 s
formal    581 s, 809 s       560 s, 790 s
test      747 s, 2,020 s     723 s, 1,976 s
coverage  825 s, 3,212 s     806 s, 3,161 s
mutants   582 s, 162 s       560 s, 159 s
whole     827 s, 6,225 s     808 s, 6,108 s
========  =================  =================

Runs of release 1.3.1
^^^^^^^^^^^^^^^^^^^^^

Commit b990fa5 was run twice at once in clean clones with an empty
``HOME``, one run held to cores 0 and 1 and the other to cores 2 to 7, with
nothing else running. Both passed every step with ``249 passed, 1 failed``,
the failure being ``ram_1r1w`` in Verilator, a known failure. Coverage
reached 1,098 of 1,112 line points, 1,450 of 1,462 branch points and 275
bins with 73 empty, each with its reason, and every mutant row was killed
(77 passed). The runs started ten minutes apart, so the two-core run shared
the machine's memory bus with the six-core run for most of its time.

========  =================  =================
Step      2 cores wall, CPU  6 cores wall, CPU
========  =================  =================
lint      38 s, 14 s         35 s, 17 s
elab      5 s, 1 s           4 s, 1 s
formal    2,007 s, 1,056 s   638 s, 1,089 s
test      2,796 s, 2,138 s   881 s, 2,062 s
coverage  2,345 s, 2,086 s   1,194 s, 2,078 s
mutants   2,514 s, 236 s     737 s, 233 s
whole     2,801 s, 5,539 s   1,195 s, 5,485 s
========  =================  =================

Runs of release 1.3.2
^^^^^^^^^^^^^^^^^^^^^

Commit 15ac8e7 was run twice in clean clones with an empty ``HOME``, one run
held to cores 0 and 1 and the other, started 45 seconds later, to cores 2 to
7, with nothing else of the project running. Both passed every step with
``260 passed, 3 failed``, the failures being known: ``ram_1r1w`` in
Verilator and ``dlane_short_rate`` in both simulators. Coverage reached
1,119 of 1,133 line points, 1,484 of 1,496 branch points and 275 bins with
73 empty, each with its reason, the figures of the whole list, and every
mutant row was killed, waived or proved (89 passed). The two-core run
shared the machine with the six-core run for its first 23 minutes.

========  =================  =================
Step      2 cores wall, CPU  6 cores wall, CPU
========  =================  =================
lint      92 s, 19 s         38 s, 18 s
elab      11 s, 2 s          5 s, 2 s
formal    2,728 s, 1,412 s   911 s, 1,452 s
test      3,640 s, 2,985 s   1,253 s, 3,046 s
coverage  2,977 s, 2,362 s   1,402 s, 2,404 s
mutants   3,250 s, 347 s     1,084 s, 364 s
whole     3,645 s, 7,131 s   1,404 s, 7,290 s
========  =================  =================

Against the runs of release 1.3.1 the whole took 1,592 CPU-s more on two
cores. The ranking keeps rows worth about 350 CPU-s more in the coverage
step, the test step runs the new unit cases and six more latency pages per
row, and the mutant step twelve more rows. How much of the rest is the
machine's speed on the day was not measured.

Runs of release 1.3.3
^^^^^^^^^^^^^^^^^^^^^

Commit 6f4fec3 was run twice in clean clones with an empty ``HOME``, one run
held to cores 0 and 1 and the other, started 45 seconds later, to cores 2 to
7, with nothing else of the project running. Both passed every step with
``276 passed, 1 failed``, the failure being the known ``ram_1r1w`` in
Verilator. Coverage reached 1,148 of 1,162 line points, 1,512 of 1,526
branch points and 275 bins with 73 empty, each with its reason, on the
ranked rows, and every mutant row was killed, waived or proved (101
passed). The two-core run shared the machine with the six-core run for its
first 39 minutes.

========  =================  =================
Step      2 cores wall, CPU  6 cores wall, CPU
========  =================  =================
lint      156 s, 37 s        72 s, 33 s
elab      10 s, 2 s          8 s, 3 s
formal    4,520 s, 3,221 s   1,485 s, 3,292 s
test      5,716 s, 3,601 s   2,043 s, 4,092 s
coverage  5,040 s, 3,941 s   2,360 s, 4,184 s
mutants   5,426 s, 557 s     1,876 s, 704 s
whole     5,725 s, 11,370 s  2,363 s, 12,315 s
========  =================  =================

The two-core run took 95 minutes 25 seconds, past the 90 minutes allowed.
A second two-core run of the same commit, alone on the machine, took 102
minutes 21 seconds and 12,217 CPU-s (formal 4,700 s and 3,106 CPU-s,
coverage 5,289 s and 4,305 CPU-s, mutants 5,876 s and 666 CPU-s), every
step passing with the same counts.
Against the runs of release 1.3.2 the whole took about 4,200 CPU-s more on
two cores. The decode proofs take most of the formal step's growth (their
task ``op`` alone about 12 to 20 minutes), and the mended decompression lane,
larger in its parser and copy engine, is simulated in every lane of both
instances in every top-level row, which lengthens the test and coverage
steps (``parse_ext`` took 1,231 s in the coverage build against 762 CPU-s
before). The mutant step runs twelve more rows. How much of the rest is the
machine's speed on the day, or the six-core run beside it, was not measured.

Steps of the dictionary release
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The two-core run of the release code took 99 minutes 4 seconds and 11,822
CPU-s. Each step was then run alone on another day, on two cores that
nothing else of the project used, with ``JOB_SLOTS`` set to two slots, as
``make test``, ``make -k -j2 formal``, ``make coverage COV_TOP_JOBS=2`` and
``make mutants JOBS=2`` under ``/usr/bin/time``. Formal ran beside test, and
coverage ran beside proof tasks of the solver trials below, so their wall
times overlap. ccache was not installed, so every coverage build compiled
Verilator's run-time library. Lint and elab were not run. A whole
``.ci/run`` of this schedule was not made.

=========  ======  ========  =============  ==================================
Step       CPU s   Wall s    Result         Largest parts (CPU s)
=========  ======  ========  =============  ==================================
Test       1,925   1,395     133 passed     ``top_dict_throughput_4`` 56,
                                            ``top_dict_ratio`` 55, each
                                            ``top_detect_N`` 46 to 53
Formal     1,141   1,417     every task     ``fill.dict`` 255, ``ddecode.op``
                             passed         187, ``disp.idle`` 83
Coverage   1,400   1,059     35 passed,     top-level build 615 s of wall
                             1 failed       time, the 35 rows 750
Mutants    164     105       65 passed
=========  ======  ========  =============  ==================================

The one coverage failure is ``ram_1r1w`` in Verilator, a known failure.
The four steps took 4,630 CPU-s, against 11,778 for the same steps in the
release run, and every step shrank by a factor of 2.1 to 3.0, coverage
included, whose work no change touched. The difference therefore lies in
the machine's speed on the two days and not in the schedule, and the
release run is not a reference for savings.

The simulations of the test step took 1,895 CPU-s: 1,859 for the 106
top-level rows, of which 436 for the 22 dictionary rows, and 36 for the
rest.
Every top-level row builds the testbench again, because the simulator keeps
no build once a DPI-C library is loaded (``tools/README.rst``). A row spends
about 0.8 CPU-s in the front end and compiles its hot code while it runs
(3.4 of the 8.4 CPU-s of ``top_corners``).

The ``idle`` task of ``formal-disp`` spent 56 CPU-s splitting cells into bit
slices before its purge. Without the split it passes in 26 to 30 CPU-s
against 83, with every property, engine and depth kept. Two other solvers
were tried on the two longest proofs. On ``ddecode.op`` the induction step
had used 176 CPU-s with Boolector and 201 with Yices without ending,
against 187 CPU-s for the whole task with Bitwuzla. On ``fill.dict`` it had
used 171 and 196 CPU-s without ending, against 255 for the whole task with
Bitwuzla. The trials were stopped there, and both tasks keep Bitwuzla.

Earlier record
^^^^^^^^^^^^^^

These runs were made on earlier days, before the runs above, with the
command above (``taskset -c 0,1`` for the reference, ``taskset -c 2,3`` for
the trial and ``taskset -c 2-7`` for the six-core run).

========================  =======  =====  ====  ====  ======  ======  ========  =======  =========
CPU time (s)              Commit   Cores  Lint  Elab  Formal  Test    Coverage  Mutants  Whole run
========================  =======  =====  ====  ====  ======  ======  ========  =======  =========
Reference                 6aea93f  2      22    2     1,845   3,029   4,431     172      9,506
Trial, two slots          7c09888  2      17    1     1,170   1,687   2,650     109      5,639
With 64 KB rows, loaded   7f3f96a  6      27    2     1,305   2,792   4,654     262      9,048
========================  =======  =====  ====  ====  ======  ======  ========  =======  =========

========================  =======  =====  ====  ====  ======  ======  ========  =======  =========
Wall time (s)             Commit   Cores  Lint  Elab  Formal  Test    Coverage  Mutants  Whole run
========================  =======  =====  ====  ====  ======  ======  ========  =======  =========
Reference                 6aea93f  2      45    5     3,308   4,441   4,849     3,481    4,851
Trial, two slots          7c09888  2      33    2     2,091   2,821   2,954     2,072    2,956
With 64 KB rows, loaded   7f3f96a  6      55    5     2,642   2,993   3,150     2,721    3,159
========================  =======  =====  ====  ====  ======  ======  ========  =======  =========

The reference ran while other work kept the other six cores busy (load
average 5 to 60). The trial's processes were moved onto cores 2 to 7 a few
seconds after they started by a script that kept other work off cores 0
and 1, so it was not held to two cores, although with two slots it kept 1.9
cores busy on average, and it met a load of up to 28. The six-core run of
commit 7f3f96a failed two steps on faults of the integration that were
fixed in commit f843b19 (the read path proof did not read the models of the
two new page buffer macros, and ``top_rand_init`` stopped in Verilator on a
history range assertion without a reset term).

Earlier runs
~~~~~~~~~~~~

These runs are those of the schedules before the one above, when a
two-core run had to end within 90 minutes. The run was timed in a clean
clone with an empty ``HOME`` on two cores that nothing else used::

   env -i PATH="$PATH" HOME=$(mktemp -d) CI=true taskset -c 0,1 bash .ci/run

At commit 9e9e16b it took 57 minutes 17 seconds, with every step passing and
``167 passed, 1 failed`` (the one is ``ram_1r1w`` in Verilator, a known
failure). The steps used 112 CPU-minutes in all, so the two cores were busy
for nearly the whole run. A run at commit abe078c, before four top-level
rows were added, took 58 minutes 41 seconds and 114 CPU-minutes.

========  =========  ========  ================================================
Step      Wall time  CPU time  Longest part
========  =========  ========  ================================================
lint      46 s       22 s
elab      3 s        1 s
formal    3,435 s    1,643 s   ``axi_rd`` counts task, 373 s
test      3,171 s    1,908 s   ``top_detect_1``, 251 s
coverage  3,111 s    3,086 s   top-level build, 946 s, then ``top_fill_read``,
                               73 s
mutants   3,121 s    116 s
========  =========  ========  ================================================

The step times overlap, because the steps run side by side, and each
includes the waits of its jobs for a slot. In that run a thread that freed a
slot took it back at once, so the coverage rows kept both slots once they
started. The last unit row of the test step and most proof tasks and mutants
waited for them, which is why those steps end late. A thread now waits
0.3 s after it frees a slot, and a short job looks for one every 0.2 s. This
was not timed on two cores. The longest proof task took 373 s against its
limit of 1,800 s. Coverage reached 882 of 888 line points (99.3%) and 1,148
of 1,160 branch points (99.0%), and 137 of the 209 bins were hit, each empty
bin with its reason.

The run was timed again on two cores at commit 012019d, which holds the
release RTL and the two later changes above. It took 48 minutes 5 seconds and
95 CPU-minutes, with every step passing and ``167 passed, 1 failed`` (again
``ram_1r1w`` in Verilator). Formal ended after 2,243 s, test after 2,759 s,
coverage after 2,883 s and mutants after 2,103 s, and coverage reached the
same figures as the eight-core run below.

The same run on eight cores, at commit 012019d (the release RTL, with the
slot and proof file changes above), took 14 minutes 53 seconds in a clean
clone with an empty ``HOME`` and nothing else running, with every step
passing and ``167 passed, 1 failed`` (again ``ram_1r1w`` in Verilator). The
steps used 112 CPU-minutes. Its command was the one above without
``taskset``.

========  =========  ========  ================================================
Step      Wall time  CPU time  Longest part
========  =========  ========  ================================================
lint      25 s       19 s
elab      2 s        1 s
formal    681 s      1,461 s
test      779 s      2,374 s   ``top_detect_2``, 148 s
coverage  891 s      2,781 s
mutants   735 s      126 s
========  =========  ========  ================================================

Coverage in that run reached 920 of 926 line points (99.4%) and 1,184 of
1,196 branch points (99.0%), and 137 of the 209 bins were hit, each empty
bin with its reason. Every mutant was killed or waived (``30 passed, 0
failed``).

With PASID-tagged queues, ``.ci/run`` in a clean clone with an empty
``HOME`` on eight cores took 22 minutes 18 seconds at commit 7a076e5 and 165
CPU-minutes, with every step passing and ``215 passed, 1 failed`` (again
``ram_1r1w`` in Verilator). Formal ended after 1,078 s, test after 1,124 s,
mutants after 1,096 s and coverage after 1,335 s. Coverage reached 925 of
932 line points (99.2%) and 1,211 of 1,222 branch points (99.1%), and 136 of
the 209 bins were hit, each empty bin with its reason. All 42 mutants were
killed, waived or proved equivalent. On two cores the same command with
``taskset -c 0,1`` took 67 minutes 39 seconds at commit 1b13aa3, which had
four top-level rows fewer, while other simulations ran on the remaining
cores for its first 50 minutes. Its coverage step failed there, on the three
``VERIFY_ERR`` bins that the ``verify_err`` test and one reason now cover,
and every other step passed (``207 passed, 1 failed``, 133 CPU-minutes).
The release was then run the same way on two cores at commit 5c76014, whose
RTL, tests and scripts are those of 7a076e5, with nothing else running. It
took 63 minutes 16 seconds and 125 CPU-minutes, with every step passing
and ``215 passed, 1 failed`` (``ram_1r1w`` in Verilator).

Before this schedule, formal ran on six make jobs and mutants on two beside
test and coverage, outside the slots, and the tasks of one proof file
started together in one ``sby`` call. The coverage step ran the target rows
in full. The release was run that way at commit 42b5a85 (RTL of commit
1ebbc60) and took 29 minutes 48 seconds on 8 cores, with every step passing
and ``160 passed, 1 failed``. That schedule was not timed on two cores.

Results
-------

These results are from the RTL and model as they stood when this section was
written, with every testbench check enabled. The functional tests,
``tb_env_check`` and ``latency`` ran in the simulator and in Verilator 5.052
with the same outcome, and ``throughput``, ``ratio`` and ``detect`` ran in
Verilator only. The ``latency`` row is the simulator's.

========================  ==============================================  ==========
Test                      Result                                          Verdict
========================  ==============================================  ==========
``tb_env_check``          2,137 checks of the memory model and APB        pass
                          driver
``regs``, ``lz4_decomp``  every check                                     pass
other functional tests    every record, data, region and interrupt        see below
                          check of the 15 remaining tests
``throughput``            byte mode 13.45, word mode 29.27 input bytes a  see below
                          cycle; up to 16 reads and 19 writes
                          outstanding
``ratio``                 1,056,695 bytes against 991,143 (1.066), 30     see below
                          pattern pages left out
``latency``               worst 660 cycles over 6 pages (623 to 660)      pass
``detect``                20,000 of 20,000 flagged: parser 13,995,        pass
                          stream CRC 6,005, page CRC 0, no miss
========================  ==============================================  ==========

Every test that compresses fails on the write engine's own assertion
``a_w_ready_when_pulled``, which fires for each compression lane, although
the records and data of those runs match the model. In the simulator the
``abort`` and ``lanes`` runs also fire ``a_seq_known`` in a compression lane,
which Verilator, having no unknown values, cannot show. The runs therefore exit
non-zero, and the targets of ``throughput`` and ``ratio`` counted as not yet
met. The later runs below pass every row, the target rows among them.

Completion writer, random traffic and seed sweeps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs are on the pipelined completion writer, in the simulator. The run
times were taken with the machine shared by other simulation, synthesis and
layout jobs, at a load of 40 to 60 on 8 cores.

==========================  ==============================================  ==========
Test                        Result                                          Verdict
==========================  ==============================================  ==========
``cpl_rate``                847 records per 1,000 cycles behind a backlog   pass
                            (61 records in 72 cycles over four batches),
                            bursts of up to 8 records; a plain stream of
                            zero pages and short decompressions gives 13
                            completions per 1,000 cycles
``cpl_err``                 SLVERR on slot 0 and DECERR on slot 8, each     pass
                            with four later records lost and written in
                            order, halt cause 2, one log entry, no
                            interrupt from a lost record, recovery
``random``, seeds 1 to 4    240 jobs each, every record and byte as the     pass
                            model, the lz4 library and zlib give them
==========================  ==============================================  ==========

With ``make test-top JOBS=2`` at that load, the rows took 44 s
(``top_cpl_rate``), 40 s (``top_cpl_err``) and 165 to 216 s
(``top_random_1`` to ``top_random_4``). A ``random`` run took 64 s with 100
jobs per instance and 99 s with 160 on the machine before the load rose.

``make seeds`` ran the tests below on seeds 1 to 20, three at a time,
and ``drain`` also on seeds 21 to 80. No run failed and no assertion fired,
so the page-buffer fill assertion of the match finder was not seen again.

===============  =======  ========  ===================================
Test             Seeds    Failed    Time for all seeds (s)
===============  =======  ========  ===================================
``drain``        1 to 80  none      335 for 1 to 20, 892 for 21 to 80
``abort``        1 to 20  none      274
``axi_err``      1 to 20  none      341
``desc_err``     1 to 20  none      70
``reset``        1 to 20  none      770
``dual``         1 to 20  none      1,089
``random``       1 to 20  none      1,330
===============  =======  ========  ===================================

Time coalescing and a further seed sweep
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs are on ``random`` with time coalescing and held record responses,
``irq`` with its held records, ``smoke`` with its word-mode page and the
interrupt sink that models record retirement. They ran in the simulator, and
in Verilator 5.052 where the verdict says both, at a load of 20 to 25 on 8
cores.

===========================  ===================================================  ==========
Test                         Result                                               Verdict
===========================  ===================================================  ==========
``smoke``                    a byte-mode and a word-mode page each compressed     pass, both
                             and decompressed
``irq`` with held records    every raise as predicted, and 2 records opened and   pass, both
                             2 closed an interval at a time raise
``irq`` with spaced records  2 interrupts on queue 6 and 1 on queue 7, as the     pass, both
                             rule gives them
``irq_pending``              every check                                          pass, both
``random``, seeds 1 to 4     138 to 176 interrupts per run, every queue with      pass, both
                             coalescing on raised, and one record in the cycle
                             of a time raise in two runs of each simulator
``cpl_rate``, ``cpl_err``    as before                                            pass
===========================  ===================================================  ==========

``make seeds`` (``JOBS=2``) then ran the tests below. Except for ``random``,
whose traffic changed with these additions, no earlier sweep used these
seeds. The first four ``random`` seeds ran one at a time, and ``irq`` ran
with its spaced records.

===============  ========  ======  ======================
Test             Seeds     Failed  Time for all seeds (s)
===============  ========  ======  ======================
``random``       5 to 24   none    2,251
``abort``        21 to 30  none    172
``axi_err``      21 to 30  none    161
``drain``        81 to 90  none    163
``reset``        21 to 30  none    141
``watchdog``     21 to 30  none    198
``ras_pbuf``     21 to 30  none    73
``ras_dobuf``    21 to 30  none    82
``ras_parity``   21 to 30  none    70
``cpl_err``      21 to 30  none    163
``irq``          1 to 6    none    about 132
===============  ========  ======  ======================

The Verilator build of the testbench also ran ``random`` on seeds 25 to 34
and ``irq`` on seeds 1 to 6, two at a time, outside ``make``. Every run
passed.

Over the 20 ``random`` seeds of the simulator the sink checked 3,041 interrupts and counted
102 raises as hidden. A record fell in the cycle of a time raise 9 times,
each opening the next interval, and never reached the count there, so the
closing case is run only by ``irq``. Record bursts held at most 3 records.

The interrupt checks were tried against two copies of the sink with a planted
fault, outside the project. A sink that predicts each time raise 30 cycles
late fails ``random`` seed 1 with 101 errors. A sink that keeps a record
published in the cycle of a time raise in the closing interval passed every
raise check of ``irq`` while it had only the held records, which showed that
the acceptance window cannot tell the two rules apart. With the spaced
records added, the same sink fails ``irq`` on an interrupt of queue 6 that it
did not predict.

Fill path tests
~~~~~~~~~~~~~~~

The ``fill_`` tests attack from the top level the two rules that the fill
proof (``formal-fill``) assumes at the compression lane's ports: a 16 KB
compression is given only to an idle lane, and the read path returns to a
lane exactly the beats of every burst it asked for, in order. A break of
either would show as a wrong page, a wrong status, a missing or second
record, a hang, a failed check of the read watch or an RTL assertion. The
sweeps below ran with ``make seeds TEST=name FIRST=1 COUNT=10 JOBS=1`` at a
load of 25 to 45 on 8 cores, on the RTL of commit 613a4ee. The sweep of
``fill_read`` was stopped after seed 6 to move to newer RTL.

==============  ========  ======  =====================
Test            Seeds     Failed  Time per seed (s)
==============  ========  ======  =====================
``fill_mix``    1 to 10   none    52 to 103
``fill_stop``   1 to 10   none    94 to 170
``fill_reset``  1 to 10   none    49 to 88
``fill_read``   1 to 6    none    117 to 180
==============  ========  ======  =====================

On the RTL of commit 193735d, with its registered lane reports, the four
rows pass on their own seeds in the simulator (``make test-top ONLY=fill``)
and in Verilator 5.052 (``make test-top-verilator ONLY=fill``). On the RTL of
commit 3255d6f, which keeps those reports and takes back that commit's change
to the compression lane, the rows pass in the simulator and in Verilator,
and seeds 11 to 15 of each test pass with ``make seeds TEST=name FIRST=11
COUNT=5 JOBS=1`` (35 to 101 s a seed). In every run all the 16 KB pages started, and in the ten ``fill_mix`` runs 6
to 8 of the 8 pages started while the three other compression lanes had
reads outstanding. In ``fill_stop`` every abort, drain and halt and in
``fill_reset`` every reset came at the point it names, and the ``fill_read``
row answered each of its 19 injected error beats once. Applied to 4 KB pages
as well, where they do not hold, the two 16 KB checks of the read watch
fired 61 times in one ``fill_reset`` run, so both can fail. No failure was
found, and the page-buffer fill assertion did not fire.

Seed sweeps after the lane port change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These sweeps ran with ``make seeds`` outside CI, at a load of 25 to 60 on 8
cores, and lower for the last rows. The first two ran on the RTL of commit
613a4ee. The others ran on commit 4dc2279, in which the lanes' done and error
ports and the decompression lanes' read beat valid are driven straight from
flops, and the last rows on commit 3255d6f, which changes only
``rtl/tmc_top.sv`` from 4dc2279. Every sweep ran one seed at a time unless the
time says otherwise, and the time is the wall time of the whole sweep. The
rows down to the first ``reset`` row ran on the testbench before the APB
driver's reservation, and the rows after it on the testbench with it. No run
fired the page-buffer fill assertion of the match finder, and no run failed a
check of the design.

====================  ==========  =========  =======  =================  ==============
Test                  Seeds       Simulator  RTL      Failed             Time (s)
====================  ==========  =========  =======  =================  ==============
``drain``             141 to 180  simulator  613a4ee  none               274 (2 jobs)
``random``            61 to 80    simulator  613a4ee  none               2,013 (2 jobs)
``drain``             181 to 200  simulator  4dc2279  none               744
``abort``             41 to 50    simulator  4dc2279  none               270
``axi_err``           41 to 50    simulator  4dc2279  none               352
``reset``             41 to 48    simulator  4dc2279  42, 47, 48 (hang)  2,805
``reset``             41 to 50    simulator  4dc2279  none               756
``lanes``             41 to 50    simulator  4dc2279  none               611
``dual``              41 to 50    simulator  4dc2279  none               355 (2 jobs)
``cmf_unit``          201 to 223  simulator  4dc2279  none               185
``clane_unit``        201 to 223  simulator  4dc2279  none               44
``clane_cmf_unit``    201 to 223  simulator  4dc2279  none               115
``dlane_unit``        201 to 223  simulator  4dc2279  none               69
``dlane_parse_unit``  201 to 223  simulator  4dc2279  none               67
``dlane_copy_unit``   201 to 223  simulator  4dc2279  none               43
``drain``             201 to 220  simulator  3255d6f  none               137
``abort``             51 to 60    simulator  3255d6f  none               77
``reset``             51 to 60    simulator  3255d6f  none               150 (2 jobs)
====================  ==========  =========  =======  =================  ==============

Seeds 42, 47 and 48 of ``reset`` never finished. Seed 42 ran into the test's
own watchdog at 8,000,000 cycles, on 613a4ee as well as on 4dc2279, with no
check failing before it. Seeds 47 and 48 were stopped after 15 and 13
minutes, against under 90 seconds for a passing seed. A trace of seed 42
showed the cause in the testbench. In the test's third reset, accesses that
the reset cut short kept the APB bus until the last cycle of the 3-cycle
reset. The access meant for the first cycle after the reset then got the bus
too late, waited for a reset that had already passed, and never started.
With the reservation described under the host driver, seeds 42, 47 and 48
pass and so does the sweep of seeds 41 to 50. Seeds 42 and 47 now run in CI
as ``top_reset_42`` and ``top_reset_47``.

Every unit testbench takes its seed from ``+seed``. The logs of all but
``dlane_parse_unit``, which prints only the figures of a fixed page, differ
from seed to seed. Each unit row ran as two sweeps (seeds 201 to 203 and 204
to 223), two rows at a time, and the time is the sum of both.

Not run, for lack of time at that load: ``random`` seeds 81 to 100 and the
Verilator run of ``top_drain``, ``top_random_1`` to
``top_random_4`` and ``top_rand_init`` on 4dc2279, whose build was stopped
before it finished. Whether the fill assertion depends on two-state or random
initial values was therefore not checked by these sweeps.

Decompression parser corners
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``parse_pairs`` and ``parse_bounds`` aim at the parser's input window. A slip
in the literal chunking, in the merge of a new beat into the window or in the
decode of two sequences in one cycle would show as a wrong byte, a wrong cause
or a hang on some mix of run length, match length and beat position. Both
rows were run on the release RTL with ``make test-top ONLY=top_parse_
JOBS=2`` and ``make test-top-verilator ONLY=top_parse_``, at a load of 40 to
80 on 8 cores. The CPU times are those of one run of each row alone.

====================  ========  ==========  ==================  =================  ==========
Test                  Jobs      Cycles      Simulator CPU (s)   Verilator CPU (s)  Verdict
====================  ========  ==========  ==================  =================  ==========
``top_parse_pairs``   140       21,543      29                  14                 pass
``top_parse_bounds``  162       12,805      25                  8                  pass
====================  ========  ==========  ==================  =================  ==========

The cycle counts are the simulator's. Verilator draws other memory delays
from the same seed and took 21,611 and 12,859 cycles. The tests' own checks
were each tried once with a fault planted in the test. A wrong expected cause
for the streams that end before the offset gave 16 errors, one for each
literal length, and one flipped byte in an expected page made the model
predict ``CRC_ERR`` for it, which the test reported.

With the parser of commit 3b59c82, which chooses each step apart from its
checks and registers the literal chunk, both rows and ``corners``,
``decode_causes`` and ``lz4_decomp`` pass in both simulators, with the same
cycle counts as on the release RTL.

Four faults of the mutant table in the decompression lane were applied to a
copy and run against both rows in the simulator. M14 (``tmc_dibuf``) and M25
(``tmc_dsegq``) fail both rows on RTL assertions. M27 (``tmc_dcopy``) fails
``parse_pairs`` on wrong page CRCs and ``parse_bounds`` on an RTL assertion
alone, because the output of a failed job is undefined. M10, which holds the
lane's stop flag, passes both rows, which never stop a lane.

With the span steps of commit eaf62fe, which push the first literal chunk
with the literal extension byte and take the offset and the first match
extension byte with the last chunk, ``dlane_parse_unit``, ``dlane_copy_unit``
and ``dlane_unit`` pass in the simulator on their CI seeds, as do the 29
top-level rows that decompress (``latency``, ``pasid_latency``,
``parse_pairs``, ``parse_bounds``, ``lz4_decomp``, ``detect`` and its four
parts, ``dict_latency``, ``dict_basic``, ``dict_edges``, ``dict_random``
1 and 2, ``page64_lengths``, ``page64_latency``, ``verify``,
``verify_err``, ``decode_causes``, ``corners``, ``random`` 1 to 4 and the
four 64 KB ``random`` rows). Verilator and other seeds were not run. The
twelve mutant rows M67 to M78 were drawn with ``python3 dv/mutants.py draw
--since 72befb8 --count 12 --seed span --test dlane=dlane_unit`` over the
changed parser lines, after ``follow`` had moved no earlier row. A run of
the whole table with two jobs killed all twelve, five on assertions of the
parser or the copy engine and seven on a status that differs from the
model's, and reported ``77 passed, 0 failed``.

Seed sweeps after the extension steps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rows that decompress were swept outside CI on commit 439ecb8, whose RTL
is that of the extension steps (commit eaf62fe), on seeds that no row of
``dv/tests/top_tests.txt`` and no sweep recorded above uses. Every run was in
the simulator with ``make seeds`` (``LIST=dv/tests.txt`` for the three lane
rows), two simulations at a time, each held to a core of its own, at a load
of 1 to 4 on 8 cores. Seed 401 of each row ran first to size the sweep, and
the rest of its range followed. ``random`` is the row ``top_random_1``,
``random_64k`` the row ``top_random_64k_5``, whose ``+PAGE64 +PAGES=40`` the
sweep keeps, and ``pasid_random`` and ``dict_random`` are
``top_pasid_random_1`` and ``top_dict_random_1``.
The time is the wall time of each sweep, seed 401 included, and the whole
took 52 minutes.

====================  ==========  ======  =================  ========
Test                  Seeds       Failed  Time per seed (s)  Time (s)
====================  ==========  ======  =================  ========
``parse_ext``         401 to 416  none    86 to 196          1,696
``parse_pairs``       401 to 430  none    13 to 15           419
``parse_bounds``      401 to 430  none    7 to 9             239
``lz4_decomp``        401 to 430  none    4 to 9             204
``decode_causes``     401 to 430  none    1 to 2             46
``random``            401 to 425  none    15 to 27           528
``random_64k``        401 to 425  none    13 to 22           402
``pasid_random``      401 to 425  none    15 to 23           459
``dict_random``       401 to 416  none    24 to 34           453
``dict_edges``        401 to 416  none    20 to 29           346
``page64_lengths``    401 to 412  none    23 to 26           290
``page64_far``        401 to 412  none    16 to 21           214
``verify``            401 to 430  none    3 to 4             96
``verify_err``        401 to 416  none    13 to 15           223
``abort_decomp``      401 to 440  none    2                  67
``latency``           401 to 440  none    3 to 4             124
``pasid_latency``     401 to 440  none    3                  120
``dlane_unit``        401 to 440  none    4 to 5             157
``dlane_parse_unit``  401 to 420  none    1                  21
``dlane_copy_unit``   401 to 440  none    1 to 3             64
====================  ==========  ======  =================  ========

All 533 runs passed, and no assertion fired. The 16 ``parse_ext`` runs posted
3,943 to 3,961 jobs each, and the 25 runs of ``random_64k`` drew 172 pages
of 64 KB.

The worst page of a ``latency`` run took 637 to 694 cycles and that of a
``pasid_latency`` run 638 to 694, and no built A or B page took more than 652.
The 694 cycles, on seed 414 of both rows, are those of one corpus page of
kind 6 compressed to 2,073 bytes, 6 cycles inside the 700-cycle target. In
``dlane_unit`` the page of 17 literals and 31-byte matches took 278 or 279
cycles and the four extension pages 277 or 278, against the testbench's limit
of 288.

The logs of ``abort_decomp``, ``decode_causes``, ``dict_edges``,
``lz4_decomp``, ``page64_lengths`` and ``verify`` print only counts and were
the same on every seed. Their seeds change the memory model's delays and,
except in ``dict_edges``, the corpus pages or random bytes that the test
draws, but the logs do not show it. The sweep ran nothing in Verilator, and
no coverage or mutant run. Other rows that decompress, such as
``corners``, ``crc_check``, ``detect``, ``dict_basic``, ``dict_latency`` and
``page64_latency``, were not swept.

Seed sweeps after the whole-sequence steps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rows that the parser's whole sequences of 15 to 31 literals and its
third and fourth sequences touch were swept outside CI on commit febe008,
whose RTL is that of commit e2ae441. Every run was in the simulator with
``make seeds JOBS=2`` (``LIST=dv/tests.txt`` for the two unit rows), each
simulation held to a core of its own, at a load of 2 to 25 on 8 cores. The
seeds of ``parse_ext``, ``parse_pairs``, ``decode_causes`` and
``lz4_decomp`` are used by no row and no sweep recorded above. The time is
the wall time of each sweep.

====================  ==========  ======  =================  ========
Test                  Seeds       Failed  Time per seed (s)  Time (s)
====================  ==========  ======  =================  ========
``latency``           2 to 21     none    11 to 20           178
``pasid_latency``     2 to 21     none    11 to 22           174
``dlane_unit``        1 to 12     none    6 to 8             41
``dlane_parse_unit``  1 to 12     none    2                  12
``parse_pairs``       501 to 506  none    19 to 22           63
``decode_causes``     501 to 504  none    2 to 3             6
``lz4_decomp``        501 to 504  none    18 to 21           39
``parse_ext``         501 to 506  none    193 to 213         613
====================  ==========  ======  =================  ========

All 84 runs passed, and no assertion fired. Each latency run timed 22 pages
(6 corpus, 2 A, 8 B, 4 D and 2 E pages). The table gives the range over the
20 seeds of the worst page of each kind in a run.

==============  ============  =================
Pages           ``latency``   ``pasid_latency``
==============  ============  =================
corpus          632 to 645    632 to 645
A               629 to 630    629 to 630
B               636 to 643    635 to 641
D               631 to 635    631 to 636
E               635 to 638    635 to 638
all 22          636 to 645    636 to 645
==============  ============  =================

The worst page took 645 cycles, on seeds 18, 20 and 21 of both rows, and
was a corpus page each time (kind 7 of 2,249 bytes on seeds 18 and 21, kind
5 of 2,186 bytes on seed 20), 55 cycles inside the 700-cycle target. No
built page took more than 643 cycles (a B page, seed 16 of ``latency``). In
``dlane_unit`` the rate pages took 276 to 286 cycles against the
testbench's limit of 288, the closest being the page of repeated words (284
to 286). The logs of ``decode_causes``, ``lz4_decomp`` and
``dlane_parse_unit`` print only counts, so the seeds show in them little or
not at all. The sweep ran nothing in Verilator. The known row
``dlane_short_rate`` was not swept. In the coverage run above it failed,
its page of 0 and 3 literals in turn with 4-byte matches taking 352 cycles
against the limit of 288. Seed 414 of ``latency``, whose corpus page of
2,073 bytes took 694 cycles in the sweep of release 1.3.1, was run again
alone with the simulator's script: that page took 629 cycles and the worst
of the run 639.

Seed sweeps after the timing changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs are on the RTL of commit ae7cfb9, which changes for timing the
decompression parser's step choice and literal chunk, the segment queue's
room flag, the fetcher's ring index, the job table's fault ranking, the
dispatcher's head search and the port copies of the compression lane's done
report and packer write beats. None of these changes is meant to alter what
is seen at a port, cycle counts included. Every run was in the simulator at a
load of 5 to 22 on 8 cores.

``make test JOBS=4`` passed all 69 rows, 19 unit and 50 top-level, with the
figures of the release: 13.44 and 29.17 input bytes a cycle (156,009 and
71,884 cycles), a worst latency of 666 cycles, a ratio of 1.0661, 20,000 of
20,000 pages flagged and 888 records per 1,000 cycles. The same rows were
then run with the testbench of ae7cfb9 on the RTL of the release (commit
1ebbc60). Apart from run times, every row printed the same log on both, so
all 160 figure lines, the cycle counts among them, are unchanged.

``make seeds FIRST=101 JOBS=4`` then ran the rows below, with
``LIST=dv/tests.txt`` for the unit rows. No sweep recorded above used these
seeds. The time is the wall time of each sweep.

================  ==========  ======  ========
Test              Seeds       Failed  Time (s)
================  ==========  ======  ========
``random``        101 to 110  none    170
``abort``         101 to 108  none    22
``drain``         101 to 108  none    27
``wrr``           101 to 106  none    50
``dual``          101 to 106  none    68
``lanes``         101 to 106  none    42
``reset``         101 to 106  none    54
``lane_mix``      101 to 106  none    98
``parse_pairs``   101 to 104  none    46
``axi_err``       101 to 106  none    35
``watchdog``      101 to 104  none    49
``sched_unit``    101 to 108  none    3
``ctl_unit``      101 to 108  none    2
``dlane_unit``    101 to 108  none    7
``clane_unit``    101 to 108  none    2
================  ==========  ======  ========

All 102 runs passed, and no assertion fired, the page-buffer fill assertion
of the match finder included. The ``random``, ``lane_mix``, ``parse_pairs``
and ``wrr`` sweeps and the four unit sweeps were repeated on the RTL of the
release in the same way, and each of these 58 runs printed the same log on
both. Verilator, coverage, the proofs and the mutant runs were not run on
this commit.

PASID-tagged queues
~~~~~~~~~~~~~~~~~~~

These runs are on the RTL of commit a37d9c8, in the simulator, with the
testbench as it stood at each run. Every row of ``make test`` passed at
commit 0f34b79 (``87 passed, 0 failed``, with ``JOBS=6`` at a load of about
10). The figures below come from the row logs of that run and of earlier
runs of the same rows.

=====================  ==========================================================  =======
Test                   Result                                                      Verdict
=====================  ==========================================================  =======
``pasid_regs``         82 register writes accepted and 10 refused (queue enabled,  pass
                       draining, aborting, a job on a lane, a descriptor read in
                       flight, a record write awaiting its response), one
                       accepted in the first cycle after reset
``axi_idle``           about 6,300 ``STATUS`` reads compared with the port; the     pass
                       bit seen clear with each kind of transaction open alone,
                       and set at most 17 cycles after the last response; reset
                       with the bit set, then correct traffic
``pasid_spaces``       16 jobs in four spaces at identical I/O addresses; no       pass
                       stray byte; 0 faults with every page mapped
``pasid_faults``       26 jobs faulting at the first, a middle and the last        pass
                       burst of a read, the first burst and last beat of a
                       write and the verify read, each with its fault address;
                       each posted again after mapping ends ``SUCCESS``
``pasid_rings``        SQ fault halts with cause 1, CQ fault with cause 2 and      pass
                       3 records lost; other queues unaffected
``pasid_share``        8 rounds of two PASIDs in one compression lane, one job     pass
                       faulting and the other ``SUCCESS``
``pasid_walk``         a 1,500-cycle walk on one queue's write delayed it by       pass
                       1,490 cycles and 41 other writes by 0 cycles
``pasid_random``       200 jobs, 6 aborted batches, about 25 ``RD_ERR`` and 10     pass
                       ``WR_ERR`` records a run, each with its fault address
``verify_err``         12 verify jobs whose output was changed after its writes;   pass
                       7 ``DECODE_ERR`` and 5 ``STREAM_CRC_ERR`` as the model
                       predicts, one with a later verify read error that still
                       ends ``VERIFY_ERR``
``pasid_throughput``   13.44 (byte mode) and 29.17 (word mode) input bytes a       pass
                       cycle, the untagged figures
``pasid_latency``      worst page 666 cycles, each page as untagged                pass
=====================  ==========================================================  =======

``make seeds`` then ran the new tests outside CI. Seeds 34 and 36 of
``pasid_spaces`` met a pattern page and a page that word mode cannot
compress, which the test had counted as failures. Seeds 41 and 42 of
``pasid_random`` unmapped a page that held queue 7's completion ring, and a
page shared with another job's buffer in the untagged space, which passes
addresses through. Seeds 40 and 41 of ``axi_idle`` read ``AXI_IDLE`` clear in
the cycle a record write request was raised, two cycles before it reached
the port. Each was a fault of the test, and each was fixed, and these seeds
are now rows of ``dv/tests/top_tests.txt``. The engine met the specification
in every one.

=====================  ===========  ======  ==============================
Test                   Seeds        Failed  Note
=====================  ===========  ======  ==============================
``pasid_spaces``       30 to 41     none    after the page choice was fixed
``pasid_random``       40 to 51     none    after both fixes
``axi_idle``           32 to 43     none    after the issue window was added
``pasid_faults``       40 to 42     none
``pasid_share``        40 to 42     none
``pasid_rings``        40 to 42     none
``pasid_walk``         40 to 42     none
``pasid_regs``         40 to 42     none
=====================  ===========  ======  ==============================

The lane, scheduler and control unit testbenches ran on further seeds in
their own branches (``clane_unit`` 1 to 8 and 1 to 20 in Verilator,
``dlane_unit`` 1 to 8, ``sched_unit`` 1 to 24, ``ctl_unit`` 2 to 6 and 11),
and each passed. The twelve mutant rows M31 to M42 were drawn with
``python3 dv/mutants.py draw --since 70ab066 --count 12 --seed pasid`` over
the lines changed for this feature, and ``python3 dv/mutants.py follow``
moved the earlier rows to the lines that now hold their text. All twelve are
killed by their unit tests.

The twelve rows M43 to M54 were drawn with ``python3 dv/mutants.py draw
--since a37d9c8 --count 12 --seed page64`` over the lines changed for the
64 KB page mode (commit 1fc4cd6), six in control logic and six in data, in
``tmc_dcopy``, ``tmc_cmf_pbuf``, ``tmc_cmf_scan``, ``tmc_dispatch`` and
``tmc_ram_sp``. The mutants step of the CI run of commit 7f3f96a passed all
54 rows, so each of the twelve is killed by its unit test.

Preset dictionaries
~~~~~~~~~~~~~~~~~~~

The dictionary rows were run in the simulator on the integrated RTL of the
feature, each on the seed of its row and on seeds 1 and 2 (``make seeds``),
and every run passed. ``dict_basic``, ``dict_regs``, ``dict_desc``,
``dict_noflag`` and ``dict_switch`` also passed in Verilator 5.052 on the
seeds of their rows. The existing rows ``smoke``, ``regs``, ``desc_err``,
``verify``, ``random`` 1 to 4, ``pasid_regs`` and ``page64_desc`` passed on
the same RTL. ``regs``, ``pasid_regs``, ``desc_err`` and ``page64_desc`` now
expect ``VERSION`` 0x00010300, ``CAPABILITY`` 0x07204410, a mapped register
at 0x500 and descriptor bit 13 as the dictionary flag, as the specification
gives them.

=================  ==========================================================  =======
Test               Result                                                      Verdict
=================  ==========================================================  =======
``dict_basic``     16 compressed pages decoded with their dictionary by the    pass
                   lz4 library, 12 pages decompressed, 16 loads
``dict_regs``      118 dictionary register writes taken and 23 refused;        pass
                   one load of each of three dictionaries on each lane kind
``dict_desc``      every refusal with the model's detail, no load for any      pass
``dict_edges``     704 good and 17 refused hand-built streams, 18 loads        pass
``dict_noflag``    40 decode errors with cause 2 without the flag, no          pass
                   dictionary byte in any destination
``dict_switch``    exactly three loads on each lane kind                       pass
``dict_slots``     12 pairs of a dictionary job and one without on              pass
                   compression lane 0 at once, 7 of 360 dictionary bursts
                   beside a job without one
``dict_queues``    204 jobs, 6 loads, none after every queue had 16 records;   pass
                   16.1 input bytes a cycle
``dict_change``    24 loads, every job with the bytes of its time              pass
``dict_verify``    the verified job took 3,148 cycles without dictionaries     pass
                   and 10,256 with cold ones under ``WDOG_LIMIT`` 12,524
``dict_random``    about 190 jobs a row, 63 to 70 loads, 26 to 28 compressed   pass
                   and 35 to 41 decompressed dictionary pages
=================  ==========================================================  =======

The first version of ``dict_queues`` gave every queue 24 pages and took its
window from the time each queue had a quarter of its records until one had
three quarters. It failed with a window of one cycle. The first two jobs of
queue 0 and of queue 1 had each loaded on two lanes, queues 2 and 3 waited
for reservations, and queue 1 ran ahead. Lanes then moved between queues
three times before each queue had one, and once queue 1 ran out the others
spread over its lanes. The interface specification allows each of these
moves, so the fault was the test's. The test now keeps every ring full until
each queue has 32 records and checks the window from 16 records on.

The dictionary fault rows (``dict_fault_read``, ``dict_fault_stop``,
``dict_fault_reset``, ``dict_fault_ecc``, ``dict_fault_parity``) passed on
the integrated RTL on the seeds of their rows and on seeds 201 to 203. The
first versions of the scoreboard charged a failed dictionary load to its last
failing burst, where the specification and the RTL report the first in issue
order, which a whole unmapped dictionary page showed. The scoreboard now
numbers the loads of each read ID as the load counter does.

The twelve mutant rows M55 to M66 were drawn with ``python3 dv/mutants.py
draw --since 83e91ae --count 12 --seed dict`` over the lines changed for
dictionaries, after ``python3 dv/mutants.py follow`` had moved the earlier
rows (M06 was set by hand to the page-start assignment that it changed,
because ``follow`` took the nearer reset assignment of the same text). M46
left the table, because the dispatcher line it changed was rewritten. The
draw script now numbers new rows from the highest id, since a row can
leave. M55 survived its test: it delays the younger job's encoding while the
older job holds the output stage, which changes only timing, so the lane
testbench now holds every write burst of two jobs and requires both pages to
reach the finder during the hold (``encode_overlap``), a rule that
``doc/clane.rst`` states. M62 changes the reset value of the copy engine's
dictionary flag, which every job start loads before any stage reads it.
``make formal-m62`` proves it equal to the copy engine by eqy in 742
partitions. One partition, the combinational ``s1_used``, never ended in the
sat strategy, so that strategy gives up after a minute and the partition is
proved by pdr. M63 keeps a decompression lane stopped during a load in its
load state. The lane testbench now counts the cycles of each job that do not
wait on memory and ends the run with ``$fatal`` once a job passes the
specification's bound (``L + N + 96``, or ``L + N + D/32 + 160`` with a
dictionary) by 1,024 cycles, or an idle lane leaves the next job untaken for
1,024 cycles, so M63 is killed in about 9 s, where it ran into the runner's
ten-minute time-out before.

The fill proof failed after the compression lane gained dictionary loads,
because its fill entries had gained a flag bit that the harness read as the
slot bit. With the entries read again, the proof passed for jobs without the
flag. Its induction with dictionary jobs allowed found a state in which a
dictionary job whose page is a pattern is released in the same cycle as a
load starts for its slot. The load is then left without an owner, and the
next job in that slot would read the dictionary under its own ID. The lane
now keeps a job whose page is classified as a pattern, or over its limit,
from wanting a load. The compression lane's rows with dictionaries meet that
cycle (a pattern job of a shared load released as the load fails in its
priming pass, on an empty lane and beside another queue's dictionary), and
both fail with the fix taken back.

The fill proof now has two induction tasks of depth three. The ``prove``
task takes jobs without the flag (yices). The ``dict`` task
(``make formal-fill.dict``) also takes dictionary jobs (bitwuzla). ``make
formal`` runs both, the ``dict`` task among the long tasks that start first. It assumes what the
descriptor checks and the dictionary registers ensure, that a dictionary job
is 4 KB or 16 KB and its dictionary has 1 to 256 units and ends below
``2^48``, and that the replaced encoder offers no output while the finder
primes the dictionary table. The dispatcher's rules for ``dict_load`` and for
one dictionary per lane are not assumed. Dictionary bursts are answered as
page bursts are, in request order with free gaps and a free response on
every beat. Besides the fill properties, the ``dict`` task proves these:

- a dictionary burst is requested only for the job with the flag that owns
  the running load, and lies inside that job's dictionary
  (``a_dict_read_for_dict_job``, ``a_dict_read_inside``);
- a load starts only for a job with the flag that is held, not stopped and
  not yet encoding, while the lane holds no dictionary
  (``a_load_for_dict_job``), and the slot of a starting or running load is
  not released (``a_load_slot_kept``, the fault above);
- the held dictionary is dropped only for a job with ``dict_load``, a 64 KB
  job or a double-bit error in dictionary data (``a_held_dropped_for_cause``);
- at the fill queue's input, a dictionary beat goes in load order to its
  place among the buffer's last ``D`` bytes, and a page beat into its own
  page, which lies below the last 16 KB unless the job is 64 KB
  (``a_dict_beat_in_place``, ``a_page_beat_in_page``).

A load's first and last bursts can be shorter than eight beats, so five
bursts of a lane can be open where pages alone allow three. The harness's
read model holds eight bursts in the ``dict`` task, and
``a_bursts_in_flight`` states both bounds. The induction needed lemmas on
the load counters, on the order of the loading slot's dictionary and page
requests, on the entries of each slot in the fill queue (``in_fill_r``) and
on the number of short bursts. With yices its step did not finish in ten
minutes. The cover task, which also takes dictionary jobs, reaches a
dictionary line written (step 12), a page beat pushed behind a load of the
same slot (step 10), a load that ends held (step 16) and a load given up
after some of its beats (step 10), beside its six earlier points.

=================  =====================  =====================
Task               Before (CPU-s, wall)   After (CPU-s, wall)
=================  =====================  =====================
``fill.prove``     38.9, 38 s             46.6, 46 s
``fill.cover``     33.3, 30 s             39.8, 40 s
``fill.dict``      (none)                 324.7, 5 min 24 s
=================  =====================  =====================

Two faulty copies of the lane were run against the ``dict`` task. With the
fix above taken back, its induction fails on ``a_load_slot_kept`` and
``l_load_owner``. A lane that places the dictionary one line higher in the
buffer (``BUF_BEAT_W'(2)`` in place of ``BUF_BEAT_W'(0)`` where
``load_beat_r`` is set up) fails the induction on ``l_load_count``, and the
``bmc`` task, which drops the lemmas, fails ``a_dict_beat_in_place`` at step
8. The ``bmc`` task on the shipped lane did not finish within 400 s and was
stopped.

The times were taken one task at a time with ``nice -n 10`` and
``/usr/bin/time`` on the shared six-core machine while other work ran on it.
The simulation twin (``tmc_fv_fill_tb``) now gives a third of its 4 KB and
16 KB jobs one six-unit dictionary that starts three lines into a 256-byte
block, so the concurrent forms of the new properties meet short first and
last bursts. With seed 1 it passes with 8,519 lines written and 121 jobs
done, 35 jobs with the dictionary and 42 dictionary lines written.

A two-core run of ``.ci/run`` (``taskset -c 0,1``, clean clone, empty
``HOME``, the command of the Timing section) was started on commit 2d53619,
which holds the feature before the fill proof repair, the M55 test and the
last two RTL fixes. Every other process of the machine was held to the other
six cores, which ran synthesis, layout and tests at a load average of 10 to
45. Lint (43 s), elab (6 s) and the inputs passed. The formal step failed
after 2,958 s and 1,318 CPU-s on the fill proof, and the mutants step after
3,940 s and 240 CPU-s on M55, M62 and M63. The test step passed all 131
rows (5,379 s, 3,271 CPU-s), and the coverage step failed after 5,767 s and
5,029 CPU-s on two empty bins without a reason, with 98.6% of line and
99.1% of branch points. The run took 96 minutes 10 seconds and 9,887 CPU-s
and ended ``322 passed, 5 failed``, past the 75 minutes allowed and the 90
minutes that ``.ci/run`` must keep on two cores. The dictionary rows took
1,248 s of the test step and 1,121 s of the coverage step. It is no
measurement of the final code, and the machine was not quiet, so the
two-core time must be taken again, and cut where it stays above the
limits. M63 was then run alone with ``dlane_unit`` failing at once on a
job without completion (``$fatal``), but the mutant's hang is met in a wait
of the testbench without a cycle limit, and the run was stopped after ten
minutes of wall time. On the final
code, the test rows of the feature and the earlier rows they touch passed
in ``make test`` runs on the other cores, the full test list passed at
commit 8e09fc8 (one failure of ``top_dict_queues``, a fault of the test's
first version, which passes since), and ``make coverage`` at commit f142f04
without the four measurement rows reached 1,058 of 1,073 line points
(98.6%), 1,403 of 1,416 branch points (99.1%) and 275 bins with 75 empty,
two of them the dictionary status bins whose reasons are in
``dv/coverage_exclude.txt``.

The rows that the copy engine's timing changes and the new lane case touch
were swept on the release RTL (commit 8e43011), outside CI, with ``make
seeds`` (``LIST=dv/tests.txt`` for the unit rows) on three jobs at a time.
Every seed passed.

=========================  ===========  ======
Test                       Seeds        Failed
=========================  ===========  ======
``dlane_copy_unit``        2 to 21      none
``dlane_unit``             21 to 40     none
``clane_dict_unit``        14 to 23     none
``clane_cmf_dict_unit``    14 to 19     none
``dict_random``            211 to 216   none
``dict_outcomes``          2 to 4       none
``dict_pattern``           2 to 4       none
``page64_far``             2 to 4       none
=========================  ===========  ======

Before that, ``dict_random`` passed seeds 201 to 210 and ``dlane_unit``
seeds 2 to 21 on the RTL of commit dd6d944.

Closing the 64 KB page mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before release 1.2 the RTL of both lanes and of the control path was read
again for faults at the 64 KB edges, the directed 64 KB rows ran on new
seeds, and the rows' checks were read against what the test plan says they
check. One fault of the RTL was found and fixed, in the dispatcher.

When every lane in service held a 16 KB or 64 KB job, a 16 KB head reserved
one of them, and the reservation stayed on that lane even after another lane
had emptied and been taken by a 4 KB stream. In ``reservation_moves`` of
``sched_unit`` (lanes 0, 2 and 3 holding 64 KB jobs of 20,000 cycles, lane 1
a 16 KB job of 1,000 cycles, and a 4 KB stream of a queue ahead in the
round-robin) the head started 13,017 cycles after it reached the head of its
queue, when the stream ran out, and it could otherwise have waited out the
whole 64 KB job. The reservation is now given up once another lane holds
4 KB jobs and made again in the order of ``doc/interface.rst`` (commit
c0e3091), and ``a_resv_big_released`` and the proof's ``a_resv_leaves_big``
check it. ``reservation_other_queue`` and ``a_pick_big_not_reserved`` check
that a 16 KB or 64 KB job of another queue never takes the reserved lane, a
case that no test reached before (a dispatcher that ignored the reservation
for such jobs passed ``sched_unit``).

The other changes strengthen checks and add no RTL function:

- ``a_offset_fits`` of the hash table rebuilds each hit's position from the
  group base in 17 bits, where it repeated the 16-bit compare, and the match
  finder test ``test_64k_largest_offset`` makes the largest offset a valid
  64 KB page can hold (65,524).
- The copy engine testbench drew a zero offset on seed 13, which the parser
  never sends, and now tests line pairs that end within 12 bytes of 16 KB,
  where only the assertions can tell copy B from copy A.
- ``page64_wdog`` compares both later decompressions with the start of the
  verify pass, ``page64_ecc`` lets the seed place its faults in either bank
  above 16 KB and checks ``ERR_STATUS`` and ``o_irq_err``, and
  ``page64_far`` compares the time of its copy A streams with that of the
  stream whose far reads lie below 16 KB.
- ``doc/interface.rst`` now says that ``WDOG_LIMIT`` runs until the job's
  last write is answered, as the job table has always counted it.

The directed rows ran on the RTL of commit c905e1a, before these changes,
one seed at a time with ``make seeds``. Each passed on every seed.

==================  ===========  ======  =================================
Test                Seeds        Failed  Time per seed (s)
==================  ===========  ======  =================================
``page64_faults``   201 to 205   none    34 to 100
``page64_reset``    201 to 205   none    18 to 83
``page64_ecc``      201 to 205   none    28 to 86
``page64_far``      301 to 305   none    27 to 59
``page64_mix``      301 to 305   none    39 to 99
``page64_lengths``  301 to 305   none    43 to 79
``page64_edges``    301 to 305   none    38 to 74
``page64_desc``     301 to 305   none    20 to 46
``page64_reserve``  201 to 205   none    17 to 22
``page64_wdog``     201 to 205   none    10
==================  ===========  ======  =================================

The changed rows then passed on their CI seeds and on seeds 201 and 202, and
each new check was seen to fail once against a wrong expected value in a
copy of the testbench that was not kept.

The random test ran outside CI on seeds 101 to 160 with 64 KB jobs on 40
pages, 201 to 220 on 120 pages, 101 to 110 without them and 101 to 115 of
``pasid_random``, all on the RTL of commit c905e1a. Seeds 125 and 129 with
64 KB jobs failed, and so did 8 of 10 seeds on 20 pages without them, each
on the test's final interrupt check (``irq1 q 13 (count 2, time 0) never
raised in 2 records`` on seed 125). The testbench memory takes a record's
data with its write response, and the host takes the record by its phase bit
at once, while the engine publishes it (``CQ_TAIL``) and raises the
interrupt a few cycles later. The check ran in those cycles, and the
interrupt came one or two cycles after it. The interrupt sink's own check of each raise
found no late or missing one. The test now waits until ``CQ_TAIL`` of every
queue has reached the host's head and the longest ``IRQ_TIME`` has passed,
and seeds 125 and 129 are rows of ``dv/tests/top_tests.txt``. Both pass,
with the other random rows. The race is likelier with few records a queue,
so the rows of 120 pages had not met it.

``irq``, ``irq_pending``, ``cpl_rate`` and ``cpl_err`` were then examined for
the same race. In the testbench the memory takes a record's data with its
write response, and the interrupt followed 3 cycles later on every seed
measured, so the window is those cycles. ``irq`` and ``irq_pending`` check at
least 40 cycles after the host has taken the last record, and ``cpl_rate``
uses no interrupt and counts records at their responses, so none of the three
can meet it. ``cpl_err`` ended 9 to 12 cycles after its last record's
response, before the interrupt sink may report a missing raise (more than 12
cycles after the predicted one). With the sink blind to that last raise in a
copy of the testbench that was not kept, the test still passed. It now waits
for ``CQ_TAIL`` and 16 cycles more, as the random test does, and the same copy
then failed. ``top_cpl_err`` passes on its CI seed and on seeds 101 to 110.

Every test that ended within 12 cycles of a predicted raise could pass with
that raise missing, because the sink reports a raise only once it is late
and nothing checked the predictions left at the end. The testbench now runs
16 cycles past the end of every test before its final checks, and all
top-level rows passed with it.

Mutants of the whole-sequence parser
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The parser of commit e2ae441 decodes a whole sequence of 15 to 31 literals in
its token step, lets up to four short matches ride in one step and keeps the
room and input-left clip flags in registers. Rows M67 to M78 were moved to
their new lines and are still killed by ``dlane_unit``. The twelve rows M79
to M90 were drawn with ``python3 dv/mutants.py draw --since main --count 12
--seed ride --test dlane=dlane_unit``, with main at commit 77c1795, so that
only lines of ``tmc_dparse`` changed since release 1.3.1 were candidates.
The test of each new row was then set to ``dlane_parse_unit``, the cheapest
testbench that reaches these steps. Before the draw, the script skipped
every line that starts with ``end``, so the conditions of ``else if`` chains
were never drawn, and it found two control lines among the changed ones
where it needed six. It now takes those lines and reports a draw that
cannot fill its control or data half.

===  ====  =======  =============  ===========================================  ==================
Row  Line  Kind     Operator       Change                                       Verdict
===  ====  =======  =============  ===========================================  ==================
M79  657   data     true_to_false  no end-of-block error in a whole step        killed (new cases)
M80  1139  data     false_to_true  ``rem_above_r`` reset to 1                   proved equivalent
M81  481   data     lt_to_le       ``head_short`` for an extension byte of 17   proved equivalent
M82  420   data     eq_to_ne       second sequence's zero-offset test inverted  killed
M83  660   data     true_to_false  no output overrun error in a whole step      killed (new cases)
M84  505   data     and_to_or      whole step on fill or input left, not both   killed
M85  647   control  eq_to_ne       whole step's zero-offset test inverted       killed
M86  656   control  gt_to_ge       whole step's end-of-block edge a byte early  killed (new cases)
M87  557   control  eq_to_ne       whole step's match kept on the wrong byte    killed
M88  943   control  gt_to_ge       second literal segment at 16 literals        killed
M89  650   control  eq_to_ne       whole step's match extension test inverted   killed
M90  645   control  drop_not       whole step test inverted                     killed
===  ====  =======  =============  ===========================================  ==================

The 24 parser rows M67 to M90 were run in the simulator by ``dv/mutants.py
run`` with two jobs, from a copy of the table that held only them, and the
committed table was not narrowed. M67 to M78 were killed by ``dlane_unit``,
five first on an assertion of the parser or the copy engine and seven on a
status that differs from the model's. M82, M84, M85 and M87 to M90 were
killed by ``dlane_parse_unit``, M84 on ``a_head_whole`` and the others on an
error, a cause or a byte that differs from the model's. M79, M83 and M86
survived, because no case put the match of a whole step near the page end.

``head_page_end`` in the parser testbench now puts such a match 11 and 12
bytes before the page end and ends it 4 and 5 bytes before, short and long,
after 15, 16, 24 and 31 literals, at every source alignment (768 streams).
The last literals fill the page, so a parser that skips a check ends the job
without error. Each stream first requires the model's cause that it was
built for. The original passes with 5,871 checks in the simulator and in
Verilator (``make coverage ONLY=dlane_parse_unit``), and M79, M83 and M86
fail with 248, 496 and 372 errors. M80 and M81 cannot be told from the
original at the ports, and ``make formal-m80`` and ``make formal-m81`` prove
them equivalent by eqy (``doc/formal.rst``). A second run of the 24 rows on
the final tree reported ``24 passed, 0 failed`` in 80 s.

The table holds 89 rows (M01 to M90 without M46). 83 are killed by their
tests, M05 and M10 are waived, and M01, M62, M80 and M81 are proved
equivalent, so all 89 are killed, waived or proved. Only the 24 parser rows
were run on this RTL. The other 65 last ran in the whole-table run on the
RTL of commit eaf62fe (``77 passed, 0 failed``). Of the RTL and the rows'
testbenches, only ``tmc_dparse`` and the decompression lane testbenches have
changed since, and the 13 other rows whose test is ``dlane_unit`` were not
run again.

Mutants of segments with literals and four far reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The lane of commit f14c9be sends a sequence of up to 16 literals and its match
as one segment, lets the third and fourth sequences of a parser step ride with
up to three literals, and gives the copy engine four far read ports in a 4 KB
job, two of them on the replica rows 1 and 2 of copy A. Of the rows on the
changed files, ``python3 dv/mutants.py follow`` moved 29 and found three whose
text is gone. It moved four of them wrongly, and they were set by hand. The
rows M69, M70, M79 and M83 all change a line ``err = 1'b1;``, and ``follow``
took the nearest line of that text for each, which is the first error of the
token step for all four, because the parser block that holds them moved down
by 91 lines. They were placed on the same errors as before (offset before the
page start and output overrun of a long match, end of block and output overrun
of a whole step), which the unchanged text of that block around them shows.
The run applies a row at the nearest line of its text as well, so such a row
would be run on the wrong line too.

The three rows whose text is gone were drawn again on the line that took over
their role, with the first operator that the draw script finds there, and
keep their ids.

===  =====================  ===================================================
Row  Line                   Change
===  =====================  ===================================================
M47  ``tmc_dcopy`` 259      second far read test on ``far_here`` in place of
                            the segment's far flag (same operator)
M54  ``tmc_dcopy`` 269      the flag of a 16 KB or dictionary read ahead,
                            ``and_to_or``, which replaces the old first-read
                            test
M78  ``tmc_dparse`` 1027    a span's push count with its zero-literal test
                            inverted, ``ne_to_eq``, which replaces the removed
                            branch for a span without literals
===  =====================  ===================================================

The twelve rows M91 to M102 were drawn with ``python3 dv/mutants.py draw
--since b3f45e2 --count 12 --seed segments --test dlane=dlane_unit``, so that
only lines changed by this work were candidates. Each new row was then run
against ``dlane_unit``, its own unit testbench and ``dlane_short_fuzz``, and
its test was set to the cheapest one that kills it.

====  ==============  ====  ===============  ==========================================  ====================
Row   File            Line  Operator         Change                                      Test
====  ==============  ====  ===============  ==========================================  ====================
M91   ``tmc_dparse``  438   and_to_or        third sequence rides without the first two  ``dlane_parse_unit``
M92   ``tmc_dcopy``   577   ne_to_eq         uncorrectable error on every clean read     ``dlane_copy_unit``
M93   ``tmc_dcopy``   461   lt_to_le         literal and match boundary a byte late      ``dlane_copy_unit``
M94   ``tmc_dcopy``   517   bitor_to_bitand  even line of a far read from the wrong      ``dlane_copy_unit``
                                             line pair
M95   ``tmc_dcopy``   261   eq_to_ne         far reads of a 16 KB or 64 KB job full at   ``dlane_unit``
                                             any count but two
M96   ``tmc_dcopy``   342   eq_to_ne         head's done count added to every cut slot   ``dlane_copy_unit``
                                             but the first
M97   ``tmc_dcopy``   313   and_to_or        dictionary match counted as taken when it   ``dlane_copy_unit``
                                             waits
M98   ``tmc_dcopy``   511   false_to_true    every far read port enabled                 ``dlane_copy_unit``
M99   ``tmc_dobuf``   88    eq_to_ne         replica read blocked by writes to other     ``dlane_copy_unit``
                                             lines, not its own
M100  ``tmc_dparse``  392   lt_to_le         rider data read one byte past the window    ``dlane_unit``
M101  ``tmc_dobuf``   93    eq_to_ne         copy A read enables every row but the       ``dlane_copy_unit``
                                             addressed one
M102  ``tmc_dobuf``   69    eq_to_ne         even and odd banks of copy A read each      ``dlane_copy_unit``
                                             other's address
====  ==============  ====  ===============  ==========================================  ====================

The draw gave rows on the rider judgement, the literal and match boundary,
the far port choice, the 4 KB-only gate of the far read count and the replica
reads. It drew none on the short offsets behind literals or on the replica
writes, and no row was added by hand for them.

M91 to M96, M99, M101 and M102 fail on bytes, causes or the cycle watchdog of
their testbench. M97 and M98 pass the checks of every testbench and are killed
only by assertions of the RTL: M97 by ``a_small_page_copies``, since the later
matches of the cycle take the next ports, and M98 by ``a_replica_read`` of the
history. M100 is killed only by ``dlane_unit``, on ``a_head_matches`` of the
segment queue. A rider 33 bytes into the window has no literals, and the
mutant reads byte 36 of the 36-byte window into its unused third data byte,
which is X in the simulator and reaches the queue. ``dlane_parse_unit`` and
``dlane_short_fuzz`` pass it. Outside four-state simulation the read is
undefined, so the row stays killed by its test and was not taken to a proof.

All 49 rows of the decompression lane (every ``dlane`` row of the table) were
run in the simulator by ``dv/mutants.py run`` with two jobs held to three
cores, from a copy of the tree whose table held only them, each new row once
per candidate test. The run took 10.8 minutes and 1,140 CPU-s. Every row was
killed except M10, which is waived, and M62, M80 and M81, which survived and
count as proved (see below). M44, M47 and M54 were killed by assertions of the
copy engine alone (``a_copy_wait_high`` and ``a_small_page_copies``), and
the other moved rows on bytes, causes or the watchdog. The candidate run of
M95 on ``dlane_copy_unit`` filled its log with ``a_issue_progress`` failures
and was stopped by hand, and counts for nothing. M100 survived
``dlane_parse_unit`` and ``dlane_short_fuzz``, as said above.

The survivors M62, M80 and M81 count as proved. Their proofs were run again
on the RTL of commit f0934bb. ``make formal-m81`` proved M81 equivalent in
18.6 minutes on one job. M80 first failed on 16 partitions of the new rider
pair judgement ``take_d_at``, which reads the input-left clip like
``take_c_at`` while the parser is idle after reset. With ``take_d_at`` among
the nets that ``formal/dparse_equiv.sh`` leaves unmatched, ``make
formal-m80`` proved it equivalent in 15 minutes with two jobs on one core.
``make formal-m62`` proved M62 equivalent on the new copy engine in 10
minutes with two jobs (3,232 partitions).
