# Tellurite-MCE

Tellurite-MCE is an in-memory page compression engine. It compresses and
decompresses 4 KB, 16 KB and 64 KB pages in the LZ4 block format for a kernel
that moves cold pages into a compressed memory tier. Software posts 32-byte
descriptors on 16 submission rings in host memory and rings doorbells over
APB; the engine runs each job on one of four compression lanes or four
decompression lanes, moves all data over one 256-bit AXI4 manager port, and
writes a 16-byte completion record per job.

```
        APB                                                   AXI4 manager
         |                                                  AR R      AW W B
   +-----v------+   +-----------+   +-----------+         +-------+  +-------+
   | regs       |-->| queue mgr |-->| desc fetch|-------->|axi_rd |  |axi_wr |
   +------------+   +-----------+   +-----+-----+         +---+---+  +---+---+
         ^               ^                |                   |          ^
         |               |          +-----v------+            |          |
         |               |          | dispatch + |--job------>+---+------+--- 4 x clane
         |               |          | job table  |--job------>+---+------+--- 4 x dlane
         |               |          +-----+------+                       |
   +-----+------+        |                |                              |
   |  ras       |<-------+-------- events from every unit                |
   +------------+        |          +-----v------+                       |
                         +----------| cpl writer |-----------------------+
                                    +------------+
```

## Features

- LZ4 block-format compression in byte mode (greedy hash search over byte
  positions) and word mode (word-aligned probes and whole-word matches), with
  an output that is a fixed function of the page and the mode.
- Decompression of any conforming LZ4 block, with every field checked before
  use and a decode cause reported for corrupt input.
- Pages of 4 KB, 16 KB and 64 KB on every lane of both kinds, chosen per
  descriptor. Each compression lane's page buffer and each decompression
  lane's history hold a whole 64 KB page, so LZ4 offsets reach across the
  page, and 4 KB and 16 KB jobs give the same bytes and statuses as before.
- Zero and same-filled pages reported as a pattern with no data written.
- CRC-32 of every page and of every compressed stream; optional verify mode.
- SECDED on page buffers, parity on hash tables, per-job watchdog, error log.
- 16 queues with weighted round-robin, enable, drain and abort, and interrupt
  coalescing by count and by time.
- A completion writer that keeps several records of a queue in flight and
  joins records of one queue into bursts.
- Queues bound to process address spaces: a `PASID` register per queue puts
  its PASID and privileged bit on every AXI request made for the queue
  (`AxMMUSSIDV`, `AxMMUSSID`, `AxPROT[0]`), for translation by the system
  IOMMU. `RD_ERR` and `WR_ERR` records carry the address of the job's first
  failed burst, and `STATUS.AXI_IDLE` shows when no AXI transaction is
  outstanding, so that the engine can be reset safely behind a shared IOMMU.
- Per-queue preset dictionaries of up to 16 KB, taken as the history before
  each page of a queue for compression and decompression, as the lz4
  library takes a dictionary. Each lane keeps one queue's dictionary between
  jobs and loads it only when needed.
- RAM arrays over 4,096 bits mapped onto the ASAP7 `fakeram7_256x256`,
  `fakeram_256x64`, `fakeregfile_64x64` and `fakeregfile_32x46` macros, with
  simulation models of those macros in `rtl/macros`.

## Release

This is release 1.3.3 (RTL of commit f0934bb), which mends the
decompression latency of release 1.3.2 on half-size pages of one- to
three-literal sequences and of far 4-byte matches. Every feature above is
built and tested at the top level. `VERSION` reads 0x00010300 and
`CAPABILITY[26]` shows per-queue preset dictionaries. Every child of
`tmc_top` is laid out with every net routed, no router DRC violation and no
negative setup or hold slack at the slow and the fast corner, and each
routed netlist is proved equal to its RTL (the decompression lane from
commit f0934bb, the other five, whose RTL is unchanged, from commit
eaf62fe). The whole top meets 2,353 ps in synthesis with the 50 ps margin
held back on every path. The synthesized top passes `gate-reset`,
`gate-smoke` and the latency row. The three invariants of the design
(every compressed page decodes to its original, decompression stays within
its page, its dictionary, its input and a cycle bound, and every accepted
descriptor gets exactly one completion) are checked by the tests, and the
last two are proved at small sizes by the proofs listed below. Batched
packing and access counters are later work.

Changes of release 1.3.3 since release 1.3.2:

- A decompression segment carries up to 16 literals and a match, so a
  sequence with at most 16 literals is one entry of the segment queue and
  the copy engine places four sequences a cycle. Longer literal runs go
  ahead of it as 16-byte segments.
- The parser takes a third and a fourth sequence of 0 to 3 literals each
  behind any first and second sequence of fewer than 15 literals, where
  none of their checks can fail (more than 64 input bytes and at least 111
  page bytes left, an offset within the output made before the step). The
  checks keep the order of the decoding rules, and every status, cause,
  size and CRC is unchanged.
- In a 4 KB job the copy engine reads four far matches (offset above 128) a
  cycle. Macro rows 1 and 2 of history copy A hold a second and a third copy
  of the page, written with every line, and have read ports of their own:
  each bank of copy A is now eight one-row RAMs of 64 x 576, with the same
  184 macros a lane. Jobs of 16 KB and 64 KB keep two far reads. A far match
  counts against the far reads only when its match bytes land in the cycle,
  and one that must wait for copy A lets its literals go.
- Half-size pages that byte mode writes almost wholly of such sequences
  took 702 to 784 cycles from doorbell to record and now take 635 to 642:
  records of one random byte and a 4-byte tag (F) 725 to 727, now 636;
  records of none and one random byte in turn (G) 756 to 758, now 638;
  none and two 727, now 636; none and three 702 to 705, now 636; 4-byte
  words at offsets of 164 to 476 (H) 783 to 784, now 638; and at offsets of
  404 to 1,128 (H2) 759 to 761, now 641. Only cycle counts fell elsewhere:
  the six corpus pages of `top_latency` 641 to 628, `top_page64_latency`
  4,802 to 4,748, and `top_dict_latency` 640 and 1,496 to 634 and 1,490.
- `top_latency` and `top_pasid_latency` also time two pages of each of
  these six kinds, 34 pages per row. `dlane_short_rate` holds 15 such pages
  to the lane's 288 cycles and is an ordinary row (279 to 287 cycles). A new
  row, `dlane_short_fuzz`, runs 512 random streams of short sequences and
  two corrupted copies of each against the model on 4 KB, 16 KB and 64 KB
  pages, with and without dictionaries. The parser's unit testbench gained
  trains of every mix of 0 to 3 literals on the first four sequences, each
  with a fault, and rate checks; the copy engine's, pages of combined
  segments, errors on all four read ports and rate pages of far matches.
  A lane harness outside the list (`dv/unit/dlane/tmc_dlane_fuzz.sh`) ran
  about 52 million sequences against the model with no mismatch.
- The decode proofs take the new segments and the four read ports with
  their bounds and depths unchanged. Mutant rows M91 to M102 cover the
  changed lines and are killed, and M62, M80 and M81 are proved equivalent
  again on the new RTL.
- The decompression lane was laid out again, with a placement density and
  hold margin of its own, and proved equal to its RTL, and the whole top
  synthesized and run at gate level again.

Release 1.3.2 (RTL of commit 9ddaa06) mended the decompression latency of
release 1.3.1 on pages of records and repeated words.

Changes of release 1.3.2 since release 1.3.1:

- The decompression parser takes a whole sequence of 15 to 31 literals in
  one step: the token, the literal extension byte, the literals in two
  segments, the offset, the first match extension byte and the checks of
  the match. Beside a pair of sequences it takes a third and a fourth
  sequence without literals, where none of their checks can fail (more than
  64 input bytes and at least 77 bytes of the page left, and an offset
  within the output made before the step). A page of 20-byte records of 16
  random bytes and a 4-byte tag took 711 cycles doorbell to record and now
  takes 636, and a page of 4-byte words repeated from 16 took 786 and now
  takes 637. The checks keep the order of the decoding rules, and every
  status, cause, size and CRC is unchanged. Only cycle counts fell:
  `top_latency` 644 to 641 (now over 22 pages), `top_page64_latency` 4,873
  to 4,802.
- `top_latency` and `top_pasid_latency` also time two pages of records with
  a 4-byte tag, two with a 5-byte tag and two of repeated words each. The
  parser and lane unit testbenches gained cases of literal runs of 14 to 33
  and 46 to 49 at every source alignment and every input end, and trains of
  zero-literal sequences with a fault on each of the first four, at the
  input and page ends and with dictionaries. Mutant rows M79 to M90 cover
  the changed lines: ten are killed, three of them by cases added for
  whole sequences at the page end, and M80 and M81 are proved equivalent
  by eqy. A test outside the list, `latency_shapes`, times half-size pages
  of eight other short-sequence shapes.
- The decompression lane was laid out again and proved equal to its RTL,
  and the whole top synthesized and run at gate level again.

Release 1.3.1 (RTL of commit eaf62fe) mended the decompression latency of
release 1.3 on pages whose sequences carry length extensions.

Changes of release 1.3.1 since release 1.3:

- The decompression parser pushes the first literal chunk in the step that
  takes the literal extension byte, and lets the last literal chunk take the
  offset and the first match extension byte and push the match. The offset
  state takes that byte too, and a token with fewer than 15 literals and a
  match nibble of 15 takes it. A sequence whose literal and match lengths
  each take one extension byte is decoded in two cycles, so the copy engine
  keeps its 16 bytes a cycle. A page of 17-literal, 31-byte-match sequences
  took 788 cycles doorbell to record and now takes 630. The checks keep the
  order of the decoding rules, and every status, cause, size and CRC is
  unchanged. Only cycle counts fell: `top_latency` 666 to 644,
  `top_dict_latency` 654 and 1,510 to 640 and 1,496, `top_page64_latency`
  5,018 to 4,873.
- `top_latency` and `top_pasid_latency` also time built half-size pages, two
  of 17 random bytes and 31 bytes copied from 300 back, and eight of mixed
  runs, with each row's worst of 16 pages held to 700 cycles. `parse_ext`
  decodes 3,969 hand-built streams of extension-bearing sequences on all
  three page sizes and with dictionaries, with one-byte faults at every
  field, and the parser and lane unit testbenches gained cases at every
  source alignment. Mutant rows M67 to M78 cover the changed lines, and all
  are killed.
- The minimum output delay is -1% of the cycle, the receivers' hold, where
  it had the wrong sign. The layout report judges setup and hold at both
  corners, and all six children of `tmc_top` were laid out and proved again.
- The interface states that the AXI valid and ready outputs fall at the
  first clock edge of reset and that `RREADY` and `BREADY` are high from the
  second cycle after reset ends.

Release 1.3 (RTL of commit 3606e76) added per-queue preset dictionaries to
release 1.2. Its whole top met 2,353 ps in synthesis but missed the held
50 ps margin by 9 ps, on a dispatcher path, and its two-core CI run took
99 minutes.

Changes of release 1.3 since release 1.2:

- Each queue has `DICT_BASE_LO`, `DICT_BASE_HI` and `DICT_SIZE` at
  `0x500 + 0x10 * q` (a 64-byte aligned base and a size of 0 to 256 units
  of 64 bytes), written only while the queue is disabled and not busy.
  Descriptor bit 13 asks for the queue's dictionary, for both opcodes. With
  page 64K it is a detail 3 error, and on a queue whose size is 0 the new
  detail 7.
- The dictionary is the history before the page, as the lz4 library takes
  it (`LZ4_decompress_safe_usingDict`, `LZ4_loadDict`), so dictionary byte
  `i` is page position `i - D`. Decompression honours every offset that
  reaches it. Compression primes a second hash table of 4,096 entries per
  compression lane from the dictionary, looks up both tables with the page
  entry first, and never extends a match across the dictionary's edges on
  the candidate side. The output is a fixed function of the page, the mode
  and the dictionary, and the reference model predicts it.
- Each lane keeps one queue's dictionary between jobs: in the last 16 KB of
  a compression lane's page buffer, with its table valid flops cleared at
  every load (DK-1), and in the last 16 KB of a decompression lane's history
  copy A, whose copy engine loads its window with the dictionary's last
  bytes at each job's start (DK-2). The dispatcher keeps a tag per lane,
  places dictionary jobs on the lane that holds their dictionary, and
  reserves that lane for a waiting head (DK-4). Lanes drop the dictionary on
  a load error, abort, time-out or reset, a double-bit error in it, a 64 KB
  job, and when the queue becomes disabled and idle or its registers are
  written (DK-3). A compression job whose page is already found to be a
  pattern when its load would start loads nothing.
- `doc/interface.rst` gives the lane choice, the drops, the outcome of every
  error during a load, the cycle bound with `D` and the `WDOG_LIMIT`
  guidance with two loads (DK-5), which statuses log a job error, and which
  lane a verified job's log entry names.
- Jobs without the flag give the same bytes, statuses and cycle counts as
  in release 1.2: every earlier row passes with its figures unchanged.
- The copy engine places its segments into the output line from per-slot
  sums and forms the remainder of a cut segment only in the slot that
  crosses the line end, which removed a shared subtract from its longest
  path. No cycle of its behaviour changed.
- The top has 1,577,325 cells, 588,394 µm² and 1,132 macros (`make synth`
  at commit 3606e76), against 1,410,898 cells, 524,361 µm² and 1,068 macros
  in release 1.2. The 64 new `fakeram_256x64` are the dictionary tables of
  the four match finders. A decompression lane holds its dictionary in
  history copy A and needs no new macro.
- Tests: 22 top-level rows (`dict_basic`, `dict_regs`, `dict_desc`,
  `dict_edges`, `dict_noflag`, `dict_switch`, `dict_slots`, `dict_queues`,
  `dict_change`, `dict_verify`, two seeds of `dict_random`, five
  `dict_fault_*` rows for read errors, PASID faults, aborts, resets,
  watchdog expiries, double-bit and parity errors during and after loads,
  `dict_outcomes` for `WR_ERR`, `STREAM_CRC_ERR` and `VERIFY_ERR` on
  dictionary jobs, `dict_pattern` for pattern and incompressible pages with
  the flag, and the throughput, ratio and latency measurements), dictionary
  cases in the finder, compression lane, decompression lane and dispatcher
  unit testbenches, and five unit rows. Every compressed dictionary page is
  decoded by the lz4 library with its dictionary. The compression lane's
  rows meet the cycle of a load race that the fill proof found (a pattern
  job released as its shared load fails), and fail with its fix taken back.
- Proofs: `make formal-disp` proves that a dictionary job goes only to a
  lane that holds its dictionary or holds no dictionary job, and the
  dictionary reservation. The decompression proofs gain a 64-byte dictionary
  beside their 256-byte page. The fill proof gains a task with dictionary
  jobs that proves where loads read and write and that a loading slot is
  kept.
- Mutants: the table gained rows M55 to M66 over the changed lines. M62
  is proved equivalent (`make formal-m62`), and the others are killed. The
  decompression lane testbench bounds every wait by the specification's
  cycle bound, so a hung lane is a kill within seconds, and the mutant and
  test runners kill a timed-out simulation with its whole process group.
- Three weaknesses of release 1.2 were closed: an assertion checks that the
  two far reads of a cycle use different history copies, the RAM wrapper's
  unit test uses the one-hot read row, and the dispatcher's `a_resv_queue`
  and a `sched_unit` case check which blocked queue gets the reservation.
- CI runs coverage on a ranked part of the test list (`dv/coverage_skip.txt`,
  generated by `make coverage-rank`) that hits every point the whole list
  hits, and the whole list with `make coverage COVERAGE_ALL=1`.

Release 1.2 (RTL of commit c648e08) added the 64 KB page mode to release
1.1. Its whole top met 2,353 ps in synthesis with the 50 ps setup margin
held, and its CI schedule missed its CPU-time limit.

Changes of release 1.2 since release 1.1:

- Descriptor bit 12 selects a 64 KB page (with page 16K it is a detail 3
  error), the page address must be 64 KB aligned, and bit 48 is bit 16 of
  the length with page 64K and reserved otherwise, so every descriptor of
  release 1.1 gets the same status. The 64 KB bound is 65,809 bytes. Records
  keep size bits 14:0 at [62:48] and put bits 16:15 at [47:46].
  `CAPABILITY[25]` shows the mode, and `doc/interface.rst` states the
  reservation order, the decompression cycle bound and how `WDOG_LIMIT`
  must be set when 64 KB jobs are present.
- Each compression lane's page buffer holds 64 KB in two banks of 512
  lines, tiled from `fakeram7_256x256` and `fakeram_256x64`, whose read row
  is a registered one-hot select. A 64 KB job, like a 16 KB one, waits for
  an empty lane. The reservation for such a job now takes a lane with one
  4 KB job, then one with two, and a lane with a 16 KB or 64 KB job only
  when every lane in service holds one. A reservation of the last kind is
  given up once another lane holds 4 KB jobs, and made again in that order.
- The hash table keeps 16-bit positions, and the encoder's count of
  255-bytes has 9 bits and is exact up to the bound (a match length field of
  65,299 or more needs 256 of them).
- Each decompression lane keeps a history copy A of the whole 64 KB page and
  a copy B of its first 16 KB. A far read at or above 16 KB uses copy A, and
  two such reads in one cycle cost a cycle, so 4 KB and 16 KB jobs see the
  history and timing of release 1.1. The history banks' read row is a
  registered one-hot select.
- Positions, sizes, lengths, read and write counters, fault indices and the
  write engine's beat index (12 bits) are sized for 64 KB pages.
- The testbench, the reference model and the corpus take 64 KB pages (16
  consecutive corpus pages), and 17 top-level rows were added:
  `page64_mix`, `page64_far`, `page64_lengths`, `page64_edges`,
  `page64_desc`, `page64_faults`, `page64_ecc`, `page64_reset`,
  `page64_reserve`, `page64_wdog`, four seeds of `random` with 64 KB jobs,
  and the 64 KB throughput, latency and ratio measurements. Two unit rows run
  the compression lane with 64 KB jobs.
- The interface states that `WDOG_LIMIT` runs until the job's last write
  is answered, as the job table has always counted it.
- CI binds each simulation to the core of its job slot, builds the
  Verilator run-time library once, compiles the coverage builds of short
  rows without optimisation and prunes the dispatcher proof's model, to cut
  its CPU time. Held to two cores, the new schedule used 80% of the CPU time
  of the release 1.1 schedule on the same test list, and the whole run with
  the 64 KB rows took 52 minutes (`doc/verification.rst`).
- The random test and `cpl_err` wait for the last records to be published
  before their interrupt checks, and every top-level test runs 16 cycles
  past its end, so that a missing raise near the end is reported. The
  random test's check ran before a late raise on seeds 125 and 129 with
  64 KB jobs, which are now rows.

Release 1.1 (RTL of commit a37d9c8) changed these since release 1.0.1:

- Each queue has a `PASID` register (PASID, enable and privileged bit),
  writable only while the queue is disabled and not busy. The fetcher and
  the record writer tag their requests with their queue's value, the
  dispatcher copies it into the job when it gives the job a lane, and every
  lane puts its job's copy on each of its reads and writes, the verify
  pass's reads included. The AR and AW channels gain `AxMMUSSIDV` and
  `AxMMUSSID`, and `AxPROT[0]` carries the privileged bit.
- `RD_ERR` and `WR_ERR` records carry the address of the job's first failed
  burst in place of the CRC fields. Lanes count their returned read beats to
  form it, and the write engine returns a 10-bit beat index with each write
  response, from which the job table forms it. A read error of the verify
  pass now ends the job `RD_ERR` with that address, where it used to end
  `VERIFY_ERR`.
- The global `STATUS` gains `AXI_IDLE`, and the interface states when
  software may reset an engine whose IOMMU is not reset with it, that the
  IOMMU must terminate faults and accept the write data of a pending
  translation, and that the rings of a PASID queue stay resident. `VERSION`
  reads 0x00010100 and `CAPABILITY[24]` shows the PASID registers.
- The testbench gains an IOMMU model per instance, with a page table per
  PASID and one for untagged traffic, walk latency and fault termination,
  and checks the PASID of every request against its queue. Eighteen
  top-level test rows were added: `pasid_regs`, `axi_idle` (two seeds),
  `pasid_spaces` (three seeds), `pasid_faults`, `pasid_rings`, `pasid_share`,
  `pasid_walk`, `pasid_random` (five seeds), the PASID forms of the
  throughput and latency measurements (`pasid_throughput`, `pasid_latency`),
  and `verify_err`, in which the verify pass fails on a changed output
  (before, only a verify read error reached `VERIFY_ERR`).
- Each proof task runs in a work folder of its own, because tasks that
  shared a status database could stop without a verdict on a loaded
  machine.

Release 1.0.1 (RTL of commit 87a2e96) changed these since release 1.0:

- The decompression parser chooses each step from its state, the token
  nibbles, the window fill and the judgement of a second sequence alone,
  apart from its bound checks, and holds the literal chunk in a register
  formed a cycle ahead. Its window loop no longer waits for the checks.
- Paths in the dispatcher's round-robin search, the job table's ranking of
  lane faults, the fetcher's ring index, the segment queue's room flag, and
  the match finder's anchor compares and hash queue were shortened the same
  way. The compression lane drives its done and error reports and its write
  beats from register copies that feed the ports alone.
- The timing constraints hold back 50 ps of setup margin on every path,
  because synthesis gives any time beyond the constraints back as area.
- None of these changes behaviour at a port. Every result and figure line
  of the 69 test rows, cycle counts included, is the same on the RTL of both
  releases (the test step of `make ci` at commit 012019d, and `make test`
  with the same testbench on the RTL of release 1.0).
- CI draws every job of every step from one set of slots, one per core, runs
  each proof task on its own, and runs the target rows on fewer pages in the
  coverage step only. It fits a two-core machine.
- Four top-level tests were added: `parse_pairs` and `parse_bounds` (literal
  and match length edges at every beat alignment, and one-byte stream faults),
  and `lane_mix` and `lane_stops` (compression lane endings that meet under
  held writes, aborts and time-outs).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL; `rtl/tmc_top.f` lists the shipped build (written by `dv/gen_filelist.sh`) |
| `dv/` | reference model, testbench, unit and top-level tests, test runner, seed sweep, coverage and mutant scripts, gate-level testbench |
| `formal/` | SymbiYosys proofs, their simulation twins, and mutant equivalence proofs (eqy) |
| `doc/` | interface specification, architecture, unit notes, design review, verification and formal records |
| `syn/` | timing constraints, the macro list, the layout configuration and the layout report script |
| `include/` | C register header for software |
| `tools/` | bindings of the simulator, synthesis, layout and equivalence tools |

## Use

`make ci` is the test command. It runs lint (Verilator `-Wall` and slang),
the elaboration check of synthesis, the formal proofs and their simulation
twins, the unit and top-level tests, line, branch and cover-point coverage in
Verilator of the tests that `dv/coverage_skip.txt` does not leave out, and
the mutant runs, and ends with a line
`N passed, N failed`. `make test` runs the tests alone (`ONLY=regex` selects
some), `make coverage` runs the coverage step alone, and `make seeds
TEST=abort FIRST=1 COUNT=20` runs one top-level test over a range of seeds.
`make synth` and `make synth-units` synthesize the top and each unit. Outside
CI, `make pnr` lays out each child of `tmc_top` alone (the whole top, about
1.6 million cells, is not laid out), `make pnr-report` prints their figures,
`make equiv` proves each routed unit equal to its RTL, and `make gate-smoke`
and `make gate-reset` run the synthesized top in the simulator. Which tool
runs each step is listed in `tools/README.rst`. The build needs the lz4
library and zlib (Debian packages `liblz4-dev` and `zlib1g-dev`), and the
coverage builds use ccache when it is installed.

## Measured results

Targets are the figures set for the block, and the CI times on two cores are
the limits set for CI machines. The memory model runs at a fixed latency of
80 cycles for the throughput and latency figures. The figures of the rows
without dictionaries are those of the eight-core CI run of commit 1d9c3bb
(release 1.2), and every one of them is the same in the two-core run of
commit c905e1a. The dictionary rows' figures are those of `make test` on the
feature's RTL. The decompression latency rows give `make test` on the RTL of
release 1.3.3, where only their cycle counts changed. The synthesis, layout and gate-level figures name their
commits.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Compression throughput, word mode, 4 lanes, 512 corpus pages | at least 26 input bytes a cycle | 29.17 | `make test`, test `top_throughput` |
| Compression throughput, byte mode, 4 lanes, 512 corpus pages | at least 12 input bytes a cycle | 13.44 | `make test`, test `top_throughput` |
| Compression throughput as above, every queue bound to a PASID, no walk latency | at least 26 (word) and 12 (byte) input bytes a cycle | 29.17 and 13.44 | `make test`, test `top_pasid_throughput` |
| Decompression latency, 4 KB page at about half size, doorbell to completion B | at most 700 cycles | 641 (worst of 34 pages: 6 corpus pages at most 628, 2 built A pages at most 630, 8 built B pages at most 628, 4 built D pages of records at most 636, 2 built E pages of repeated words at most 637, and 12 built pages of short sequences at most 641: F 636, G 638, 636 and 636, H 638, H2 641) | `make test`, test `top_latency` |
| Decompression latency as above on a PASID queue, translation adding no cycles | at most 700 cycles | 642 (worst of 34 pages: corpus pages each the same as untagged, A pages at most 630, and on other draws B pages at most 629, D pages at most 633, E pages at most 637, pages of short sequences at most 642) | `make test`, test `top_pasid_latency` |
| Byte-mode size against the lz4 library's default compressor, 512 corpus pages | within 8% | 6.6% larger | `make test`, test `top_ratio` |
| Corrupted pages flagged, of 20,000 | at least 99.9% | 100% (20,000) | `make test`, test `top_detect` |
| Compression throughput, 4 lanes, 8 pages of 64 KB (each 16 consecutive corpus pages), word and byte mode | none of its own | 28.13 and 12.63 input bytes a cycle | `make test`, test `top_page64_throughput` |
| Decompression latency, one 64 KB page compressed to 32,053 bytes, doorbell to completion B | none of its own | 4,748 cycles | `make test`, test `top_page64_latency` |
| Byte-mode size against the lz4 library's default compressor, 16 pages of 64 KB | none of its own | 6.4% larger (515,658 against 484,831 bytes) | `make test`, test `top_page64_ratio` |
| Compression throughput with a cached 16 KB dictionary, 4 lanes, 512 corpus pages on one queue, byte and word mode | none of its own | 13.32 and 29.11 input bytes a cycle, no load (below the no-dictionary figures, see the known issues) | `make test`, test `top_dict_throughput_1` |
| Compression throughput as above, four queues with 16 KB dictionaries of their own | none of its own | 12.43 and 25.70 input bytes a cycle, with 12 and 11 loads | `make test`, test `top_dict_throughput_4` |
| Byte-mode size with a 16 KB dictionary, 512 corpus pages | none of its own | 4.0% smaller than without it (988,394 against 1,030,050 bytes), 8.96% larger than the lz4 library's dictionary compressor (907,095) | `make test`, test `top_dict_ratio` |
| Decompression latency, 4 KB page at about half size with a 16 KB dictionary, doorbell to completion B | none of its own | 634 cycles with the dictionary cached, 1,490 cold (worst of 6 pages) | `make test`, test `top_dict_latency` |
| Completion records written while records wait, one queue | at least one every 4 cycles (250 per 1,000) | 888 per 1,000 cycles | `make test`, test `top_cpl_rate` |
| Line coverage of `rtl/`, the ranked rows of CI in Verilator (target rows on fewer pages) | at least 90% | 98.8% (1,148 of 1,162 points), RTL of commit 6f4fec3; the whole list last reached 98.8% (1,119 of 1,133) at commit e2ae441 | `make ci` (coverage step), `make coverage COVERAGE_ALL=1` |
| Branch coverage of `rtl/`, the ranked rows of CI in Verilator (target rows on fewer pages) | at least 90% | 99.1% (1,512 of 1,526 points), RTL of commit 6f4fec3; the whole list last reached 99.2% (1,484 of 1,496) at commit e2ae441 | `make ci` (coverage step), `make coverage COVERAGE_ALL=1` |
| Cover points of the test plan | every bin hit or given a reason | 202 of 275 hit, 73 empty, each with a reason (ranked rows of CI, RTL of commit 6f4fec3) | `make ci` (coverage step) |
| Decompression stays in the page and the stated length, never idles 8 cycles in a row, ends within 4,240 cycles not spent waiting on memory (256-byte page, any input) | proof at a small size | proved without a depth bound (k-induction) | `make formal-ddecode`, `make formal-ddecode_time` |
| Exactly one completion per accepted descriptor (two queues, one lane of each kind, aborts, errors, watchdog), with the job's PASID handed to its lane and each record burst tagged with its queue's PASID | proof at a small size | proved without a depth bound, in two parts | `make formal-once`, `make formal-cpl_once` |
| Page buffer filled in whole lines from the compression lane's ports | proof | proved without a depth bound (k-induction) | `make formal-fill` |
| With dictionary jobs: page buffer filled in whole lines, dictionary reads only for the job that owns the load and inside its dictionary, dictionary and page beats in their own places, a loading slot never released | proof | proved without a depth bound (k-induction, depth 3) | `make formal-fill` (task `dict`) |
| Every read requester gets exactly the beats of its bursts, in order, with the last flag and job, from any memory that keeps the AXI4 burst rules | proof | proved without a depth bound (k-induction) | `make formal-rd_burst` |
| 16 KB and 64 KB compression jobs offered only to idle lanes, a reservation that follows the order of `doc/interface.rst` and leaves a lane of a big job once another lane holds 4 KB jobs, and no job ID offered to a lane that holds it (two queues, abstract lanes) | proof | proved without a depth bound (k-induction) | `make formal-disp` |
| A dictionary job offered only to a lane that holds its dictionary or holds no dictionary job, a load only on a lane with no dictionary job, and the reservation of a dictionary head (two queues, abstract lanes) | proof | proved without a depth bound (k-induction) | `make formal-disp` |
| Decompression with a 64-byte dictionary beside the 256-byte page stays in the page, the dictionary and the stated length | proof at a small size | proved without a depth bound (k-induction), every earlier bound and depth kept | `make formal-ddecode`, `make formal-ddecode_time` |
| CI wall time, `.ci/run` in a clean clone, 8 cores | about half an hour | 39 min 23 s and 12,315 CPU-s on six cores (`taskset -c 2-7`) beside the two-core run, every step passing (commit 6f4fec3) | `make ci` |
| CI wall time, `.ci/run` in a clean clone, 2 cores (`taskset -c 0,1`) | at most 90 minutes | missed: 95 min 25 s and 11,370 CPU-s, every step passing (commit 6f4fec3, beside the six-core run for its first 39 minutes); a second run alone on the same commit took 102 min 21 s and 12,217 CPU-s, every step passing | `make ci` |
| CI CPU time, `.ci/run` in a clean clone, 2 cores | at most 60% of the release 1.1 schedule's, on the same machine and day | missed: 80% on the release 1.1 rows (3,991 against 5,016 CPU-s, commits 7c09888 and 6aea93f side by side); 120% with the 64 KB rows (6,171 against 5,164 CPU-s, commit c905e1a) | `make ci` |
| Clock, ASAP7 slow corner, whole top, synthesis estimate | 2,353 ps with the 50 ps margin held back | met with 6 ps beyond the margin (commit f0934bb), latest path in the dispatcher (`iss_lane_r`); 1,859,608 cells, 622,641 µm², 1,132 macros, against 1,588,694 cells, 590,842 µm² and 1,132 macros in release 1.3.2 and 1,410,898 cells, 524,361 µm² and 1,068 macros in release 1.2 | `make synth` |
| Clock, ASAP7 slow corner, each unit alone, synthesis estimate | 2,353 ps with the 50 ps margin held back | met by all 30 units (commit c905e1a), the least by 5 ps beyond the margin (`tmc_dwrite`); after the dispatcher's change `tmc_sched` by 6 ps and `tmc_dispatch` by 55 ps (commit c648e08) | `make synth-units` |
| Layout at 2,353 ps of every child of `tmc_top`, 50 ps setup margin held back, minimum output delay -1% of the cycle | every net routed, no router DRC violation, no negative setup or hold slack at the slow (WC) and the fast (BC) corner | met by all six (`tmc_dlane` at commit f0934bb, the other five at commit eaf62fe): least setup 125 ps beyond the margin (`tmc_dlane`, WC), least hold 11 ps (`tmc_clane`, BC); `tmc_dlane` 125 and 32 ps at WC, 1,019 and 38 ps at BC | `make pnr-UNIT` for each unit, `make pnr-report` |
| Routed units equal to their RTL | proof | proved for all six (`tmc_dlane` at commit f0934bb, the other five at commit eaf62fe), macros compared at their pins | `make equiv-UNIT` for each unit |
| Clock, each unit that dictionaries changed, alone, synthesis estimate | 2,353 ps with the 50 ps margin held back | met by every one (commits 8e09fc8, 4d6a873, for `tmc_clane` dd6d944, and for `tmc_dcopy` and `tmc_dlane` 3606e76), the least by 3 ps (`tmc_cmf_hash`, `tmc_cmf_measure`), then 5 ps (`tmc_dlane`) and 8 ps (`tmc_dcopy`) | `make synth-units` |
| Clock, decompression parser and lane alone, synthesis estimate | 2,353 ps with the 50 ps margin held back | met, `tmc_dparse` by 51 ps beyond the margin (commit 330084e, the parser of the release) and `tmc_dlane` by 20 ps (commit f0934bb, the synthesis run of `make pnr-tmc_dlane`), against 17 and 6 ps at commit e2ae441 | `make build/synth/units-balanced/tmc_dparse/summary.txt`, `make pnr-tmc_dlane` |
| Synthesized top in the simulator | one top-level test passes; every control output known after reset from X | `gate-reset`, `gate-smoke` and `gate-top-latency` pass on the netlist of commit f0934bb, the latency row with the RTL's figures (worst 641 cycles of 34 pages); `gate-top-dict_basic` passed on the release 1.3 netlist | `make gate-reset`, `make gate-smoke`, `make gate-top-latency` |

Details of the test plan are in `doc/verification.rst`, of the proofs in
`doc/formal.rst`, and of synthesis and layout in `doc/implementation.rst`.

## Known issues

Each line is a missed target or a weakness found, with its reason. No
feature is unbuilt, and no data corruption or hang is known.

- The timing margins of the release are thin and move between builds. The
  whole top meets the held 50 ps margin with 6 ps to spare (`make synth`,
  commit f0934bb), and release 1.3 missed it by 9 ps on a dispatcher path
  (`rr_ptr_r` to `resv_hold_r`) whose RTL has not changed since, so the
  estimate moves by about 30 ps between builds of equal RTL. Its latest
  path now runs in the dispatcher (`iss_lane_r`), and at commit d984075 it
  ran in a compression lane's match finder (4 ps), neither of them changed.
  The decompression lane alone meets the margin by 20 ps and its parser by
  51 ps. The decompression lane misses setup at WC by 19 ps and hold by 5 ps
  with the placement density and hold margin of the other units (commit
  d984075), so it is placed at a density of 0.45 with a hold margin of 40
  ps, and then keeps 125 ps of setup and 32 ps of hold slack at WC (`make
  pnr-tmc_dlane`). The least hold slack of any unit is 11 ps, at a
  dictionary bank macro of the compression lane.
- The minimum output delay was corrected to -1% of the cycle in release
  1.3.1. Every output path starts at a register, so the layouts changed
  by at most a few cells, and the least hold slack at an output is 52 ps at
  BC. The hold figures of the layout records of earlier releases were
  judged against the old sign.
- The parser's extension steps cover one extension byte of each length. A
  literal run of 270 or more (two or more extension bytes) still pushes no
  chunk with its last extension byte, and a match extension byte of 255
  takes the match extension state as before. Such runs are rare in
  half-size pages.
- A failed decompression may write other bytes of its page than in release
  1.3, because a failing step pushes nothing of its literals and the
  faster parser meets the error earlier. `doc/interface.rst` leaves the
  page undefined on a failed job, and statuses, causes, sizes and CRCs are
  unchanged. No port shows the input position at a failure, so the tests
  check it only through the cause and the memory model's region check.
- The parser's assertions do not check that a pushed match starts and ends
  within the rules' limits (`a_made_within_room` checks the room only),
  that a marked slot holds a match whose offset reaches before the page, or
  that `op_r` and `room_r` are held on a failing step, and `a_progress`
  leaves out the offset state. Most of mutant rows M67 to M78 turn an equal
  into an unequal test, which any stream through the step kills, so they
  show that the steps are reached rather than their edges. The decompression
  lane testbench stops a job only at its cycle bound plus 1,024 cycles and
  prints the bound's slack without failing on it. The dictionary cases of
  the parser's unit testbench judge a stream by the lz4 library, which
  accepts a zero offset and a last match past N - 5, so those causes are
  tested with dictionaries only at the top level (`parse_ext`). The
  assertions of the third and fourth sequences (`a_ride_c`, `a_ride_d`)
  repeat the terms of the decision, so they show how a step was chosen
  rather than that its bounds suffice, which rests on the rule-10 and
  rule-11 checks of `a_ride_match_start` and `a_ride_short_of_end`. The
  order of the checks of a whole sequence of 15 to 31 literals is tested
  (unit cases, `parse_ext` and about 6 million fuzzed streams against the
  model at parser level, outside the test list), not asserted.
- Each latency row judges 34 pages, and its worst page (641 and 642
  cycles) leaves 58 cycles to the target. Over seeds 2 to 21 of both rows,
  whose memory delays and corpus pages follow the seed, the worst page took
  642 cycles (a page of far words), no corpus page more than 632 and no
  other built page more than 637. Byte mode's pages of short sequences at
  far offsets are the slowest kind: a stream made only of 4-byte far
  matches places 16 bytes a cycle with all four read ports busy, so the
  lane holds no cycle in reserve on them.
- The coverage rows of CI were not ranked again after the mend, so
  `dlane_short_fuzz` (about 330 s in the coverage build) and
  `dlane_short_rate` run there until a whole-list coverage run weighs them.
- The copy engine's replica flag (4 KB job) stays set after a 4 KB job,
  through a dictionary load and the start cycle of the next job. It steers
  only rows 1 and 2 of copy A, which hold no dictionary line, so no read or
  write changes, and the history asserts that the main port never reads
  those rows while the flag is set.
- The mutant script's `follow` moves a row whose text repeats in its file to
  the nearest copy of that text. Four parser rows (M69, M70, M79, M83) were
  placed by hand after the mend. M100 is killed only by an unknown value
  that four-state simulation shows, where it reads a window byte that no
  rider uses.
- CI misses its two-core limit of 90 minutes. The run of release 1.3.3
  took 95 min 25 s and 11,370 CPU-s on two cores, beside the six-core run
  for its first 39 minutes, and 102 min 21 s and 12,217 CPU-s alone on the
  same commit; that of
  release 1.3.2 took 60 min 45 s and 7,131 CPU-s (`doc/verification.rst`).
  The mended decompression lane is larger in its parser and copy engine:
  the decode proofs took about 1,800 CPU-s more (task `op` alone 12 to 20
  minutes), and every top-level row simulates eight such lanes, which
  lengthens the test and coverage steps (`parse_ext` 1,231 s in the
  coverage build against 762 CPU-s). No cut of that CPU time has been made
  yet, and a machine at two thirds of the day's speed would take the run
  past 120 minutes. Every top-level row builds the testbench again,
  because the simulator keeps no build of a testbench that loads a DPI-C
  library.
- The CI schedule misses its CPU-time limit of 60% of the release 1.1
  schedule. Held to two cores in clean clones on one day, it used 3,991
  CPU-s on the release 1.1 test list (commit 7c09888) against 5,016 for the
  release 1.1 schedule run beside it (commit 6aea93f), 80%. An earlier
  trial gave 59%, against a reference that ran on a fully loaded machine
  and took 9,506 CPU-s, which did not hold on a quieter one. With the
  64 KB rows the run used 6,171 CPU-s, 120% of the reference beside it, and
  took 52 min 5 s, within the 75 minutes allowed (commit c905e1a). The
  largest part left is the top-level coverage build in Verilator (603 s of
  wall time on two jobs), then the long rows in both simulators
  (`doc/verification.rst`).
- Throughput on 64 KB pages is below the 4 KB figure of its mode: 12.63
  input bytes a cycle in byte mode and 28.13 in word mode, against 13.44 and
  29.17 (`top_page64_throughput`, 8 pages). A 16 KB or 64 KB job needs an
  empty lane, so the read of the next page does not overlap the compression
  of the current one as the two 4 KB slots do. The same bytes as 16 KB pages
  give 11.78 and 25.50, so the 64 KB rate is above the 16 KB one. No target
  applies to 64 KB pages.
- The 64 KB latency (`top_page64_latency`) is measured on one page only.
- Two far reads of history copy A in one cycle always cost a cycle, even
  when their lines lie in different banks, because each far read takes a
  line of both banks. 4 KB and 16 KB jobs never read copy A beyond 16 KB, so
  their timing is unchanged.
- The dispatcher tells a lane with one 4 KB job from one with two by the
  lane's ready output, which relies on a compression lane being ready
  whenever it has a free page slot. Only the other half of that rule (never
  ready beside a 16 KB or 64 KB job) is asserted, in the dispatcher
  (`a_big_lane_not_ready`).
- The decompression proofs keep their 256-byte page, now with a 64-byte
  dictionary beside it, so the copy A rule, its wait, the page-size decode,
  the dictionary load, the window loaded from the dictionary and the copy A
  choice of dictionary reads are checked in simulation only. The proofs'
  page is a 4 KB job's, so the four far read ports are inside them, but no
  property names a port: that a marked match reads copy A's main port and
  that the replica ports read only the first 4 KB are checked by assertions
  in simulation, and a cover of one issue on all four ports did not finish
  within 10 minutes and is left out (the decode twin counts such issues).
  The longest decode task (`formal-ddecode`, task `op`) now takes 12 to 14
  minutes against about 4 before the mend. The fill
  proof takes 64 KB jobs at the compression lane's own sizes, and
  `formal-disp` gives 16 KB and 64 KB jobs only to idle lanes.
- A double-bit history error now reaches the lane's error report one cycle
  later than in release 1.1, because the copy engine registers the ECC flags
  of its gather stage. The order of an ECC error and a decode error of the
  same cycle could differ from release 1.1, and no test makes them meet.
- `page64_reserve` checks that a 16 KB head avoids the lane of a 64 KB job
  and starts within 4,096 cycles of its descriptor's return, and
  `page64_wdog` allows 1,280 cycles of memory wait beside the 524,288 cycles
  of the `WDOG_LIMIT` rule. Both bounds are the tests' own, because the
  specification gives the rule and not a figure. Neither row separates the
  one-job and two-job preferences of the reservation, which `sched_unit`
  and the dispatcher proof cover.
- `page64_far` allows its copy A streams one cycle a pair of sequences
  beyond the stream whose far reads lie below 16 KB, plus 32 cycles of the
  test's own, and asks no least cost of a wait. The timing of its stream at
  the top of the page is printed only.
- `page64_ecc` places its faults in either bank by the seed, but always on
  the lane that takes a lone job (compression lane 0, decompression lane 4),
  with no other traffic. `page64_reset` does not check that the jobs after
  each reset run on the lanes it names, and at its resets the other
  instance held only one open job on the seeds looked at. `page64_mix`
  checks `LANE_STATUS` but not which lanes its first jobs took.
- Which blocked queue gets the reservation (the first at or after the
  round-robin pointer) is checked by the dispatcher's `a_resv_queue` and a
  `sched_unit` case, but not by `make formal-disp`.
- The write engine's `a_aw_in_page` checks against 64 KB rather than the
  job's page, which the lane's `a_write_in_page` covers. The lane's
  `a_cycle_bound`
  counts the cycles in which the lane waits on writes after its segment
  queue has emptied, which the stated bound leaves out as memory wait, so
  it is stricter than the bound. It has not fired on such a wait.
- The compression lane's 64 KB jobs on the output limit use compressible
  pages, so the limit compare above 65,535 is reached only at the top level
  (`page64_edges`).
- The random rows with 64 KB jobs draw 14 and 6 pages of 64 KB (their
  figure lines in `make test`), and their
  corrupted streams are all of 4 KB pages. A valid 64 KB page cannot hold an
  offset above 65,524, because no match starts after `N - 12`, so offset
  65,535 is tested only in broken streams.
- The job slot keeps its own copy of the PASID (704 flip-flops in all),
  where a look-up of the queue's register would do, because the register
  cannot change while the queue holds a job. The write engine keeps the
  beat index in its per-ID tag queues, 72 entries of 12 bits, which made it
  about 40% larger. A shared store of 32 entries would be smaller.
- Where a read and a write of one job both fault, the status reported
  depends on which response arrives first, and the scoreboard accepts
  either, each with its own address. It predicts faults from the page
  tables as they stand when the job is posted.
- The testbench's check of every request's PASID finds the queue by the
  request's address within the request's own address space. A wrong PASID
  that lands on a buffer of another space at the same I/O address is found
  by the data and region checks (`pasid_spaces`), not by that assertion.
- The specification does not say which cycle a read of `STATUS.AXI_IDLE`
  reflects. `axi_idle` accepts the access phase or the cycle before it.
- `pasid_faults` and the other tests that unmap pages in the untagged space,
  which passes I/O addresses through, do not check that the page they unmap
  holds no ring or buffer of another job. `pasid_random` had two such faults
  of its own, found by seeds 41 and 42 and fixed; the others passed seeds 40
  to 42 besides their rows.
- A reset of one cycle that is released at a clock edge does not disable
  the assertions at that edge, so a FIFO's output stability assertion can
  fire if the FIFO held an entry in the reset. No test resets for one cycle
  in mid-traffic.
- The keep attribute that holds the compression lane's report copies apart
  also keeps about 28 constant flip-flops in each compression lane.
- The hash banks and the history copies use `fakeregfile_64x64` tiles,
  because a lone `fakeregfile_128x64` already gives router spacing faults at
  its pins. This costs 488 more macros and about 89,500 µm² (17% of the top).
- The macros' Liberty files give one operating point, so their timing is the
  same at the slow and the fast corner.
- The decompression bounds are proved on a 256-byte page only, where literal
  runs of 270 bytes or more always overrun the page, so the second literal
  extension byte is checked in simulation only, on 4 KB pages (`parse_pairs`,
  `parse_bounds`) and on 64 KB pages (`page64_lengths`). The proved
  cycle bound counts only cycles that do not wait on memory, and the job
  watchdog covers memory that never answers.
- Exactly one completion per accepted descriptor is proved in two parts that
  meet at the completion writer's input. The fetcher part, and the proof of
  the dispatcher's lane rules, assume the fetcher's own rule that it accepts
  a descriptor only into a free prefetch slot, which is checked in
  simulation only. The dispatcher proof drives two of the 16 queues, and its
  harness copies the lane wiring and report registers of `tmc_top` by hand.
  After a record write error, later records of that queue are written but
  not published, the one stated exception.
- A page-buffer fill assertion of the match finder fired once in a top-level
  drain run and has not been reproduced since. The sweeps of release 1.0
  (over 350 seeded runs of the drain, random, abort, reset, lane and
  fill-path tests and of the lane unit tests) and the 102 seeded runs of
  release 1.0.1 are listed in `doc/verification.rst` with the earlier ones.
  `make formal-fill` proves it unreachable from the compression lane's
  ports, `make formal-disp` proves the dispatcher's rules that proof assumes
  (16 KB and 64 KB jobs only to idle lanes, job IDs not held by the lane), and
  `make formal-rd_burst` proves its read rule for any memory that keeps the
  AXI4 burst rules. A memory model that returns one beat too many was seen to
  fire this assertion, and the testbench's burst checker now reports such a
  memory first. An X in four-state simulation and the parts each proof
  leaves to simulation remain possible causes. The cause of the one firing
  is not known.
- The decompression input buffer and the compression fill queue carry no
  protection. An error there is found only by the page CRC on decompression,
  or by verify mode.
- Records of different queues never share a burst, so with queues
  interleaved one record at a time the writer is limited to eight records per
  write round trip.
- Corrected words are not written back (no scrubbing), so a word with a
  single-bit error is corrected, counted in `CNT_ECC_CORR` and logged at every
  read (`doc/interface.rst`), and a second flip in it later becomes an
  uncorrectable error.
- `ram_1r1w` fails in Verilator only, because its check that a same-address
  read and write returns X cannot hold in two-state values. The simulator
  runs the check.
- The random mixed-traffic test rarely places a record in the cycle of a
  time-coalescing raise, so `top_irq` checks that rule directly.
- The testbench's AXI burst checker cannot tell two bursts of one ID answered
  out of order when their lengths are equal, because R carries no address,
  and a response that never arrives is caught only by the test's watchdog.
- `lane_mix` and `lane_stops` cannot show both page slots of one compression
  lane reporting within 4 cycles of each other, because no port shows a
  lane's report, and they test `TIMEOUT` only with every job of a wave
  timing out.
- The coverage step runs each of the four `detect` parts on 500 pages and
  `throughput` and `ratio` on 128 pages, and leaves out the `detect` total.
  The test step runs them in full. On release 1.0 the shorter rows reached
  one line point fewer than the full rows.
- With a cached dictionary, throughput is below the no-dictionary figure of
  its mode: 13.32 input bytes a cycle in byte mode and 29.11 in word mode on
  one queue, against 13.44 and 29.17 (`top_dict_throughput_1`, 512 pages).
  The row's pages differ from those of `top_throughput`. Without the flag
  the same pages give 13.59 and 29.11, so word mode loses nothing, and in
  byte mode the 2.0% more cycles follow the 3.3% more matches that the
  dictionary brings (207,461 against 200,832). Four queues with their own
  dictionaries give 12.43 and 25.70 (`top_dict_throughput_4`), with 12 and 11
  loads, at the start and after the first queue runs dry. Their lanes hold
  1.99 jobs on average against 2.11 without the flag, which the testbench
  reads as heads that wait for the lane of their own dictionary while
  another lane has a free slot. No target applies.
- A cold decompression reads the whole dictionary before its stream, so a
  4 KB half-size page with a cold 16 KB dictionary takes 1,496 cycles
  against 640 with the dictionary cached (`top_dict_latency`). The 16 KB
  load took 844 cycles for its 512 beats on an idle instance, against the
  80 + 512 of the plan's estimate. No target applies.
- Byte mode with a 16 KB dictionary writes 8.96% more than the lz4
  library's dictionary compressor on the same pages (988,394 against
  907,095 bytes, `top_dict_ratio`), against 6.9% more without a dictionary
  on those pages. Priming skips positions lost to bank conflicts, and no
  match crosses the dictionary's edges. No target applies.
- After a lane drops its dictionary, a new job of that queue waits until the
  lane holds no dictionary job, or takes the reservation, rather than
  sharing the reload of the jobs already there. `make formal-disp` drives two
  queues, tells the fetcher that every queue has a dictionary, so check 7 is
  left to `sched_unit` and `ctl_unit`, and has no property of the
  decompression lanes' tags.
- A compression job that needs a load waits until no page with the flag is
  in the lane's finder, and a job without the flag can pass it, so records
  of one lane can leave in another order than their hand-off (which the
  interface allows). A stop during priming waits for the pass to end, at
  most about 1,035 cycles, and any error of the loading job before priming
  ends drops the dictionary, a page read error included. The finder starts
  a priming pass only when it is idle, not when the scan of the page ahead
  ends.
- A dictionary match that starts before the page reads history copy A for
  all its chunks, also those that lie wholly in the page, so two such
  matches in a cycle wait where copy B could have served one. The copy
  engine's testbench counts 17,216 such waits on its dictionary pages
  instead of 17,147, and `top_latency` and `top_dict_latency` are
  unchanged.
- The control block forms a queue's dictionary drop pulse at the
  disable-and-idle transition from the job table's busy flags of the same
  cycle, a path across units that only the synthesis of the whole top times.
- Some dictionary rows rest on choices of their own: `dict_queues` requires
  no load once each queue has 16 records, `dict_verify` sets `WDOG_LIMIT`
  from the measured time of the job without dictionaries plus the 9,376
  cycles of the guidance, `dict_fault_stop` slows every read to 3,000
  cycles for its watchdog case, because the memory model has no latency per
  address, and `dict_fault_ecc` needs the second job's reads issued before
  the fault lands and fails if they are not. `dict_outcomes` makes each write, stream CRC and verify error on a job
  whose dictionary is cold, never on one whose dictionary is cached, and no
  row makes a dictionary job end `CRC_ERR` or a verified dictionary job end
  `WR_ERR`. `dict_pattern` predicts its loads for one job at a time on an
  idle instance. Bits 31:16 of `DICT_BASE_HI` are not tested, because `doc/interface.rst` does not say what they read or whether a write to them is refused.
- The fill proof's `dict` task assumes that the sequence encoder, which it
  replaces by free values, offers no output while the finder primes the
  dictionary table, and it checks where dictionary and page beats go at the
  fill queue's input, not at the buffer's write port. Its `bmc` task did not
  end within 400 s on the shipped lane and is not run. The race that its
  induction found (a pattern job released in the cycle a load starts for
  its slot) is fixed in commit dd6d944. The over-limit term of that fix
  never acts alone, because a page over its limit has always started
  encoding, so a mutant of that term would be equivalent.
- Mutant row M46 left the table, because the dispatcher line it changed was
  rewritten for the dictionary reservation.
- Mutant M01 survives its test. It is proved equivalent by eqy as the lane
  reads it (`make formal-m01`, about 30 minutes, outside CI), and M62 (the
  reset value of the copy engine's dictionary flag, which every job start
  loads before any stage reads it) by `make formal-m62` (about 9 minutes,
  outside CI). M80 (the reset value of the parser's input-left clip flag,
  read only after a start loads it) and M81 (an extension byte of 17 taken
  as a short run, which neither reader of the flag can tell) are proved by
  `make formal-m80` and `make formal-m81` (11 to 14 minutes each, outside
  CI). M05 and M10 are waived as equivalent by reasoning
  (`dv/mutants_units.txt`). The table holds 89 rows (M01 to M90 without
  M46), of which 83 are killed by their tests, all run on the release RTL
  in its CI run.
- The coverage step runs the rows that a ranking of the whole list keeps
  (`dv/coverage_skip.txt`), which was taken on the RTL of commit e2ae441.
  A point that later loses both of its kept rows is reported as missed
  until `make coverage COVERAGE_ALL=1` and `make coverage-rank` are run
  again.
