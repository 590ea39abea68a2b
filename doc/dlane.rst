Decompression lane
==================

A decompression lane (``tmc_dlane``) takes one job at a time, of a 4 KB, 16
KB or 64 KB page as ``djob_t.page`` gives. It reads the compressed source
into an input buffer, decodes it with the parser, rebuilds the page 16 bytes
a cycle in the history copy engine and streams every finished 64-byte line
to the write engine and to the page CRC. A verify job runs the same way and
writes nothing. A job with the dictionary flag decodes with its queue's
preset dictionary before the page, which the lane keeps at the top of its
history (see Dictionaries). The decoding rules, the causes and the CRC
definitions are those of the architecture document, sections "Decompression
rules" and "CRC".

.. code-block:: text

   R beats --> input buffer --> parser --> segment queue --> copy engine --> lines
                    |                                          |    ^          |
                    v                                          v    |          +--> write side --> AW, W
               stream CRC                              output history          +--> page CRC

============  ==============  =====================================================
Unit          Module          Contents
============  ==============  =====================================================
Lane control  ``tmc_dlane``   job register, dictionary load, error ranking, drain,
                              result
Input buffer  ``tmc_dibuf``   read requests, 2 KB beat RAM, read-out to the parser
                              or the dictionary load
Parser        ``tmc_dparse``  64-byte window, token and length decoding
Segments      ``tmc_dsegq``   16-entry queue, four pushes and four pops a cycle
Copy engine   ``tmc_dcopy``   layout, index resolution, gather, 128-byte window,
                              dictionary lines and window load
History       ``tmc_dobuf``   copy A of the page (and of a dictionary) and copy B
                              of its first 16 KB, each in even and odd line banks
Write side    ``tmc_dwrite``  eight-line buffer, 256-byte bursts
CRC           ``tmc_dcrc``    stream CRC on arrival, page CRC on lines
============  ==============  =====================================================

Shared types and sizes are in ``tmc_dlane_pkg``. ``tmc_crc32`` is a
combinational CRC-32 step over 32 bytes, written as one parity per output bit.

Ports
-----

The ports are those that ``tmc_top`` connects.

=====================  ===  ===============  ==========================================
Port                   Dir  Type             Use
=====================  ===  ===============  ==========================================
``i_job_valid``        in   1                job offered
``i_job``              in   ``djob_t``       job, taken when ``o_job_ready``
``o_job_ready``        out  1                lane holds no job, same as ``o_idle``
``o_idle``             out  1                lane holds no job
``i_stop_valid``       in   1                stop the job named by ``i_stop_job``
``i_stop_job``         in   ``job_id_t``     job to stop, ignored if not held
``o_err_valid``        out  1                first error of the job, one cycle
``o_err``              out  ``job_err_t``    ``RD_ERR``, ``ECC_ERR`` or ``DECODE_ERR``
``o_done_valid``       out  1                job has left the lane, one cycle
``o_done``             out  ``lane_done_t``  status, detail, size, and CRCs or fault
                                                address
``o_rd_req_*``         out  ``rd_req_t``     read bursts, valid and ready
``i_rd_beat_*``        in   ``rd_beat_t``    read data, never stalled
``o_wr_aw_*``          out  ``wr_req_t``     write bursts, valid and ready
``o_wr_w_*``           out  ``wr_beat_t``    write beats, valid and ready
``o_ecc_corr``         out  1                corrected history error, one cycle
``o_dict_drop``        out  1                the lane no longer holds a dictionary, one
                                             cycle
=====================  ===  ===============  ==========================================

Input buffer
------------

The source may start at any byte. Reads cover the beats from the one holding
``src_addr`` to the one holding the last byte of ``src_addr + src_len``, in
bursts of one to eight beats that never cross a 256-byte block. A burst is
issued only when its beats fit in the 64-beat buffer, so every returned beat
is written in the cycle it arrives. A 2 KB source is therefore requested at
once. At most eight bursts are outstanding. The longest source, 65,809 bytes
of a 64 KB page starting at byte 255 of a block, takes 259 bursts and 2,058
beats, and the beat counters are 12 bits wide. A request that has been
offered stays offered until it is taken, also during a drain.

Every read request carries the ``pasid`` of the job's ``djob_t``, which the
input buffer takes with the job and holds until the next one. A verify job
reads the same way, so its reads carry the PASID that the scheduler gave the
verify job.

Beats are stored in arrival order and read out to the parser through a
two-entry FIFO. Room is given back when the parser takes a beat. The parser
places a beat in its window with one shift, which also drops the bytes
before the source in the first beat.

Parser
------

The parser keeps a 64-byte window with the current token in byte 0. A beat
is appended whenever 32 bytes or fewer are held, so between 33 and 64 bytes
from the token are visible once the input has arrived. At the end of each
cycle the window moves by the bytes the step took. Every field is checked
before it is used, in the order of the numbered rules, and the first failing
check ends the job with its cause. Checks compare against the input left of
the stated length, never against the bytes that have arrived, and against
the room left in the page. Both are kept in registers beside the input and
output positions. The token checks compare sums below 512 bytes, so they use
both values clipped to nine bits.

In the token state a sequence with a literal nibble below 15 is decoded in
one cycle: token, literals, offset, all checks of the match and, when the
match nibble is 15, the first match extension byte if it is below 255 and
has arrived. A second sequence is decoded in the same cycle when the first
one is whole and the second has no extension byte, lies entirely in the
window, is not the last sequence and passes the length and position checks.
Otherwise it is left for the next cycle, where the full checks apply. The
second sequence is judged for each of the 16 literal counts of the first at
once, from the byte where its token would sit, and the literal count of the
first picks the result.

Up to four whole sequences can be decoded a cycle. Behind a first and a
second sequence with literal nibbles below 15, a third sequence (c) and a
fourth (d) ride along when each has at most three literals and a match
nibble below 15, and only where none of its checks can fail, judged from the
registers and the window at the start of the cycle:

- it lies entirely in the bytes held and in the first 36 bytes of the
  window;
- more than 64 input bytes are left, so it is not the last sequence and
  ends within the stated length;
- at least 111 bytes of the page are left, the 106 that a and b (14
  literals and a match of 18 bytes each) and c and d (3 literals and 18
  bytes each) can make and the five last literals, so every match starts at
  or before ``N - 12`` and ends five bytes short of the page;
- its offset is not zero and is at most the output position at the start of
  the cycle.

Such an offset passes rule 9 at any later position and never reaches before
the page, so the match is never marked (see below). A sequence that misses a
condition is left for the next cycle. The token of c sits at window byte
``6 + lit_a + lit_b`` and that of d three bytes and c's literals behind it.
Each rider is judged once at every byte where its token can sit, with the
literal nibble of that byte selecting its offset bytes and fill, and d is
judged behind every place of c. The literal nibble of b picks the result
for each literal count of a, and the literal count of a picks among those.
A page made only of sequences of 0 to 3 literals and 4- to 6-byte matches
is therefore decoded at 16 output bytes a step or more on average once the
input has arrived. Steps of four such sequences are not every step, because
a beat is appended only when 32 bytes or fewer are held.

Longer sequences take these states:

===============  ==================================================================
State            Work per cycle
===============  ==================================================================
``TOKEN``        one to four whole sequences, or the token, the first literal
                 extension byte and, when that byte is below 255, the literal
                 checks, up to 31 literals and, when the run ends within them,
                 the offset, the first match extension byte when the match
                 nibble is 15, and the match checks
``LIT_EXT``      one literal extension byte, then the literal checks
``LITERALS``     up to 16 literals, and after the last chunk the offset, the first
                 match extension byte when the match nibble is 15, and the match
                 checks
``OFFSET``       end of block after literals, then the offset, the first match
                 extension byte when the match nibble is 15, and the match checks
``MATCH_EXT``    one match extension byte, then the match checks
===============  ==================================================================

A token with a literal nibble of 15 and an extension byte below 255 takes
as many of its literals as have arrived, up to 31. When the run ends within them and the offset and, for a
match nibble of 15, the first match extension byte have arrived and lie
within the stated length, the same cycle takes them and makes the checks of
the match. A sequence of 15 to 31 literals whose match takes at most one
extension byte is therefore decoded in one cycle once its bytes have
arrived, and a run of up to 47 literals with its offset in two. The runs of 15 to 31 are judged for each extension byte from 0 to 16
at once, from the bytes where the offset would sit, and the extension byte
picks the result. The last chunk in the ``LITERALS`` state takes the offset
on the same terms. Otherwise the literals are pushed alone and the
``LITERALS`` or ``OFFSET`` state follows, also when the input would end
behind the literals, so the checks and their order never depend on how the
input arrived. An extension byte of 255 taken with an offset leads to
``MATCH_EXT`` with the byte added to the run. Run lengths saturate at 17
bits, above any page. A step that fails consumes nothing and pushes nothing.
Each cycle that is not waiting for input or for queue room consumes at least
one byte.

The step of a cycle is chosen apart from its checks. The kind of step, the
input bytes it takes and the output bytes it makes follow from the state,
the token nibbles, the bytes held, the input left and the judgements of the
sequences behind the first. They steer the window shift, the position
counters and the segments pushed without waiting for the checks, whose only
result is whether the step fails. A failing step holds the positions, the
room and the fill, and its push count is zero. Its window and run length may
still move, because neither is read again once the job has failed. The
literal chunk (the least of 16, the run left and the bytes held) is formed
from the next run and fill one cycle ahead and held in a register. The
window is shifted by the chunk, or in the token state by two bytes and the
first chunk, which follows from the fill and the extension byte, both
registers. Whether the step ends there or also takes the offset and an
extension byte only picks a shift of 0, 2 or 3 bytes behind it. The segments
of a second, third and fourth sequence sit where they belong whether or not
they are taken, so only the push count waits for their judgement. The input
bytes and output bytes of a step of three and of four sequences are formed
for each literal count of a, as those of two are, and the window after
them is the window after two shifted by a further 3 to 12 bytes.

The parser pushes up to four segments a cycle, one for each whole sequence
in the order of the stream. A segment carries up to 16 literals (``lits``)
followed by a match, or literals alone, and ``len`` counts both.

=================================  ============  ==========  =========================
Segment                            ``is_match``  ``lits``    ``len``
=================================  ============  ==========  =========================
sequence of 0 to 16 literals and   1             literals    literals and match length
its match
match after ``MATCH_EXT``          1             0           match length
literals alone                     0             1 to 16     ``lits``
=================================  ============  ==========  =========================

Literals go alone in the last sequence, when the offset or the first match
extension byte has not yet arrived, and as the first 16 of a longer run in
the same step. The token step of 17 to 31 literals pushes a 16-byte literal
segment and then a segment of the rest with the match, and a run of 16 or
fewer is one segment. The last chunk of the ``LITERALS`` state and its
match are one segment. An assertion checks on every push that a match
segment counts at least four bytes beyond its literals and a literal segment
counts exactly its 1 to 16 literals.

The queue holds the pushes of one cycle in a register before it writes them,
and it marks a match as far there. The parser marks a match of a dictionary
job whose first source byte lies before page position 0 (``before_page``),
that is, whose offset exceeds the output position at the match's start, the
segment's start plus ``lits``. It makes the compares a cycle after the push,
from registers, and marks the pushes still held at the queue input, so no
compare hangs on the window shift. The first match of a step is in slot 0,
or in slot 1 behind a 16-byte literal segment, and is compared with the
output position and literal count registered beside its offset. The match
of a second sequence is in slot 1 and is compared with the registers of its
offset check. A job without the flag never has a marked match, and the
riders in slots 2 and 3 are never marked.

The four head entries that the copy engine reads are registers. The next
head is picked from eight entries that are ready at the start of the cycle
(the head, the storage behind it and the held pushes), and only the pop
count of the copy engine steers that pick. A one-hot copy of the entry count
steers the eight entries, so it does not wait for the wide mux. The parser's
room flag is kept in a register for every count of held pushes and picked by
the held count, so the parser's push count goes straight into a register.

Segments
--------

A segment (``dseg_t``) is a run of literals followed by an optional match.
A sequence with at most 16 literals is one segment, and a longer run of
literals goes ahead of it as 16-byte literal-only segments. The match
starts at the segment's start plus ``lits``, and its offset check and its
dictionary mark are about that position.

===============  ==================================================================
Field            Meaning
===============  ==================================================================
``is_match``     the segment ends in a match
``far_match``    set by the queue when ``is_match`` and the offset is above 128
``before_page``  set by the queue from the parser's late mark on a match segment
``lits``         literal bytes ahead of the match, 0 to 16
``len``          all output bytes of the segment, ``lits`` plus the match length
``offset``       offset of the match, counted from the match's first byte
``data``         literal ``i`` in ``data[8*i +: 8]``, for ``i`` below ``lits``
===============  ==================================================================

A match segment has ``lits`` below ``len``, and a literal-only segment has
1 to 16 bytes. The copy engine takes every byte of a segment with
``is_match`` clear as a literal, whatever its ``lits`` field holds.

Copy engine
-----------

The copy engine writes 16 bytes a cycle from up to four segments of the
queue. A segment may be split across cycles anywhere, in its literals or in
its match. The head's done count stops at 16, so it also tells whether the
literals of the head segment are finished. A 4 KB job can place up to four
far matches (offset above 128) a cycle, and jobs of 16 KB and 64 KB two,
where a 64 KB job places two only when the copy rule below allows it.

=====  ===========  ==================================================================
Stage  Name         Work
=====  ===========  ==================================================================
S0     layout       places up to four segments in the 16 output bytes, waits for one
                    free line on the write side and reserves it when the cycle
                    completes a line
S1     resolve      source of every output byte as an index, far history reads issued
S2     compose      same-cycle references followed to their final source, SECDED
S3     gather       bytes from literals, the 128-byte window or the far lines, SECDED
                    error flags to the lane
S4     line         finished line written to the history, the write side and the CRC
=====  ===========  ==================================================================

Layout places every segment from the lengths of the segments ahead of it,
each clipped to 16 bytes, so the placement, the byte count and the pop count
of every slot are formed side by side. Each slot places its literals left
and then its match bytes, and the match's start in the cycle is kept in the
slot register. In the resolve stage every slot forms a candidate source for
each of the 16 bytes, and the slot that covers the byte selects it.

A byte of a match with an offset of 16 or more comes from an earlier cycle.
It is read from the window when the offset is at most 128 and from the
history otherwise. A byte of a match with an offset from 1 to 15 is reduced
with a constant remainder table to the first ``offset`` bytes before the
match's piece in this cycle, which are the slot's own literals, earlier
slots or the window. Two rounds of pointer following resolve the three hops
that four segments can chain. This covers runs that cross a 16-byte copy
boundary.

The window is a 128-byte circular register indexed by output position. It
also stages the lines, so a line is written from its half of the window in
the cycle after it completes. Far reads issued in S1 see every line
completed four or more cycles earlier, which covers every byte at least 112
bytes back. A far match reads at least 129 bytes back, so no far read meets a
line still in flight. Layout stalls only for write room, and the stages
behind it never stall.

Far reads. A far read takes the pair of adjacent lines that holds its 16
source bytes, one line from each bank, and starts at the match's first byte
in the cycle, so it never begins before the match's first source byte.
There are four read ports.

===========  =====================================================  =======
Port         Reads                                                  Jobs
===========  =====================================================  =======
``READ_A``   copy A, any line, the dictionary and the window load   all
``READ_B``   copy B                                                 all
``READ_A1``  macro row 1 of copy A, a second copy of a 4 KB page    4 KB
``READ_A2``  macro row 2 of copy A, a third copy of a 4 KB page     4 KB
===========  =====================================================  =======

In a 4 KB job a far match marked ``before_page`` takes ``READ_A``, and a
second marked far match of the cycle waits, so layout ends the cycle before
it. Unmarked far matches take the free ports in slot order.

A far match counts against the far reads of a cycle, and can wait, only when
bytes of its match land in that cycle. A far match that must wait still
places the literals ahead of it, and the cycle ends where the match starts.

In jobs of 16 KB and 64 KB the first far match of a cycle reads copy A and
the second reads copy B. In a 64 KB job a far read whose line pair reaches
line 256 (16 KB) or above must read copy A. If only the second far match of
the cycle reaches 16 KB, the two swap copies. If both reach it, they would
meet on both banks of copy A, so layout ends the cycle before the second
one, which is placed first in the next cycle. The test is made at layout
from the output position, the offset and the slot's place in the cycle. A
16 KB job never reaches 16 KB, so it keeps the copy order and timing of a
history with two whole copies. Assertions in the copy engine check that
copy B is never read at or above 16 KB, that ``READ_A1`` and ``READ_A2``
are used only in 4 KB jobs and for lines below 4 KB, that a marked far read
is always on ``READ_A``, that each port takes at most one read a cycle, and
that a far read of a 16 KB or 64 KB job waits only when both far reads of
the cycle reach 16 KB.

Output history
--------------

The history holds the page as 64-byte lines with SECDED on every 64-bit
word. Copy A holds the whole page and copy B the lines below 16 KB. Every
line is written to copy A, and a line below 16 KB to copy B as well. Each
copy is split into an even-line and an odd-line bank, so the 16 source
bytes of one far read are one line of each bank.

A bank of copy A is eight RAMs of 64 lines, one macro row each, with a read
enable and address of their own. In a 4 KB job (``i_replica``) rows 1 and 2
are written together with row 0, at the same address within the row, and
are read on ``READ_A1`` and ``READ_A2``. A 4 KB page uses only row 0, and a
dictionary lies at or above 48 KB (rows 6 and 7), so the replicas never
overwrite a line in use. In other jobs rows 1 and 2 serve ``READ_A`` like
the other rows. The data of ``READ_A`` is picked after the edge by a one-hot
row register, one flop per row, in one and-or level. Copy B is one RAM with
the same one-hot row select (the ``ROW_ONEHOT`` option of ``tmc_ram_1r1w``).

=====================  ============  ========  ========  ============  ======
RAM                    Organization  Ports     Per lane  Per instance  Macros
=====================  ============  ========  ========  ============  ======
Input buffer           64 x 256      1R1W      1         4             4
History row, copy A    64 x 576      1R1W      16        9             144
History bank, copy B   128 x 576     1R1W      2         8             18
=====================  ============  ========  ========  ============  ======

The macros column gives the ``fakeregfile_64x64`` tiles of one RAM, 184 in
a lane.

A far read takes a line of each bank, and one of the two may be a line that
the read does not use. That line can be the one being written, a read that
the macros leave undefined, so each RAM skips a read of the line being
written in it and its output keeps the earlier line. An assertion checks
that ``READ_A`` never reads rows 1 and 2 in a 4 KB job, and another that
the replica rows are written exactly when row 0 is in a 4 KB job.

Errors are taken only from the words that the cycle uses, on all four
ports, and dictionary words only on ``READ_A`` (``o_ecc_dict``). The copy engine
registers the error flags in the gather stage, so the history read and the
SECDED check do not lie on a path into the lane state. A single-bit error is
corrected and pulses ``o_ecc_corr`` two cycles after the read data arrives.
A double-bit error ends the job with ``ECC_ERR``, reported on ``o_err`` two
cycles after the read data arrives.

Write side
----------

Lines wait in an eight-line buffer. A burst of four lines (256 bytes, eight
beats) is offered on AW once all four lines are held, and its beats are sent
after its address has been taken. Destination pages are page-aligned, so
every burst is a whole aligned block inside the page. A verify job sends no
lines to the write side.

Every burst carries the job's ``pasid`` and its ``beat_idx``, the beat offset
of its first beat from the first beat of the page. Bursts are whole aligned
blocks, so ``beat_idx`` is eight times the burst number, up to 2,040 for the
last of the 256 bursts of a 64 KB page. It is the count of
lines already offered shifted left by one, taken straight from that register,
so the AW request gains no logic.

CRC
---

The stream CRC runs on beats as they arrive. Bytes before the source in the
first beat are zeroed and the register starts from a table value that the
zeroed bytes bring back to all ones. Bytes past the end in the last beat are
zeroed and then taken back out by stepping the register backwards one byte a
cycle, at most 31 cycles. The page CRC takes each line in two 32-byte steps.

Job control
-----------

A job is taken in the idle state and starts every unit in the next cycle,
or after its dictionary load (see Dictionaries).
The job leaves the lane when the parser has reached the end with the output
at the page size, the copy engine is empty and every burst has been handed
over. The CRCs are then compared, the stream CRC first when the job supplies
one, and the lane reports ``SUCCESS``, ``STREAM_CRC_ERR`` or ``CRC_ERR`` with
the page size and ``{stream_crc, page_crc}`` as computed.

An error (``RD_ERR`` with its response, ``ECC_ERR`` or ``DECODE_ERR`` with its
cause) is reported on ``o_err`` in the cycle it is found, ranked by status
code when several are found together, and the job drains. A stop for the held
job drains it too and reports ``ABORTED`` unless an error came first. During a
drain the lane issues no new request, drops the job's read data, flushes the
parser, the queue and the copy engine, and sends the remaining beats of every
burst already offered with ``WSTRB`` zero. It reports done once no read is
outstanding and no burst is left, with size and CRCs zero.

Read fault address. For ``RD_ERR`` the done report carries in ``result[47:0]``
the address of the job's first read burst that returned an error response
(bits 63:48 are zero). The lane keeps no address per burst. Beats of the
lane's read ID return in the order of their bursts, so the input buffer
counts the job's returned beats and, whenever a burst ends without error,
notes the count as the start of the next burst. The first error response
freezes that note, and the address is then ``{src_addr[47:5] + start, 5'b0}``
(the first burst starts at the beat that holds ``src_addr``). The same holds
for the reads of a verify job. Every other result is as before.

Every cycle that does not wait on memory either consumes an input byte or
writes an output byte, so the job takes at most ``src_len`` plus the page
size plus 96 such cycles. An assertion in the lane checks this bound.

Dictionaries
------------

A job with ``dict`` set decodes with a dictionary of ``D = 64 *
dict_cfg.size`` bytes (64 to 16,384) that lies before the page, as
``LZ4_decompress_safe_usingDict`` takes one. The lane keeps the dictionary
in the last ``D`` bytes of history copy A, so dictionary byte ``i`` is at
history address ``65536 - D + i`` and page position ``p`` at ``p``. A
dictionary job is a 4 KB or 16 KB page, which ends below 16 KB, so the page
never writes a dictionary line and copy B never holds one. The dictionary
lies at or above 48 KB, in macro rows 6 and 7 of each bank of copy A, so
the replica rows of a 4 KB job (rows 1 and 2) never overwrite it. A job without the
flag sees no dictionary, whatever the lane holds, and runs exactly as it
does without dictionaries.

Holding and loading. The lane keeps a held flag and the ``dict_cfg_t`` of the
dictionary in copy A. A job with ``dict`` loads the dictionary before its
page when ``dict_load`` is set, when the held flag is clear, or when the held
base and size differ from the job's. The last case cannot arise while the
scheduler keeps its tags, and it is there so that a stale tag costs a load
and never a wrong page. The held flag is cleared when a load starts, because
the load overwrites the dictionary lines, and set with the job's
``dict_cfg`` when the load completes.

A load takes two states ahead of the job's start. The input buffer is
started on the dictionary (``base * 64``, ``D`` bytes) with the job's PASID
and job ID, so its bursts follow the rules of the source reads: one to eight
beats, never across a 256-byte block, issued only with room in the 64-beat
buffer and at most eight outstanding. The base is 64-byte aligned, so a
16 KB dictionary takes 64 or 65 bursts. The lane takes one beat a cycle and
hands it to the copy engine, which is idle during a load. The engine places
the beat in the half of its window that the line's parity selects, as it
places page bytes, and every second beat completes a line, which goes to
copy A, with its SECDED, through the stage that writes page lines. The
history's write data therefore always comes from the window register. Once
the last line is written and no read is outstanding, the job starts as any
job does and reads its source. Dictionary beats do not enter the stream CRC
and do not reach the write side, and a verify pass loads the same way.

Window load. In the start cycle of a dictionary job the copy engine reads
copy A on ``READ_A`` at address 511 of both banks, which are lines 1022 and 1023, the last
128 bytes of the history. The pair is captured a cycle later in the gather
stage's far register and written to the whole window in the cycle after
that. The window is indexed by address modulo 128, so dictionary byte ``D -
128 + j`` lands in window byte ``j``, which is the index of page position
``j - 128``. The window is written at the end of the second cycle after the
start, and the first issue of the job reaches its gather stage in the
fourth at the earliest, so the window load costs no cycle. The
SECDED flags of this read are taken from the words that hold dictionary
bytes (all 16, or the odd line's 8 when ``D`` is 64). With the window loaded,
a near copy (offset 128 or less) near the start of the page reads the
dictionary's tail from the window as it reads earlier page bytes, and a far
read touches only bytes more than 128 behind the output, which are in the
RAM, as in a job without a dictionary. A far read therefore never reads page
line 0 while it is still being staged.

Far reads. The source address of a far read is ``(op - offset) mod 65536``,
formed by the sums that give the bank rows, so a copy that starts in the
dictionary and runs on into the page reads line 1023 and line 0 of copy A in
one access. A far read of a match that the parser marked as starting before
the page takes ``READ_A``. Layout reads only the registered mark, so no sum
over the offset lies in front of the take decision. A second marked far
match of a cycle waits a cycle. In a 16 KB job, when only the second far
match of a cycle is marked, the two swap copies. The mark belongs to the
whole match, so a later chunk of a marked match that lies wholly in the page
still takes ``READ_A`` and can still make another marked far read wait. This is correct because copy A
holds the page as well as the dictionary, and it costs a cycle only when two
such matches meet. On the dictionary pages of the copy engine testbench,
which are built to make far reads meet, it adds 69 waits to 17,147, and the
top-level dictionary latency pages lose no cycle. The first byte of a far read is never before dictionary
byte 0, because the parser checks every offset against the dictionary.

Offset check. The parser takes ``D`` at the start (0 for a job without the
flag). Every offset check of rule 9 takes ``D`` off the offset and compares
the rest with the output position, so an offset greater than ``op + D`` ends
the job with cause 2 (offset before page start). The subtraction works on
the offset, which comes from the window register, and the output side of
the compare is the sum it was before, so the two are formed in parallel and
no sum is added behind the step decision. The check of a pair's second
offset, made a cycle later from registers, compares with ``op + D``
registered beside the offset. For a job without the flag every check is the
one of a job without dictionaries.

Errors and drops. The lane drops its dictionary (clears the held flag) and
pulses ``o_dict_drop`` for one cycle, one cycle after the event, as follows.

=====================================  ==============================  =======
Event                                  Job ends                        Drop
=====================================  ==============================  =======
read error response on a dictionary    ``RD_ERR`` with the address of  yes
burst                                  that burst
stop (abort or watchdog) during the    ``ABORTED``                     yes
load
double-bit error in a dictionary word  ``ECC_ERR``                     yes
(window load, or a far read of a line
at or above 16 KB)
64 KB job taken                        as without dictionaries         yes
double-bit error in a page word        ``ECC_ERR``                     no
decode or CRC error, stop after the    as without dictionaries         no
load
=====================================  ==============================  =======

The fault address is that of the first failed burst in issue order, and the
dictionary bursts are issued first, so a failed dictionary burst is reported
ahead of any page burst. A read error or a stop during the load drains the
lane as during page reads.

Cycle bound. The count of cycles that do not wait on memory starts at the
load's first state for a job that loads. A load cycle waits on memory when
no beat is ready for the lane and reads are still outstanding or offered.
During a load the input buffer hands over a beat in every cycle in which it
holds one (for the parser it keeps its read-out one beat short of full), so
a load counts its ``D / 32`` beats and at most four other cycles: the
buffer's two-cycle read-out of the last beat, the last line write and the
completion check. A job with the flag therefore leaves the lane within
``src_len + N + D / 32 + 112`` cycles that do not wait on memory, the bound
of a job without the flag plus ``D / 32`` and 16. An assertion in the lane
checks it for every dictionary job of the testbench, which also checks that
no load counted more than 16 cycles beyond its beats (at most 3 were seen
over seeds 1 to 8, and the start state adds one). The interface's bound
is ``L + N + D / 32 + 160``.

Assertions. The lane asserts that it reads the dictionary only for a job
with the flag and a size of 1 to 256 units, that every dictionary request
lies within the dictionary, that a dictionary line is written only at or
above ``1024 - D / 64`` and never with a page line, that a dictionary job
runs only with its dictionary held, and that a job with ``dict_load`` loads.
The copy engine asserts that the two far reads of a cycle use different
copies, that a job without the flag never reads before page position 0,
that a dictionary job never reads before the dictionary's first byte and
reads the dictionary only from copy A, that a match is marked exactly when
it starts before the page and only in a dictionary job, that every far read
of a marked match uses copy A, that a far read waits only when both far
reads of the cycle reach 16 KB or belong to marked matches, that the page
of a dictionary job never writes a line at or above ``65536 - D``, and that
the window load never meets a gather write. The parser asserts that its
``D`` is at most 16 KB and that it marks no match without a dictionary.

Latency and rate
----------------

Measured in the lane testbench with a fixed 80-cycle read latency and a
write side that is always ready, from the first read data to the last write
beat of a 4 KB page (``make test ONLY=dlane_unit``, seed 1):

=================================================  ============  ======
Page                                               Input bytes   Cycles
=================================================  ============  ======
far-match page (pairs at offsets 256, 384)         2,044         278
512 ascending 8-byte pointers                      2,057         276
text of short words                                2,029         277
mixed literals and matches                         2,651         277
17 literals and a 31-byte match at 300             2,045         278
20-byte records, 16 literals and a 4-byte tag      2,040         284
20-byte records, 15 literals and a 5-byte tag      2,034         277
4-byte words repeated from 16                      2,036         284
32 literals and a 4-byte tag                       2,036         278
=================================================  ============  ======

Outside the lane a job spends about 346 cycles (four memory round trips of
82 cycles and about 18 cycles of fetch, dispatch and completion logic), so
the far-match page comes to about 624 cycles from doorbell to the
completion's B response, against 700.

Pages made of nothing but sequences of 0 to 3 literals and 4- to 6-byte
matches run in a row of their own (``make test ONLY=dlane_short_rate``, seed
1): 1 literal and a 4-byte tag from a pool of eight, 0 and 1, 0 and 2, 0 and
3, 1 and 2 literals in turn, 3 literals only, random mixes at near and far
offsets, and 4-byte matches with 0 or 1 literals at offsets from 130 to 200
and up to 4,000. Each of the 15 pages takes 279 to 287 cycles. Four
sequences of a step are four segments, and a 4 KB job places four far
matches a cycle, so none of these shapes falls below 16 bytes a cycle once
its input has arrived.

Half-size pages are held to the copy engine's rate. The lane testbench
allows 256 cycles of copying and 32 of fill and drain, 288 in all, for the
page of 48-byte runs above, for four pages of random sequences with literal
counts around 15 and 16 and matches of 19 to 40 bytes, for the four pages of
records and words in the table and for the pages of short sequences. A 64 KB
page of runs copied from up to 65,535 bytes back (39,292 input bytes, the
same memory) takes 4,848 cycles, of which 1,246 have a far read waiting for
copy A.

Timing
------

The lane is synthesized alone at the slow corner (ASAP7 RVT, SS) with the
2,353 ps clock, the 50 ps setup margin and the port budget of the top-level
constraints, and with the RAMs as their macros (``make
build/synth/units-balanced/tmc_dlane/summary.txt``, the lane's line of
``make synth-units``). With the 64 KB history it comes to 161,186 cells and
63,239 µm², of which the 184 macros take 42,196 µm², and it meets the clock
by the layout estimate with 11 ps to spare beyond the margin. The worst path
of each group by the estimate:

==========================================================  ==========
Path group                                                  Slack (ps)
==========================================================  ==========
copy layout (``op_r``, copy A test) to segment queue fill   11
write side ``lines_offered_r`` to ``o_wr_aw``               36
read beat to input buffer count                             1,058
==========================================================  ==========

The same build with the 16 KB history (commit 3580207) also met the clock by
11 ps, and its latest path ran from the row select of a history bank through
the SECDED check into ``state_r``. The eight-row banks of copy A would have
lengthened that path, so the row select is a one-hot register and the error
flags are registered in the copy engine. The history read now ends at
registers of the copy engine and is not among the worst paths of the
estimate. No register was needed after the row mux, so the lane gained no
cycle. The worst path is now the copy A test of the layout, whose sum of the
output position and the offset is built by synthesis as a ripple adder in
front of the take decision.

With dictionaries and the parser's span steps the lane comes to 178,362
cells and 64,805 µm², and it meets the clock by the layout estimate with
8 ps to spare beyond the margin. Its latest path runs in the parser from
``state_r`` through the step choice to ``room_r``. The parser alone meets
it with 51 ps, its latest path running from the window to
``o_err_cause``. The dictionary's own paths are
built to stay off the history's read and write paths: the load's lines are
staged in the window register, and the window load and the dictionary
words check their SECDED flags through registered masks.

With the parser's whole sequences of 15 to 31 literals and its third and
fourth sequences the lane comes to 186,242 cells and 65,470 µm², and it
meets the clock by the layout estimate with 6 ps to spare beyond the margin
(``make build/synth/units-balanced/tmc_dlane/summary.txt``). Its latest
path runs from the row select of a history bank to the error flags of the
copy engine, and the parser's latest, with 10 ps, from the window to
``op_r``. The parser alone meets it with 17 ps (``make
build/synth/units-balanced/tmc_dparse/summary.txt``), its latest path
running from ``dict_r`` through an offset check to ``o_err_cause``. The
whole top meets it with 5 ps (``make synth``), its latest path running in a
lane's parser from the window to ``rem_r``.

With one segment for each sequence and third and fourth sequences of up to
three literals, the parser alone comes to 40,076 cells and 4,724 µm², and it
meets the clock with 51 ps to spare beyond the margin, its latest path
running from the window through the step choice back to the window. The
lane with this parser, the four far reads and the one-row RAMs of copy A
(commit f0934bb) comes to 248,178 cells and 73,090 µm², of which the 184
macros take 42,196 µm², and it meets the clock with 20 ps to spare beyond the
margin (the synthesis run of ``make pnr-tmc_dlane``). Its latest path runs
in the parser from ``win_r`` to ``op_r``. The whole top meets it with 6 ps
(``make synth``), its latest path lying in the dispatcher
(``iss_lane_r``).

The sums of the output position and the room for each kind of step carry
the keep attribute, so synthesis builds each beside the decoding instead of
one adder behind the pick of the step. Whether the room and the input left
lie above the nine-bit clip is kept in a register beside each, so the wide
compare of the clip does not stand at the head of the step decision.

The dictionary test of a far read was first made in the layout, as a
subtract of the offset from ``op_r`` whose sign fed the copy choice and the
take decision. That path, from ``op_r`` through the taking chain to
``head_rem_r``, missed the margin by 46 ps in the whole top, where the wires
are longer. The test is now the parser's registered mark, so layout reads
one bit per slot, and the path has 14 ps in the lane. The copy engine alone
meets the clock with 50 ps to spare beyond the margin (7 ps with the
subtract), and the whole top with 4 ps, its latest path now lying in the
dispatcher. The path table above is that of the lane before dictionaries.

The lane of commit f0934bb was laid out alone with the top-level
constraints (``make pnr-tmc_dlane``), and its routed netlist was proved
equal to the RTL with ``make equiv-tmc_dlane``. With the placement density
of 0.55 and the hold margin of 20 ps that the other units use, the reset
input to ``job_r`` missed setup at WC by 19 ps, behind 51 hold buffers, and
the input buffer's output slots missed hold at WC by 5 ps behind a macro
read. The lane is therefore placed at a density of 0.45 with a hold margin
of 40 ps, and then meets every sign-off limit at the slow (WC) and the fast
(BC) corner.

=========  ======  ==========  ===========  =============  ============  =============  ============  ===  ========
Cells      Macros  Area (µm²)  Utilization  WC setup (ps)  WC hold (ps)  BC setup (ps)  BC hold (ps)  DRC  Unrouted
=========  ======  ==========  ===========  =============  ============  =============  ============  ===  ========
372,577    184     81,939      33%          125            32            1,019          38            0    0
=========  ======  ==========  ===========  =============  ============  =============  ============  ===  ========

The die is 498 µm square. The same settings laid out commit d984075, before
the copy engine let the literals of a waiting far match go, at 372,879
cells with 149 and 55 ps at WC and 996 and 38 ps at BC; on that layout the
worst setup path at WC ran from the reset input through 48 hold buffers to
``job_r`` and the least hold slack at WC lay at the input buffer's output
slots behind a macro read.

With the four far reads of a 4 KB job and the one-row RAMs of copy A, the
history and the lane (with the parser that pushes literals and matches as
separate segments) give the following by the layout estimate.

=============  =======  ==========  ===========  =============================================
Unit           Cells    Area (µm²)  Slack (ps)   Latest path
=============  =======  ==========  ===========  =============================================
``tmc_dobuf``  27,917   44,963      47           ``g_bank_a[1].rd_hot_r[4]`` to ``o_rd_double``
``tmc_dlane``  232,037  71,157      26           parser ``win_r`` to ``state_r``
=============  =======  ==========  ===========  =============================================

The slack is beyond the margin. The history's one-hot row select through
the SECDED check is the latest path of ``tmc_dobuf``, and no path of the
copy engine or the history is among the lane's worst paths by the estimate.

The loops of one cycle close without an added stage. The segment queue head
is a register, the copy layout places all four slots from clipped lengths at
once, and the parser forms its next window, fill, input position, room and
output position for every kind of step beside the decoding and only picks
one.

Verification
------------

The testbenches are in ``dv/unit/dlane``. Expected values come from the
reference model (``dv/model``), the lz4 library and zlib through a small
DPI-C file, ``tmc_dlane_dpi.c``, linked with ``-llz4 -lz``.

=================  ======================================================================
Testbench          Checks
=================  ======================================================================
``tmc_dparse_tb``  library streams, corrupted streams, extension runs at the input and
                   page boundaries and short token soups against the model's cause and
                   output, with random input gaps and queue room, and on 64 KB pages
                   library streams and literal runs and matches over the whole page with
                   the input and the page ending two bytes either side, and at every
                   alignment of the source, literal runs of 15 to 17, 30 to 33 and 269 to
                   273 with match extension bytes of 255, and the input ending one to
                   three bytes into such an extension, then literal runs of 14 to 33 and
                   46 to 49 with match nibbles 0, 1, 14 and 15 (extension bytes 0, 1, 254
                   and 255) at every alignment, with the input ending at every byte of
                   the sequence, a zero offset and an offset one beyond, and trains of
                   eight zero-literal sequences with 4- to 18-byte matches, one of the
                   first four replaced by a zero offset, an offset one beyond, a nibble
                   of 15 or one literal, placed with 60 to 70 input bytes left, with 100
                   to 140 bytes of room left and at the page start, then trains of 8 to
                   12 sequences of 0 to 3 literals and 4- to 18-byte matches behind two
                   of 0 to 14 literals, in all 256 mixes of literal counts for the first
                   four, with one of those four replaced by a zero offset, an offset one
                   beyond the output, a match nibble of 15, four literals or a literal
                   nibble of 15, placed in the same three ways, the longest riders with
                   80 to 140 bytes of room left, and last seven pages of such short
                   sequences, which must make at least 16 output bytes a step
``tmc_dcopy_tb``   random segment lists on 4 KB, 16 KB and 64 KB pages against a
                   byte-by-byte copy, every mix of literal and match slots, chained short
                   offsets, offsets around 16 and 128 and far ones up to 65,535, write
                   stalls, single-bit and double-bit history errors in both copies, and
                   64 KB pages of short far pairs beyond 20 KB in every mix of reads above
                   and below 16 KB, which must both wait for copy A and swap copies, and a
                   64 KB page of far pairs whose line pairs end within 12 bytes of 16 KB,
                   which must reach every one of those mixes at that edge
``tmc_dlane_tb``   library streams of six page kinds, hand-made length and offset edges,
                   every cause at its boundary, causes on the second sequence of a pair,
                   bit flips, truncations and splices against the model, a decode error
                   with all reads outstanding followed by a good page, read errors,
                   stops, verify jobs, the latency pages, read faults on the first, a
                   middle and the last burst of an unaligned source and of a verify job,
                   on the last beat of a burst and on two bursts, then the 64 KB pages
                   listed below, the pages of sequences with length extensions (see
                   Latency and rate), also with random input gaps on 4 KB and 16 KB
                   pages, and last four half-size pages of short sequences (20-byte
                   records of a 4-byte or 5-byte tag and random bytes, words repeated
                   from 16, and 32-literal runs with 4-byte matches), each held to the
                   limit of the extension pages. With ``+short_literals`` it runs only
                   the 15 pages of short sequences (see Latency and rate), held to the
                   same limit. With ``+short_fuzz`` it runs 512 random streams of 0- to
                   3-literal sequences with 4- to 18-byte matches at short, near and
                   far offsets, mixed with literal runs of 14 to 33 and long matches,
                   on 4 KB, 16 KB and (one in 16) 64 KB pages, a third of the smaller
                   ones with dictionaries, with random memory timing, each followed by
                   two corrupted copies (bit flips, truncations, zero offsets and
                   offsets one beyond the page or the dictionary, placed among short
                   sequences and near the end of the input), and verify passes, all
                   against the model's status, cause, size and CRCs
=================  ======================================================================

The 64 KB part of the lane testbench runs after every 4 KB and 16 KB job,
which keep their random draws, and contains:

- library streams of eight page kinds, among them pages of runs copied from
  up to 65,535 bytes back (largest offsets of 54,000 to 64,800 in the
  streams) and a page whose last match reaches byte 0 at offset 65,524, the
  longest offset a valid 64 KB page can hold, because no match starts after
  ``N - 12``;
- every decode cause at the 64 KB edges, among them offsets of 65,535 at
  output positions 65,524, 65,534 and 65,535, and literal fields of 65,294
  and 65,295 and match fields of 65,298 and 65,299;
- a literal page placed at byte 255 of a block, read in 259 bursts, once
  cleanly and once with a fault on the last burst, and a stream that runs to
  the stated 65,809 bytes;
- corrupt streams, a stop, a verify job and a 4 KB page after them.

The lane testbench counts the cycles in which a far read waits for copy A
and fails if the 64 KB library pages never make one wait.

The dictionary parts of the three testbenches run after every other job, so
the earlier jobs keep their random draws. Pages with a dictionary are made
by the lz4 library (``LZ4_loadDict``, then ``LZ4_compress_fast_continue``)
and checked against ``LZ4_decompress_safe_usingDict``, which also decides
whether a hand-made stream is valid. The lane testbench holds the
dictionary in its memory model at a random 64-byte boundary of a 256-byte
block, checks that every dictionary request lies within it, counts the
dictionary bursts of every job (a load must read one burst for each block
the dictionary touches, a cached job none) and counts the drop pulses.

=================  ======================================================================
Testbench          Dictionary checks
=================  ======================================================================
``tmc_dparse_tb``  library streams with dictionaries of 64 bytes, 16 KB and random
                   sizes, on 4 KB and 16 KB pages with random input gaps and queue room,
                   and offsets that reach the dictionary's first byte and one beyond
                   (cause 2) for 64-byte, 4 KB and 16 KB dictionaries on each of the
                   parser's four offset checks (token, match extension, offset after a
                   literal extension, second sequence of a pair) and on the offset taken
                   with a match extension byte after 15 literals and after the last
                   literal chunk, and the mark of every
                   match that starts before the page, on the push or a cycle after it,
                   which must be made on both paths and never otherwise, and for 64-byte
                   and 4 KB dictionaries offsets to the first byte and one beyond after
                   literal runs of 14 to 33 and 46 to 49, and offsets into the
                   dictionary, to its first byte and one beyond on one of the first four
                   sequences of a zero-literal train and of a train of short sequences
                   with literals, each against the model's cause
``tmc_dcopy_tb``   pages from dictionaries of 64 bytes, 2 KB and 16 KB written to the top
                   of copy A, each starting with a copy from the dictionary into the page
                   at every output position below 16, at offsets 1 to 17, 64, 128, 129,
                   200 and 3,000 (where the dictionary reaches), then random
                   offsets up to the dictionary's first byte, with write stalls, which
                   must both wait for copy A and swap copies, and a double-bit error in
                   the dictionary's last line found by the window load
``tmc_dlane_tb``   library pages with dictionaries of 64 bytes, 16 KB and six random
                   sizes, loaded and cached, verify passes, a 16 KB page with a 16 KB
                   dictionary, offsets to the dictionary's first byte and one beyond, the
                   case of ten literals and offset 14 for 20 bytes, copies from the
                   dictionary into the page at every output position below 16 at offsets
                   1 to 17 and 31 to 4,000, a job without the flag after dictionary jobs
                   (offset 14 at position 10 is cause 2, and a library page without a
                   dictionary decodes as the model says), a 64-byte dictionary after a 16
                   KB one (an offset one beyond it is cause 2, not a read of the old
                   bytes) and after a 64 KB job (which must drop the dictionary, so the
                   next job loads unasked), a read error on the dictionary's last beat
                   (``RD_ERR`` at the last burst, a drop, then a reload), a stop during
                   the load, and double-bit errors in the dictionary's last line and in a
                   line that a far read meets, each followed by a reload
=================  ======================================================================

The lane testbench checks that no request reads past the beat of the last
source byte and that no byte is written outside the page. Every job gets a
PASID other than that of the job before it (now and then untagged), and the
testbench checks it on every read and write request, and ``beat_idx``
against the address on every write burst. The expected fault address is the
address of the failing burst as the lane issued it. Assertions in the lane
check the same PASID and ``beat_idx`` rules and that a fault address lies
within the source. Every testbench, with its dictionary part, passed in the
simulator with ``+seed`` 1 to 5 (the lane testbench 1 to 8). Before
dictionaries they also passed in Verilator on seed 1, where the three
together reached every line and branch of ``tmc_dcopy``; that run has not
been repeated. The testbenches take their seed from the ``+seed`` plusarg,
not from the simulator's own seed option. Lint is Verilator ``-Wall`` and
slang, both clean on the lane's files with ``tmc_dlane`` as the top, and
the synthesis check finds no latch, loop or undriven net.

The decode proofs keep their 256-byte page, their bounds and their depth,
and gain a 64-byte dictionary that any job may have. They prove that every
match the copy engine issues starts no further back than the dictionary's
first byte (``a_read_in_dict``), beside the page and input bounds (see the
formal document). On that page no far read reaches 16 KB, so the copy A
rule, the wait, the window load and the page-size decode are checked in
simulation only, at every page size.
