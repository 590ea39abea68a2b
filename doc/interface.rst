Interface specification
=======================

Tellurite-MCE is one clock domain with one synchronous, active-low reset. It
has an APB4 subordinate port for control, an AXI4 manager port for all memory
traffic, and level interrupts. Software drives it through 16 queue pairs in
host memory. This document specifies everything visible at those ports.

Ports
-----

===================  =====  =====  ==================================================
Port                 Dir    Width  Description
===================  =====  =====  ==================================================
``i_clk``            in     1      clock, 425 MHz
``i_rst_n``          in     1      synchronous reset, active low
``i_psel``           in     1      APB select
``i_penable``        in     1      APB enable
``i_pwrite``         in     1      APB write
``i_paddr``          in     12     APB byte address
``i_pwdata``         in     32     APB write data
``i_pstrb``          in     4      APB write strobes
``i_pprot``          in     3      APB protection, ignored
``o_prdata``         out    32     APB read data
``o_pready``         out    1      APB ready
``o_pslverr``        out    1      APB error
``o_axi_ar*``        out           AR channel: ``arvalid``, ``arid[3:0]``,
                                   ``araddr[47:0]``, ``arlen[7:0]``, ``arsize[2:0]``,
                                   ``arburst[1:0]``, ``arlock``, ``arcache[3:0]``,
                                   ``arprot[2:0]``, ``arqos[3:0]``,
                                   ``armmussidv``, ``armmussid[19:0]``;
                                   ``i_axi_arready``
``i_axi_r*``         in            R channel: ``rvalid``, ``rid[3:0]``,
                                   ``rdata[255:0]``, ``rresp[1:0]``, ``rlast``;
                                   ``o_axi_rready``
``o_axi_aw*``        out           AW channel, same fields as AR (``awmmussidv``,
                                   ``awmmussid[19:0]`` for the last two);
                                   ``i_axi_awready``
``o_axi_w*``         out           W channel: ``wvalid``, ``wdata[255:0]``,
                                   ``wstrb[31:0]``, ``wlast``; ``i_axi_wready``
``i_axi_b*``         in            B channel: ``bvalid``, ``bid[3:0]``,
                                   ``bresp[1:0]``; ``o_axi_bready``
``o_irq``            out    16     completion interrupt, one per queue, level
``o_irq_err``        out    1      error interrupt, level
===================  =====  =====  ==================================================

Reset
-----

``o_pready`` is low while ``i_rst_n`` is low. The AXI valid and ready
outputs are low from the first clock edge at which ``i_rst_n`` is low, so no
port accepts or offers a transfer while the logic behind it is in reset.
Reset returns every register to the value given below, empties every queue,
lane and buffer, and forgets every job and every outstanding AXI
transaction. An APB access that starts in the first cycle after reset ends
completes normally. Host memory is never touched by reset.

A response to a transaction that reset has forgotten would be taken for the
response to a new request with the same ID. The AXI interconnect must
therefore be reset with the engine, or, where a part of it is not (a shared
IOMMU, for example), software must disable every queue and read
``STATUS.AXI_IDLE`` as 1 before it resets the engine. ``AXI_IDLE`` reads 1
from reset, because the engine has then forgotten its transactions, not
because the interconnect has finished them.

APB access rules
----------------

Every access completes in its access phase with no wait states. Addresses are
byte addresses of 32-bit registers. ``PSLVERR`` is asserted, and a write has
no effect, for:

* an address with ``PADDR[1:0]`` not zero, or an unmapped address;
* a write to a read-only register;
* a write of a value that the register's description refuses.

An unmapped or misaligned read returns 0. Byte lanes whose ``PSTRB`` bit is 0
keep their old value; the checks that can refuse a write are applied to the
merged value. ``PPROT`` is ignored.

A register write and a hardware update of the same register in the same cycle
are both applied where they touch different bits. Where they touch the same
bit, the outcome is given with the register.

Global registers
----------------

==========  ==================  ======  ==========  ============================================
Offset      Name                Access  Reset       Fields
==========  ==================  ======  ==========  ============================================
``0x000``   ``ID``              RO      0x544D4345  identification
``0x004``   ``VERSION``         RO      0x00010300  version
``0x008``   ``CAPABILITY``      RO      0x07204410  ``[7:0]`` queues, ``[11:8]`` compression
                                                    lanes, ``[15:12]`` decompression lanes,
                                                    ``[23:16]`` job slots, ``[24]`` PASID
                                                    registers present, ``[25]`` 64 KB page
                                                    mode, ``[26]`` preset dictionaries
``0x00C``   ``CTRL``            RW      0           ``[0]`` ENABLE: descriptor reads and
                                                    dispatch are allowed
``0x010``   ``STATUS``          RO      0x3         ``[0]`` IDLE: no job held, no read or write
                                                    outstanding; ``[1]`` AXI_IDLE: no AXI
                                                    request waiting to be issued and no
                                                    transaction outstanding
``0x014``   ``WDOG_LIMIT``      RW      0           job watchdog limit in cycles, 0 disables
``0x018``   ``LANE_CTRL``       RW      0           ``[7:0]`` out-of-service request, bits 0 to 3
                                                    compression lanes, 4 to 7 decompression
                                                    lanes
``0x01C``   ``LANE_STATUS``     RO      0           ``[7:0]`` lane holds a job,
                                                    ``[15:8]`` lane out of service and empty
``0x020``   ``IRQ_STATUS``      RO      0           ``[15:0]`` ``o_irq``, ``[16]`` ``o_irq_err``
``0x024``   ``ERR_STATUS``      RW1C    0           ``[0]`` error pending, drives ``o_irq_err``
``0x030``   ``CNT_ECC_CORR``    RW      0           corrected SECDED errors, saturating; any
                                                    write clears
``0x034``   ``CNT_PARITY``      RW      0           hash table parity errors, saturating; any
                                                    write clears
``0x040``   ``LOG_STATUS``      RO,     0           ``[4:0]`` entries held (0 to 16),
                                RW1C                ``[8]`` overflow, write 1 to clear
``0x044``   ``LOG_DATA``        RO      0           oldest entry, 0 when empty (see below)
``0x048``   ``LOG_POP``         WO      --          any write removes the oldest entry
==========  ==================  ======  ==========  ============================================

A corrected error is counted, and logged as event 1, at every read that
corrects it. Buffers are not scrubbed, so a word with a single-bit error that
is read again (a history line read by several copies, or a page buffer line
read by the match finder and again for literals) counts at each read. A
compression lane counts every corrected word of a read. A decompression lane
counts one for each copy cycle that corrects one or more of the words it
uses. ``CNT_ECC_CORR`` therefore counts corrections, not distinct faulty
words.

Writes to ``ERR_STATUS``, the counters, ``LOG_STATUS`` and ``LOG_POP`` take
effect in the cycle after the access phase. A counter that counts in that
cycle is cleared, and the event is lost. ``LOG_POP`` on an empty log has no effect and no error. An event that
finds the log full is dropped and sets the overflow bit.

Error log entry (``LOG_DATA``):

===========  ==========================================================
Bits         Field
===========  ==========================================================
``[3:0]``    event: 1 corrected SECDED error, 2 hash table parity error,
             3 job ended with an error, 4 descriptor read error,
             5 completion write error
``[7:4]``    lane (0 to 3 compression, 4 to 7 decompression), 15 if none
``[11:8]``   queue, 0 if none
``[16:12]``  job slot
``[23:17]``  reserved, 0
``[31:24]``  detail: for event 3, ``{status, detail}`` of the completion;
             for events 4 and 5, the AXI response; otherwise 0
===========  ==========================================================

Event 3 is logged for every job that ends with a status of 3 or above
(``DESC_ERR`` to ``VERIFY_ERR``). The entry of a verified compression job
names its compression lane, also when the verify pass failed.

``ERR_STATUS[0]`` is set by every logged event except 1 and 2, and by a
dropped event of any other kind. Software clears it by writing 1. A set and a
clear in the same cycle leave it set.

Events detected in the same cycle are logged in this order: completion write
error, descriptor read error, job errors by job slot, parity errors by lane,
corrected errors by lane.

Queue registers
---------------

Queue ``q`` (0 to 15) has 16 registers at ``0x100 + 0x40 * q``.

=========  ==================  ======  =======  ============================================
Offset     Name                Access  Reset    Fields
=========  ==================  ======  =======  ============================================
``0x00``   ``SQ_BASE_LO``      RW      0        ``[31:12]`` SQ base address bits 31:12;
                                                ``[11:0]`` read 0
``0x04``   ``SQ_BASE_HI``      RW      0        ``[15:0]`` SQ base address bits 47:32
``0x08``   ``CQ_BASE_LO``      RW      0        as ``SQ_BASE_LO`` for the CQ
``0x0C``   ``CQ_BASE_HI``      RW      0        as ``SQ_BASE_HI`` for the CQ
``0x10``   ``RING_SIZE``       RW      0x101    ``[3:0]`` log2 of SQ entries,
                                                ``[11:8]`` log2 of CQ entries; 1 to 12
``0x14``   ``CTRL``            RW      0        ``[0]`` ENABLE, ``[1]`` DRAIN (write 1),
                                                ``[2]`` ABORT (write 1)
``0x18``   ``STATUS``          RO      0        see below
``0x1C``   ``WEIGHT``          RW      1        ``[7:0]`` round-robin weight, 0 acts as 1
``0x20``   ``SQ_TAIL``         RW      0        ``[11:0]`` SQ tail doorbell
``0x24``   ``SQ_HEAD``         RO      0        ``[11:0]`` SQ head
``0x28``   ``CQ_HEAD``         RW      0        ``[11:0]`` CQ head doorbell
``0x2C``   ``CQ_TAIL``         RO      0x10000  ``[11:0]`` CQ tail, ``[16]`` phase of the
                                                next record
``0x30``   ``IRQ_COUNT``       RW      0        ``[7:0]`` completions per interrupt,
                                                0 disables
``0x34``   ``IRQ_TIME``        RW      0        ``[23:0]`` cycles, 0 disables
``0x38``   ``IRQ_STATUS``      RW1C    0        ``[0]`` interrupt pending, drives ``o_irq[q]``
``0x3C``   ``PASID``           RW      0        ``[19:0]`` PASID, ``[30]`` PRIV,
                                                ``[31]`` ENABLE; other bits read 0
=========  ==================  ======  =======  ============================================

``STATUS`` bits: ``[0]`` ENABLED, ``[1]`` DRAINING, ``[2]`` ABORTING,
``[3]`` HALTING, ``[4]`` DRAINED, ``[5]`` ABORT_DONE, ``[6]`` HALTED,
``[7]`` BUSY (a descriptor read in flight, a prefetched descriptor or a job
held, which includes a job whose record waits for its write response), ``[9:8]`` halt cause (1 descriptor read error, 2 completion write
error).

Configuration writes. ``SQ_BASE_*``, ``CQ_BASE_*``, ``RING_SIZE``,
``PASID`` and the queue's dictionary registers (below) can be written only
while the queue is disabled and not busy; otherwise the write is refused. A
``RING_SIZE`` field outside 1 to 12 is refused.

Dictionary registers of queue ``q`` are at ``0x500 + 0x10 * q``. Offset
``0x0C`` of each group is unmapped.

=========  ==================  ======  =======  ============================================
Offset     Name                Access  Reset    Fields
=========  ==================  ======  =======  ============================================
``0x00``   ``DICT_BASE_LO``    RW      0        ``[31:6]`` dictionary base bits 31:6;
                                                ``[5:0]`` read 0
``0x04``   ``DICT_BASE_HI``    RW      0        ``[15:0]`` dictionary base bits 47:32
``0x08``   ``DICT_SIZE``       RW      0        ``[8:0]`` size in 64-byte units, 0 to 256;
                                                0 means the queue has no dictionary
=========  ==================  ======  =======  ============================================

Besides the rule for configuration writes, a ``DICT_SIZE`` above 256 is
refused, and so is any write to the three registers after which the
dictionary would end above ``2^48`` (base plus 64 times the size). Every
write that is taken drops the queue's dictionary from the lanes (see
Dictionaries).

Enable. Writing ``CTRL.ENABLE = 1`` to a queue that is disabled and not busy
sets ``SQ_HEAD``, ``SQ_TAIL``, ``CQ_HEAD`` and ``CQ_TAIL`` to 0, the phase to 1,
and clears DRAINED, ABORT_DONE, HALTED and the halt cause. Writing 1 to an
enabled queue has no effect. Writing 1 to a disabled queue that is still busy
is refused. Writing 0 to an enabled queue starts a drain.

Drain. Writing ``CTRL.DRAIN = 1`` to an enabled queue stops new descriptor
reads. Descriptors already in flight are accepted as they return and their
jobs run normally. When no read is in flight and no job or prefetched
descriptor is left, the queue is disabled and DRAINED is set.

Abort. Writing ``CTRL.ABORT = 1`` to an enabled or draining queue stops new
descriptor reads, and descriptors that return afterwards are discarded without
being accepted. Accepted descriptors still waiting in prefetch slots complete
with ``ABORTED``. Jobs on lanes are stopped and complete with ``ABORTED``
once their own AXI transactions have retired. Jobs that have left their lane
(waiting for write responses or the completion write) complete with their own
status, except that a verify in progress ends as ``ABORTED``. When no read is
in flight and no job is left, the queue is disabled, ABORT_DONE is set, and
``SQ_HEAD`` points at the first descriptor not accepted. DRAIN or ABORT
written to a disabled queue has no effect. ABORT during a drain turns it into
an abort; DRAIN during an abort has no effect.

Halt. A descriptor read with an error response halts the queue. That
descriptor and every later descriptor of the queue still in flight are
discarded without being accepted and get no completion; ``SQ_HEAD`` stays at
the first of them. The queue stops new reads, its accepted jobs run normally,
and when nothing is left it is disabled with HALTED set and cause 1. A
completion record write with an error response halts the queue with cause 2
in the same way (see Record write errors).

Doorbells. ``SQ_TAIL`` accepts any value below the SQ size while the queue is
enabled, and the entries from ``SQ_HEAD`` up to the tail are posted. A write
while the queue is disabled, or of a value not below the size, is refused.
``CQ_HEAD`` accepts a value that moves the head forward by at most the number
of published records (``CQ_TAIL - CQ_HEAD`` modulo the size). Any other value
is refused and leaves the head unchanged. A record can be in memory, with its
phase bit, before its write response returns and ``CQ_TAIL`` passes it, so
software that takes records by their phase bits can hold a record that is not
yet published. Software must not move ``CQ_HEAD`` beyond ``CQ_TAIL``. It
reads ``CQ_TAIL``, moves the head at most that far, and frees the remaining
slots with a later write once ``CQ_TAIL`` has passed them (at the next
interrupt, for example). The limit is kept because an unpublished record still
holds its credit and can still be lost after a record write error. A doorbell
written in the same cycle as the fetcher reads the queue's state takes effect
from the next cycle. A ``CQ_HEAD`` write in the same cycle as a credit
reservation is applied after it, so the reservation sees the
smaller number of free credits.

Interrupt coalescing. Each published record (``CQ_TAIL`` advance) adds one to
the queue's count; the first one after an interrupt also starts its timer.
The interrupt is raised when the count reaches ``IRQ_COUNT`` (if not 0) or
the timer reaches ``IRQ_TIME`` cycles (if not 0); count and timer then
restart from 0. ``IRQ_STATUS[0]`` and ``o_irq[q]`` stay set until software
writes 1; a raise and a clear in the same cycle leave it set. A record
published in the cycle in which the timer reaches ``IRQ_TIME`` belongs to the
next interval, so the count restarts at 1 and the timer starts again, unless
that record also brings the count to ``IRQ_COUNT``. It then closes the
current interval, and count and timer restart from 0.

Descriptor
----------

Descriptors are 32 bytes, little endian, at ``SQ base + 32 * index``.

=============  ==================  =================================================
Bits           Field               Meaning
=============  ==================  =================================================
``[3:0]``      opcode              1 compress, 2 decompress
``[7:4]``      reserved            must be 0
``[8]``        word mode           compress in word mode
``[9]``        page 16K            page is 16 KB
``[10]``       verify              compress, then decompress the output and check it
``[11]``       stream CRC valid    decompress: check ``stream_crc``
``[12]``       page 64K            page is 64 KB
``[13]``       dictionary          the queue's dictionary lies before the page
``[15:14]``    reserved            must be 0
``[31:16]``    tag                 returned in the completion
``[47:32]``    length              bits 15:0 of the length. Compress: output limit
                                   in bytes; decompress: compressed length in bytes
``[48]``       length bit 16       with page 64K; otherwise reserved, must be 0
``[63:49]``    reserved            must be 0
``[111:64]``   source address      compress: page; decompress: compressed data
``[127:112]``  reserved            must be 0
``[175:128]``  destination         compress: compressed output; decompress: page
``[191:176]``  reserved            must be 0
``[223:192]``  page CRC            decompress: CRC-32 of the original page
``[255:224]``  stream CRC          decompress: CRC-32 of the compressed bytes
=============  ==================  =================================================

A descriptor fails its checks, and completes with ``DESC_ERR`` without any
memory access, for the first of these that applies (detail code in
parentheses):

1. opcode not 1 or 2 (1);
2. a reserved bit set, which includes bit 48 without page 64K (2);
3. page 16K and page 64K both set, dictionary and page 64K both set,
   compress with stream CRC valid, or decompress with word mode or verify
   (3);
4. the page address (compress source, decompress destination) not aligned to
   the page size (4);
5. length 0, or above the page size's bound of 4,128 (4 KB), 16,464 (16 KB)
   or 65,809 (64 KB) bytes (5);
6. a buffer that ends above ``2^48`` (6). The source covers the page
   (compress) or ``length`` bytes (decompress); the destination covers
   ``length`` bytes (compress) or the page (decompress);
7. dictionary set on a queue whose ``DICT_SIZE`` is 0 (7).

The page is 4 KB when neither page 16K nor page 64K is set. The length has 17
bits with page 64K and 16 bits otherwise. The bound of an ``N``-byte page is
``N + N / 255 + 16`` bytes, rounded down, as for the lz4 library's worst case.

For compression the CRC fields are ignored. Compressed data can start at any
byte address.

Page sizes
----------

A job's page is 4 KB, 16 KB or 64 KB, and every lane of both kinds takes
every size. A compression lane holds two 4 KB jobs, or one 16 KB or 64 KB
job, which starts only once the lane is empty. A decompression lane holds one
job of any size. A 4 KB or 16 KB job gives the same output bytes, status,
size and CRCs whatever other sizes run beside it.

When the job at the head of the dispatch order is a 16 KB or 64 KB
compression and no compression lane is empty, one lane is reserved for it
and takes no new job until it empties. One reservation is held at a time.
The lane is chosen in this order, the lowest lane number first within a
rule: a lane that holds one 4 KB job, then a lane that holds two 4 KB jobs,
and a lane that holds a 16 KB or 64 KB job only when every lane in service
holds one. A lane reserved by the last rule is given up as soon as a lane in
service holds a 4 KB job, and a lane is then reserved again in this order.

A decompression job leaves its lane within ``L + N + 96`` cycles not spent
waiting on memory, where ``L`` is the stated length and ``N`` the page size,
so within 131,441 such cycles for a 64 KB page. A compression job of a 64 KB
page takes about 16,400 cycles in byte mode and 4,100 in word mode when it
does not wait on memory. ``WDOG_LIMIT`` counts from the hand-off to the
first lane until the job's last write is answered, which includes a verify
job's wait for a decompression lane and its verify pass. Where 64 KB jobs are present, it
must cover a 64 KB compression, a 64 KB decompression ahead of its verify
pass and the verify pass itself, with the memory waits of all three. A limit
of 524,288 cycles plus that memory wait does so.

Dictionaries
------------

A queue's dictionary is the ``D = 64 * DICT_SIZE`` bytes at ``DICT_BASE``.
For a job with the dictionary flag, dictionary byte ``i`` is page position
``i - D``, the history that lies before the page, as the lz4 library takes a
dictionary (``LZ4_decompress_safe_usingDict``, or ``LZ4_loadDict`` before a
compression). The stream is plain LZ4 that decodes only with that
dictionary. A job without the flag sees no dictionary, whatever its lane
holds, and gives the outputs, status and timing it gives without
dictionaries.

Software may change a queue's dictionary bytes in memory only while the
queue is disabled and not busy, the condition of its dictionary registers.
The engine reads the dictionary with the queue's PASID, over the read ID of
the lane that loads it.

Decompression. An offset that reaches the dictionary is honoured, including
a copy that starts in the dictionary and runs on into the page and an
overlapping copy at offsets 1 to 15. An offset greater than the bytes
produced so far plus ``D`` is the decode error "offset before page start"
(cause 2). Without the flag that error is reported, as before, for an offset
greater than the bytes produced so far. Every other rule is unchanged.

Compression. The output is a fixed function of the page, the mode and the
dictionary. The algorithm of ``architecture.rst`` is extended as follows.

* A dictionary table of 4,096 entries, with the hash, index and banks of the
  page table, is primed from the dictionary when it is loaded. Every
  dictionary position ``i`` that is a multiple of 4, from 0 to ``D - 4``, is
  taken in ascending order, in groups of four at ``16k`` to ``16k + 12``.
  Within a group the positions claim banks in ascending order, and a
  position whose bank was already claimed is skipped, as in a word-mode
  group. Each claimed position writes its entry (the word at ``i`` and the
  position), so of two positions with one index the later one stays. An
  entry not written by the priming of the current dictionary is never used.
* Every lookup of a dictionary job reads both tables at the position's
  index. The page entry hits by the rule of a job without a dictionary. When
  it does not, the dictionary entry hits when it is valid, has good parity
  and holds the same word. The candidate is then dictionary position ``i``
  and the offset is ``p + D - i`` for page position ``p``. Inserts go to the
  page table only.
* A match is extended backwards, by whole granules, at most 16 bytes, never
  before the anchor, never before page position 0 for a page candidate and
  never before dictionary position 0 for a dictionary candidate. It is
  extended forwards at most to the dictionary's last byte for a dictionary
  candidate, and by the end rules of the page for every candidate. Word mode
  counts whole words, and a dictionary candidate is always a whole number of
  words from the dictionary's end.
* The selection, the bank claims of the scan, the last hit position
  ``N - 12`` and the end rules of the page are unchanged.

A parity error in a valid dictionary entry makes that entry a miss and is
counted and logged as a page table parity error is (event 2).

Offsets of a dictionary job stay below 32,768. The dictionary flag is a
descriptor error with page 64K (detail 3), so a dictionary job is 4 KB or
16 KB.

Lanes and loads. Each lane keeps the dictionary of at most one queue between
jobs. A job whose lane does not hold its queue's dictionary loads it first:
the lane reads the ``D`` bytes in bursts of at most 256 bytes ahead of the
job's own reads, and a compression lane then primes its dictionary table at
16 bytes a cycle (``D / 16`` cycles, once the finder has finished the page
ahead of it). A compression lane loads only when no job on it uses a
dictionary, and the load may overlap a job without one. A job loads whatever
its page turns out to be, unless the page has already been found to be a
pattern or over its limit when the load would start. Such a job loads
nothing, the lane then holds no dictionary, and the next job of that queue
on the lane loads it. Jobs are placed as
follows, the lowest lane number first within each rule.

=============================  ==================================================
Job                            Lane
=============================  ==================================================
compression with the flag      a lane with a free page slot that holds the
                               queue's dictionary; else a lane with a free page
                               slot and no dictionary job, one that holds no
                               dictionary first
decompression or verify pass   an idle lane that holds the queue's dictionary;
with the flag                  else an idle lane that holds no dictionary; else
                               the lowest idle lane
without the flag               as without dictionaries
=============================  ==================================================

A lane that is loading a queue's dictionary holds it for these rules. A
compression head with the flag that finds no such lane waits. If a lane
in service holds or is loading its queue's dictionary, the head takes the
single reservation (see Page sizes) on that lane, which then takes no new
job until a slot is free and the head has started on it without a load.
Otherwise the head takes the reservation in the order of a 16 KB head, and
the lane loads the dictionary once it holds no dictionary job. A 16 KB
compression with the flag needs an empty lane as any 16 KB job does.

A lane drops the dictionary it holds, and loads again for the next job of
that queue, when:

* the queue becomes disabled and not busy, or one of its dictionary
  registers is written;
* the lane takes a 64 KB job;
* a load ends in a read error, an abort, a time-out or a reset;
* a double-bit error is found in dictionary data.

Jobs already on a compression lane whose dictionary was dropped share one
reload, which starts once no job on the lane reads the dictionary. A job
whose page is already found to be a pattern takes no part in it.

=================================  ==================================================
Event during a load                Outcome
=================================  ==================================================
read error response (including a   the job ends ``RD_ERR`` with the address of that
PASID fault)                       dictionary burst, as for its page reads
double-bit error in dictionary     the job ends ``ECC_ERR``
data, during priming or later
abort of the job's queue           the job ends ``ABORTED``
watchdog expiry                    the job ends ``TIMEOUT``
reset                              the job is forgotten, as every job is
=================================  ==================================================

In every case the lane drops the dictionary, and the job's page reads that
were issued are retired as for any stopped job.

Cycle bound and watchdog. A decompression job with the flag leaves its
lane within ``L + N + D / 32 + 160`` cycles not spent waiting on memory.
``WDOG_LIMIT`` counts a job's loads as part of the job. Where jobs with the
flag and verify are present, the limit that covers the same jobs without
dictionaries must be raised by 9,376 cycles plus the memory wait of two
loads: a 16 KB load of 512 beats at an eighth of the read port with its
80-cycle latency (4,176 cycles), once on the compression lane with 1,024
priming cycles and once on the decompression lane of the verify pass.

Completion record
-----------------

Records are 16 bytes, little endian, at ``CQ base + 16 * index``.

=============  ============  ======================================================
Bits           Field         Meaning
=============  ============  ======================================================
``[15:0]``     tag           descriptor tag
``[27:16]``    SQ index      ring index of the descriptor
``[31:28]``    status        see below
``[35:32]``    detail        cause, AXI response or check that failed
``[45:36]``    reserved      0
``[47:46]``    size 16:15    output size bits 16:15
``[62:48]``    size 14:0     output size bits 14:0
``[63]``       phase         1 on the first pass through the ring, then alternating
``[95:64]``    page CRC      CRC-32 of the page, or pattern bits 31:0
``[127:96]``   stream CRC    CRC-32 of the compressed bytes, or pattern bits 63:32
=============  ============  ======================================================

Sizes of 4 KB and 16 KB jobs fit 15 bits, so their records have bits 47:46
zero. A size of 32,768 bytes or more occurs only for a 64 KB job.

The phase bit of a record is the phase of the ring pass its slot falls in.
A slot holds a new record when its phase bit equals the phase that software
expects for the current pass, which is 1 on the first pass and toggles at each
wrap.

Records of one queue are written in the order the engine finishes their jobs,
each to the next slot of the ring. A record is published when its write
response returns OKAY: ``CQ_TAIL`` then advances past it and it counts towards
interrupt coalescing. Record writes are bursts on write ID 0, and responses
on one ID return in order, so ``CQ_TAIL`` advances in slot order. One burst
carries one or more records of one queue in consecutive slots, never more
than eight records, never past the end of the ring and never across a
128-byte boundary. Its strobes cover exactly the bytes of its records. A burst never
carries records of two queues.

Up to eight record bursts are outstanding. A record waiting for its write
response holds back neither later records of its own queue nor records of
other queues, so several records of one queue can be in flight. The writer
joins records of one queue into one burst when they are waiting together, so
its rate is not limited to eight records per write round trip.

============================  ====  ======================================  ==========================
Status                        Code  Detail                                  Size and CRC fields
============================  ====  ======================================  ==========================
``SUCCESS`` (compress)        0     0                                       compressed size,
                                                                            page CRC, stream CRC
``SUCCESS`` (decompress)      0     0                                       page size, both CRCs
                                                                            as computed
``PATTERN``                   1     0                                       0, the 64-bit word
``INCOMPRESSIBLE``            2     0                                       0, page CRC, 0
``DESC_ERR``                  3     failed check, 1 to 7                    0, 0, 0
``ABORTED``                   4     0                                       0, 0, 0
``TIMEOUT``                   5     0                                       0, 0, 0
``RD_ERR``                    6     AXI response, 2 or 3                    0, fault address
                                                                            bits 31:0, bits 47:32
``WR_ERR``                    7     AXI response, 2 or 3                    0, fault address
                                                                            bits 31:0, bits 47:32
``ECC_ERR``                   8     0                                       0, 0, 0
``DECODE_ERR``                9     cause, 1 to 6                           0, 0, 0
``STREAM_CRC_ERR``            10    0                                       page size, both CRCs as
                                                                            computed
``CRC_ERR``                   11    0                                       page size, both CRCs as
                                                                            computed
``VERIFY_ERR``                12    status of the verify decompression      as for ``SUCCESS``
                                                                            (compress)
============================  ====  ======================================  ==========================

Decode error causes: 1 zero offset, 2 offset before page start, 3 output
overrun, 4 input overrun, 5 truncated sequence, 6 end of block. The
decompression rules in ``architecture.rst`` fix which cause a stream gives.

A job reports the first error detected for it. Errors detected for one job in
the same cycle are ranked by code, lowest first. Without an error, a
compression job reports ``PATTERN`` before ``INCOMPRESSIBLE`` before
``SUCCESS``. A job's result for an error that stops a lane (``ABORTED``,
``TIMEOUT``, ``RD_ERR``, ``WR_ERR``, ``ECC_ERR``, ``DECODE_ERR``) is reported
only after every AXI transaction the job issued has completed. Output already
written to the destination by a job that fails is undefined, but nothing is
written outside the destination: the ``length`` bytes for compression, the
page for decompression.

A compression job with the verify flag that ends in ``SUCCESS`` is read back
by a decompression lane once all its write responses have returned, and ends
as ``VERIFY_ERR`` if that decompression does not succeed with both CRCs
matching. A read of the verify pass that gets an error response is the
exception: the job then ends ``RD_ERR``, as for its other reads, unless the
verify decompression has already failed in another way, which ends the job
``VERIFY_ERR`` as usual. Verify requests are served before new decompression
jobs.

The fault address of ``RD_ERR`` and ``WR_ERR`` is the address (``AxADDR``,
as issued, so an I/O virtual address where the queue has a PASID) of the
job's first burst that got an error response. It lets software make the page
resident and post the descriptor again. For ``RD_ERR`` it is the first
failing read burst among the source reads and the verify pass's reads, and
for ``WR_ERR`` the first failing write burst, so where reads and writes of
one job both fail, the address belongs to the status reported. Bursts of one
kind are counted in the order they were issued. Record bits 127:112 are 0.

Order of completions
--------------------

Jobs complete in any order, across queues and within one queue. Within one
queue, descriptors are accepted and dispatched in ring order. When two jobs
finish in the same cycle, the order of their records is free.

Every accepted descriptor yields exactly one record, written once to the next
slot of its queue. The record is published unless its own write, or the write
of an earlier record of its queue, got an error response (see Record write
errors). Such a record is lost. This is the one exception to the rule that
every accepted descriptor yields exactly one completion, and it is signalled by
halt cause 2 in ``STATUS`` and by event 5 in the error log. A descriptor
discarded after an abort or a read error is never accepted and yields no
record.

Record write errors
-------------------

A record burst that gets SLVERR or DECERR fails every record it carries. The
first such burst of a queue stops the queue's completions at its first
record, at slot ``s``:

* ``CQ_TAIL`` stays at ``s``, with its phase bit unchanged, until the queue is
  next enabled.
* Every record of the queue whose write response comes after the failing one
  is lost. This includes the other records of the failing burst, records
  already in flight and records of jobs that finish later. A lost record is
  written like any other record, to the next slot in order (``s + 1``,
  ``s + 2`` and so on, modulo the CQ size) with the phase bit that slot would
  have carried, but it is never published.
* The job of a lost record, and of each record in the failing burst, is
  complete without a completion. Its job slot is freed and it no longer
  keeps the queue busy.
* The queue halts with cause 2 as described under Halt. When it has no job
  left it is disabled with ``STATUS.HALTED`` set and ``STATUS[9:8]`` = 2. A
  queue already halting for a descriptor read error keeps cause 1.
* Records of other queues are not affected.

Every record burst with an error response, of any queue and whether or not
its queue has already failed, logs one event 5. The entry holds the queue,
lane 15, the job slot of the burst's first record and the AXI response, and sets
``ERR_STATUS[0]``. A lost record whose write returns OKAY logs nothing.
Lost records add nothing to the queue's interrupt count, and
``CNT_ECC_CORR`` and ``CNT_PARITY`` do not change.

With ``n`` records lost in all (the failed ones included), the CQ holds:

==================================  =========================================
Slots                               Contents
==================================  =========================================
before ``CQ_TAIL``                  published records
``CQ_TAIL`` to ``CQ_TAIL + n - 1``  lost records, in the order their jobs
                                    finished; a slot whose write got an error
                                    response is undefined
from ``CQ_TAIL + n``                unchanged
==================================  =========================================

A lost record whose write returned OKAY can carry the expected phase bit. It
follows slot ``CQ_TAIL``, which holds a record with the expected phase only if
the failed write stored its data anyway. Software that takes records by their
phase bits therefore sees lost records only in that case; software that must
exclude them takes only the records before ``CQ_TAIL``.

To resume after cause 2, software:

1. waits for ``STATUS.HALTED``;
2. takes the records before ``CQ_TAIL`` and treats every slot from
   ``CQ_TAIL`` on as empty;
3. takes each accepted descriptor (before ``SQ_HEAD``) without a published
   record as ended without completion, its destination possibly written, and
   posts it again if needed;
4. pops the log and clears ``ERR_STATUS[0]``;
5. rewrites every CQ slot with phase bit 0, because enable restarts the CQ at
   slot 0 with phase 1 and a lost record can carry phase 1;
6. writes ``CTRL.ENABLE = 1``.

AXI usage
---------

========================  ============================================================
Item                      Value
========================  ============================================================
Read IDs                  0 descriptor fetch, 1 to 4 compression lanes 0 to 3,
                          5 to 8 decompression lanes 0 to 3
Write IDs                 0 completion records, 1 to 4 compression lanes,
                          5 to 8 decompression lanes
Bursts                    INCR, ``AxSIZE`` 5 (32 bytes), ``AxLEN`` 0 to 7, never
                          crossing a 256-byte boundary, beat-aligned addresses
AxCACHE, AxPROT           ``0011``, ``{0, 1, PRIV}``; ``AxLOCK`` 0, ``AxQOS`` 0
``AxMMUSSIDV``,           ``ENABLE`` and ``PASID`` of the queue's ``PASID``
``AxMMUSSID``             register; ``AxMMUSSID`` is 0 while ``AxMMUSSIDV`` is 0
Outstanding reads         32 in all, at most 8 per ID
Outstanding writes        32 in all, at most 8 per ID
``RREADY``, ``BREADY``    high from the second cycle after reset ends
========================  ============================================================

A read covers the beats from the one holding the first byte to the one
holding the last byte of a buffer; no beat past it is read. Writes of
compressed output use ``WSTRB`` for the unaligned head and tail, so no byte
outside the output is written. Page reads of compression and page writes of
decompression are whole aligned 8-beat bursts. W beats
follow AW order. A job whose lane stops it sends the remaining beats of its
bursts already started with ``WSTRB`` all zero. Read data may arrive
interleaved across IDs; responses for one ID return in order.

An error response on a data read ends the job with ``RD_ERR`` and the
response; the job's remaining read data is dropped. An error response on a
data write ends the job with ``WR_ERR``. A job is complete only after every
B response for it, and its record is written after that.

Address spaces
--------------

Each queue can be bound to a process address space by its ``PASID``
register. Every AXI request made for the queue then carries the PASID in
``AxMMUSSID`` with ``AxMMUSSIDV`` set, and ``AxPROT[0]`` carries ``PRIV``.
This covers descriptor reads, source reads, destination writes, the verify
pass's reads and record writes. The system IOMMU translates each such
request in the context that the PASID selects within the StreamID of the
instance, which the interconnect attaches and the engine never sees. A queue
whose ``ENABLE`` is 0 makes untagged requests, translated in the stream's
default context, and ``PRIV`` still drives ``AxPROT[0]``. The engine holds no
page tables and no translation cache. Every field is stable while ``AxVALID``
is high, as the other request fields are.

The register cannot change while the queue is enabled or busy, so a job runs
in the address space its queue had when the job was given a lane. A record
burst never mixes queues, so it has exactly one PASID.

The IOMMU must terminate a request that faults, with ``SLVERR`` or
``DECERR``, and must not stall it for the fault to be served. The descriptor
fetcher and the record writer each use one AXI ID for all queues, and write
data follows ``AW`` order, so one stalled request would hold up every queue,
and an instance asked to serve its own fault (a page in the compressed tier)
would deadlock. A translation miss only adds the table walk to the request's
latency. The IOMMU must also accept the write data of a burst whose
translation is still pending, so that the bursts after it are delayed by at
most one walk. A compression lane can hold two jobs of different PASIDs on
one read ID, so a walk for one also delays the other's reads by that walk.

A faulting request has the outcome of any error response:

===============================  ==============================================
Request                          Outcome
===============================  ==============================================
source read, verify read         job ends ``RD_ERR`` with the fault address
destination write, any beat      job ends ``WR_ERR`` with the fault address
descriptor read                  queue halts with cause 1
record write                     queue halts with cause 2, records lost (see
                                 Record write errors)
===============================  ==============================================

Data faults are routine: software makes the page resident and posts the
descriptor again. The rings of a queue with ``ENABLE`` set must stay mapped
and resident while the queue is enabled. A fault on a ring is a software
error and has the handling of any ring error response, including the loss of
records.
