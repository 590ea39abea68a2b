module tmc_dcopy_tb;

  import tmc_pkg::*;
  import tmc_dlane_pkg::*;

  localparam int unsigned PAGES = 60;

  logic                       clk;
  logic                       rst_n;
  logic                       start;
  logic                       flush;
  logic  [        SIZE_W-1:0] page_size;
  logic                       dict;
  logic  [        SIZE_W-1:0] dict_bytes;
  logic                       ecc_dict;
  logic  [  SEGQ_COUNT_W-1:0] seg_count;
  dseg_t                      seg         [     SLOTS];
  logic  [  PUSH_COUNT_W-1:0] pop_count;
  logic  [WLINES_COUNT_W-1:0] line_free;
  logic                       replica;
  logic                       rd_en       [ FAR_READS];
  logic  [   BANK_ADDR_W-1:0] rd_even_addr[ FAR_READS];
  logic  [   BANK_ADDR_W-1:0] rd_odd_addr [ FAR_READS];
  logic  [        PAIR_W-1:0] rd_data     [ FAR_READS];
  logic  [    PAIR_WORDS-1:0] rd_single   [ FAR_READS];
  logic  [    PAIR_WORDS-1:0] rd_double   [ FAR_READS];
  logic                       line_valid;
  logic  [    LINE_IDX_W-1:0] line_idx;
  logic  [        LINE_W-1:0] line_data;
  logic  [        PAIR_W-1:0] line_pair;
  logic                       ecc_corr;
  logic                       ecc_err;
  logic                       blocked;
  logic                       idle;
  logic  [        SIZE_W-1:0] op;

  tmc_dcopy u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start       (start),
      .i_flush       (flush),
      .i_page_size   (page_size),
      .i_dict        (dict),
      .i_dict_bytes  (dict_bytes),
      .i_seg_count   (seg_count),
      .i_seg         (seg),
      .o_pop_count   (pop_count),
      .i_line_free   (line_free),
      .o_replica     (replica),
      .o_rd_en       (rd_en),
      .o_rd_even_addr(rd_even_addr),
      .o_rd_odd_addr (rd_odd_addr),
      .i_rd_data     (rd_data),
      .i_rd_single   (rd_single),
      .i_rd_double   (rd_double),
      .o_line_valid  (line_valid),
      .o_line_idx    (line_idx),
      .o_line_data   (line_data),
      .o_line_pair   (line_pair),
      .o_ecc_corr    (ecc_corr),
      .o_ecc_err     (ecc_err),
      .o_ecc_dict    (ecc_dict),
      .i_load_valid  (load_valid),
      .i_load_high   (load_high),
      .i_load_line   (load_line),
      .i_load_data   (load_data),
      .o_load_wr     (load_wr),
      .o_blocked     (blocked),
      .o_idle        (idle),
      .o_op          (op)
  );

  // dictionary beats into the copy engine, which writes their lines
  logic                  load_valid;
  logic                  load_high;
  logic [LINE_IDX_W-1:0] load_line;
  logic [    DATA_W-1:0] load_data;
  logic                  load_wr;

  tmc_dobuf u_obuf (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_wr_en       (line_valid || load_wr),
      .i_wr_line     (line_idx),
      .i_wr_pair     (line_pair),
      .i_replica     (replica),
      .i_rd_en       (rd_en),
      .i_rd_even_addr(rd_even_addr),
      .i_rd_odd_addr (rd_odd_addr),
      .o_rd_data     (rd_data),
      .o_rd_single   (rd_single),
      .o_rd_double   (rd_double)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned  errors;
  int unsigned  checks;
  int unsigned  corr_count;
  int unsigned  err_count;
  int unsigned  lines_seen;
  int unsigned  held_lines;
  int unsigned  drain_pct;
  int unsigned  cycles;
  int unsigned  combos        [      16];
  int unsigned  chains;
  int unsigned  copy_waits;
  int unsigned  swaps;
  bit           edge_run;
  int unsigned  edge_low;
  int unsigned  edge_carry;
  int unsigned  edge_waits;
  int unsigned  edge_swaps;
  bit           dict_err_seen;
  bit           count_kinds;
  int unsigned  kinds         [      27];
  int unsigned  own_chains;
  int unsigned  port_corr     [ FAR_READS];
  int unsigned  port_err      [ FAR_READS];
  int unsigned  port_reads    [ FAR_READS];

  byte unsigned ref_page      [PAGE_64K];
  byte unsigned ref_dict      [DICT_MAX];
  dseg_t        queue         [       $];

  // the testbench stands in for the segment queue
  // heads are presented from the falling edge, after the pops of the rising one
  always @(negedge clk) begin
    seg_count = (queue.size() > 16) ? SEGQ_COUNT_W'(16) : SEGQ_COUNT_W'(queue.size());
    for (int s = 0; s < SLOTS; s++) begin
      seg[s] = (s < queue.size()) ? queue[s] : '0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < int'(pop_count); s++) begin
        void'(queue.pop_front());
      end
    end
  end

  // segment mixes seen by the layout, by match flags of four slots
  always @(posedge clk) begin
    if (rst_n && u_dut.issue) begin
      int unsigned mix;
      int unsigned intra;
      mix   = 0;
      intra = 0;
      for (int s = 0; s < SLOTS; s++) begin
        if (u_dut.lay[s].valid) begin
          mix |= (u_dut.lay[s].is_match ? 1 : 0) << s;
        end
      end
      if (u_dut.lay[3].valid) begin
        combos[mix]++;
      end
      for (int s = 1; s < SLOTS; s++) begin
        if (u_dut.lay[s].valid && u_dut.lay[s].is_match && u_dut.lay[s].offset <= 16'(u_dut.lay[s].kstart)
            && u_dut.lay[s].offset < 16'(COPY_BYTES)) begin
          intra++;
        end
      end
      if (intra >= 3) begin
        chains++;
      end
    end
  end

  // far reads of a 64 KB page: waits for copy A, and swaps that send the
  // first far read to copy B
  always @(posedge clk) begin
    if (rst_n && u_dut.issue) begin
      if (u_dut.copy_wait) begin
        copy_waits++;
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (u_dut.lay[s].valid && u_dut.lay[s].far_match && !u_dut.far_second[s]
            && u_dut.lay[s].port == FAR_READ_W'(READ_B)) begin
          swaps++;
        end
      end
    end
  end

  // Far reads whose line pair ends next to 16 KB, where copy B stops. The
  // layout forms op + 64 - offset first and adds the slot's place in the
  // cycle as a carry, so a pair that crosses 16 KB only by that place is
  // counted on its own.
  always @(posedge clk) begin
    if (rst_n && edge_run && u_dut.issue) begin
      int unsigned pair_end;
      int unsigned far_seen;
      bit          first_edge;
      far_seen   = 0;
      first_edge = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        if (u_dut.lay[s].valid && u_dut.lay[s].far_match) begin
          pair_end = int'(u_dut.op_r) + int'(u_dut.lay[s].kstart) + LINE_BYTES
                   - int'(u_dut.lay[s].offset);
          if (pair_end >= PAGE_16K - 8 && pair_end < PAGE_16K
              && u_dut.lay[s].port == FAR_READ_W'(READ_B)) begin
            edge_low++;
          end
          if (pair_end >= PAGE_16K && pair_end - int'(u_dut.lay[s].kstart) < PAGE_16K) begin
            edge_carry++;
          end
          if (far_seen == 0 && pair_end >= PAGE_16K - 16 && pair_end < PAGE_16K
              && u_dut.lay[s].port == FAR_READ_W'(READ_B)) begin
            edge_swaps++;
          end
          if (far_seen == 0 && pair_end >= PAGE_16K && pair_end < PAGE_16K + 16) begin
            first_edge = 1'b1;
          end
          far_seen++;
        end
      end
      if (u_dut.copy_wait && first_edge) begin
        edge_waits++;
      end
    end
  end

  // Pieces of the first three slots by kind (literals only, literals and a
  // match, match only), and short offsets that reach a slot's own literals.
  always @(posedge clk) begin
    if (rst_n && count_kinds && u_dut.issue) begin
      int unsigned mix;
      mix = 0;
      for (int s = 2; s >= 0; s--) begin
        int unsigned kind;
        if (!u_dut.lay[s].is_match || u_dut.lay[s].mstart >= u_dut.lay[s].kstart + u_dut.lay[s].count) begin
          kind = 0;
        end else if (u_dut.lay[s].mstart > u_dut.lay[s].kstart) begin
          kind = 1;
        end else begin
          kind = 2;
        end
        mix = 3 * mix + kind;
      end
      if (u_dut.lay[2].valid) begin
        kinds[mix]++;
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (u_dut.lay[s].valid && u_dut.lay[s].is_match && u_dut.lay[s].offset < 16'(COPY_BYTES)
            && u_dut.lay[s].mstart > u_dut.lay[s].kstart
            && u_dut.lay[s].offset <= 16'(u_dut.lay[s].mstart - u_dut.lay[s].kstart)) begin
          own_chains++;
        end
      end
    end
  end

  // history errors by read port, on the words each cycle uses
  always @(posedge clk) begin
    if (rst_n && u_dut.s2_check_r) begin
      for (int p = 0; p < FAR_READS; p++) begin
        if (u_dut.s2_used_r[p] != '0) port_reads[p]++;
        if ((rd_single[p] & u_dut.s2_used_r[p]) != '0) port_corr[p]++;
        if ((rd_double[p] & u_dut.s2_used_r[p]) != '0) port_err[p]++;
      end
    end
  end

  // lines leave through a write side that drains at random
  always @(posedge clk) begin
    if (!rst_n || start) begin
      held_lines <= 0;
    end else begin
      int unsigned next;
      next = held_lines;
      if (line_valid) begin
        lines_seen++;
        checks++;
        // data behind an uncorrectable error is not checked
        for (int b = 0; b < LINE_BYTES && err_count == 0; b++) begin
          if (line_data[8*b+:8] != ref_page[64*int'(line_idx)+b]) begin
            errors++;
            $error("line %0d byte %0d is %h, expected %h", line_idx, b, line_data[8*b+:8],
                   ref_page[64*int'(line_idx)+b]);
            break;
          end
        end
        next++;
        if (next > WLINES) begin
          errors++;
          $error("line written without room");
        end
      end
      if (next != 0 && $urandom_range(99) < drain_pct) begin
        next--;
      end
      held_lines <= next;
    end
  end

  assign line_free = WLINES_COUNT_W'(WLINES - held_lines);

  always @(posedge clk) begin
    if (rst_n && ecc_corr) corr_count++;
    if (rst_n && ecc_err) err_count++;
    if (rst_n && ecc_dict) dict_err_seen = 1'b1;
  end

  function automatic dseg_t lit(input int unsigned count, input int unsigned at);
    dseg_t s;
    s = '0;
    s.len = SIZE_W'(count);
    s.lits = LIT_COUNT_W'(count);
    for (int i = 0; i < int'(count); i++) begin
      s.data[8*i+:8] = byte'($urandom_range(255));
      ref_page[at+i] = s.data[8*i+:8];
    end
    return s;
  endfunction

  function automatic dseg_t match(input int unsigned offset, input int unsigned count,
                                  input int unsigned at);
    dseg_t s;
    s = '0;
    s.is_match = 1'b1;
    s.far_match = (offset > WINDOW_BYTES);
    s.before_page = (offset > at);
    s.len = SIZE_W'(count);
    s.offset = OFFSET_W'(offset);
    for (int i = 0; i < int'(count); i++) begin
      int from;
      from = int'(at) + i - int'(offset);
      ref_page[at+i] = (from >= 0) ? ref_page[from] : ref_dict[int'(dict_bytes)+from];
    end
    return s;
  endfunction

  // a segment of literals followed by a match that starts behind them
  function automatic dseg_t combined(input int unsigned lits, input int unsigned offset,
                                     input int unsigned count, input int unsigned at);
    dseg_t s;
    s = '0;
    s.is_match = 1'b1;
    s.far_match = (offset > WINDOW_BYTES);
    s.before_page = (offset > at + lits);
    s.lits = LIT_COUNT_W'(lits);
    s.len = SIZE_W'(lits + count);
    s.offset = OFFSET_W'(offset);
    for (int i = 0; i < int'(lits); i++) begin
      s.data[8*i+:8] = byte'($urandom_range(255));
      ref_page[at+i] = s.data[8*i+:8];
    end
    for (int i = 0; i < int'(count); i++) begin
      int from;
      from = int'(at + lits) + i - int'(offset);
      ref_page[at+lits+i] = (from >= 0) ? ref_page[from] : ref_dict[int'(dict_bytes)+from];
    end
    return s;
  endfunction

  // A dictionary of the given size written to the top of copy A, with the
  // lines below it left holding other bytes.
  task automatic load_dict(input int unsigned dsize);
    for (int i = 0; i < int'(dsize); i++) ref_dict[i] = byte'($urandom_range(255));
    for (int beat = 0; beat < int'(dsize) / BEAT_BYTES; beat++) begin
      @(negedge clk);
      load_valid = 1'b1;
      load_high  = beat[0];
      load_line  = LINE_IDX_W'(1024 - int'(dsize) / LINE_BYTES + beat / 2);
      for (int b = 0; b < BEAT_BYTES; b++) load_data[8*b+:8] = ref_dict[BEAT_BYTES*beat+b];
    end
    @(negedge clk);
    load_valid = 1'b0;
    @(negedge clk);
  endtask

  // Segments of a dictionary page. A run of short literals up to a
  // position below 16 comes first, then a match from the dictionary that
  // runs into the page, and the rest reaches the dictionary at random.
  task automatic make_dict_segments(input int unsigned size, input int unsigned at_first,
                                    input int unsigned offset_first);
    int unsigned at;
    int unsigned dsize;
    int unsigned first;
    dsize = int'(dict_bytes);
    queue.delete();
    at = 0;
    while (at < at_first) begin
      int unsigned count;
      count = $urandom_range(1, at_first - at);
      queue.push_back(lit(count, at));
      at += count;
    end
    first = offset_first - at + $urandom_range(1, 40);
    if (first > size - at) first = size - at;
    queue.push_back(match(offset_first, first, at));
    at += queue[$].len;
    while (at < size) begin
      int unsigned count;
      int unsigned offset;
      count = $urandom_range(1, 20);
      if (count > size - at) count = size - at;
      if ($urandom_range(2) == 0) begin
        queue.push_back(lit((count > LIT_BYTES) ? LIT_BYTES : count, at));
      end else begin
        case ($urandom_range(
            3
        ))
          0: offset = $urandom_range(1, 16);
          1: offset = $urandom_range(100, 200);
          2: offset = at + dsize - $urandom_range(0, 300);
          default: offset = $urandom_range(129, at + dsize);
        endcase
        if (offset > at + dsize) offset = at + dsize;
        if (offset == 0) offset = 1;
        queue.push_back(match(offset, count, at));
      end
      at += queue[$].len;
    end
  endtask

  task automatic run_dict_page(input int unsigned size, input int unsigned at_first,
                               input int unsigned offset_first);
    int unsigned wait_cycles;
    make_dict_segments(size, at_first, offset_first);
    lines_seen = 0;
    page_size = SIZE_W'(size);
    dict = 1'b1;
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    wait_cycles = 0;
    while (!(queue.size() == 0 && idle && op == SIZE_W'(size))) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 4 * size + 100) begin
        errors++;
        $error("dictionary page did not finish, op %0d", op);
        break;
      end
    end
    dict = 1'b0;
    checks++;
    if (lines_seen != size / LINE_BYTES) begin
      errors++;
      $error("%0d lines for a dictionary page of %0d", lines_seen, size);
    end
  endtask

  task automatic dictionary_tests();
    int unsigned offsets[22] = '{
        1,
        2,
        3,
        4,
        5,
        6,
        7,
        8,
        9,
        10,
        11,
        12,
        13,
        14,
        15,
        16,
        17,
        64,
        128,
        129,
        200,
        3000
    };
    int unsigned dicts[3] = '{64, DICT_MAX, 2048};
    // lines are checked only while no uncorrectable error has been seen
    err_count = 0;
    corr_count = 0;
    copy_waits = 0;
    swaps = 0;
    foreach (dicts[d]) begin
      dict_bytes = SIZE_W'(dicts[d]);
      load_dict(dicts[d]);
      for (int at = 0; at < 16; at++) begin
        foreach (offsets[o]) begin
          if (offsets[o] > at && offsets[o] <= at + dicts[d]) begin
            drain_pct = (o % 4 == 3) ? 20 : 100;
            run_dict_page(PAGE_4K, at, offsets[o]);
          end
        end
      end
      run_dict_page(PAGE_16K, 0, dicts[d]);
      run_dict_page(PAGE_16K, 7, (dicts[d] < 2000) ? dicts[d] : 2000);
    end
    drain_pct = 100;
    $display("dictionary pages: %0d waits for copy A, %0d first far reads on copy B", copy_waits,
             swaps);
    checks++;
    if (copy_waits == 0 || swaps == 0) begin
      errors++;
      $error("dictionary reads never met on copy A or never swapped");
    end

    // a double-bit error in the dictionary's last line, found by the window load
    err_count = 0;
    flip_line(1023, 2);
    dict_bytes = SIZE_W'(DICT_MAX);
    queue.delete();
    queue.push_back(lit(16, 0));
    dict = 1'b1;
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    repeat (8) @(negedge clk);
    checks++;
    if (err_count == 0 || !dict_err_seen) begin
      errors++;
      $error("double-bit error in the window load: %0d reports, dictionary %0d", err_count,
             dict_err_seen);
    end
    dict  = 1'b0;
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    dict_bytes = '0;
  endtask

  // random segments covering the page exactly, with every slot mix, short
  // runs of short offsets, offsets around the copy width and the window, and
  // far ones
  task automatic make_segments(input int unsigned size, input int unsigned style);
    int unsigned at;
    queue.delete();
    at = 0;
    while (at < size) begin
      int unsigned left;
      int unsigned count;
      int unsigned offset;
      left = size - at;
      if (at == 0 || $urandom_range(1) == 0) begin
        count = (style == 1) ? $urandom_range(1, 3) : $urandom_range(1, 16);
        if (count > left) count = left;
        queue.push_back(lit(count, at));
      end else begin
        case ($urandom_range(
            5
        ))
          0: offset = $urandom_range(1, 16);
          1: offset = $urandom_range(1, 4);
          2: offset = $urandom_range(120, 136);
          3: offset = $urandom_range(17, 127);
          4: offset = $urandom_range(129, 400);
          default: offset = $urandom_range(1, at);
        endcase
        if (style == 2 && offset <= 128) offset = $urandom_range(129, 1024);
        if (style == 3) begin
          case ($urandom_range(
              3
          ))
            0: offset = $urandom_range(129, 65535);
            1: offset = at - $urandom_range(0, 200);
            2: offset = $urandom_range(16300, 16500);
            default: offset = $urandom_range(129, 4000);
          endcase
        end
        if (offset > at) offset = at;
        // a draw of at minus at leaves no valid offset
        if (offset == 0) offset = 1;
        case ($urandom_range(
            3
        ))
          0: count = $urandom_range(1, 4);
          1: count = $urandom_range(4, 20);
          2: count = $urandom_range(1, 7);
          default: count = $urandom_range(20, 300);
        endcase
        if (style == 1) count = $urandom_range(1, 4);
        if (style == 3 && $urandom_range(1) == 0) count = $urandom_range(1, 8);
        if (count > left) count = left;
        queue.push_back(match(offset, count, at));
      end
      at += count;
    end
  endtask

  task automatic run_page(input int unsigned size, input int unsigned style);
    int unsigned wait_cycles;
    make_segments(size, style);
    lines_seen = 0;
    page_size  = SIZE_W'(size);
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    wait_cycles = 0;
    while (!(queue.size() == 0 && idle && op == SIZE_W'(size))) begin
      @(negedge clk);
      wait_cycles++;
      cycles++;
      if (wait_cycles > 4 * size + 100) begin
        errors++;
        $error("page did not finish, op %0d", op);
        break;
      end
    end
    checks++;
    if (lines_seen != size / LINE_BYTES) begin
      errors++;
      $error("%0d lines for a page of %0d", lines_seen, size);
    end
  endtask

  // Bits are flipped in the output buffer's macros, one flipper each, because
  // a task cannot pick a generate block by a variable.
  localparam int unsigned MACRO_W = 64;
  localparam int unsigned MACRO_D = 64;
  localparam int unsigned MACRO_COLUMNS = (BANK_W + MACRO_W - 1) / MACRO_W;

  int unsigned flip_copy;
  int unsigned flip_bank;
  int unsigned flip_row;
  int unsigned flip_bit;
  event        flip_now;

  // copy A is one RAM per macro row, copy B one RAM of two rows
  for (genvar bank = 0; bank < 2; bank++) begin : g_flip_bank
    for (genvar column = 0; column < MACRO_COLUMNS; column++) begin : g_flip_column
      for (genvar row = 0; row < BANK_DEPTH / MACRO_D; row++) begin : g_flip_a
        always @(flip_now) begin
          if ((flip_copy == FAR_COPIES || flip_copy == COPY_A) && flip_bank == bank
              && flip_row / MACRO_D == row && flip_bit / MACRO_W == column) begin
            u_obuf.g_bank_a[bank].g_row[row].u_ram.g_macro.g_row[0].g_column[column].g_rf64x64.u_macro.mem_r[flip_row%MACRO_D][flip_bit%MACRO_W] ^= 1'b1;
          end
        end
      end

      for (genvar row = 0; row < BANK_B_DEPTH / MACRO_D; row++) begin : g_flip_b
        always @(flip_now) begin
          if ((flip_copy == FAR_COPIES || flip_copy == COPY_B) && flip_bank == bank
              && flip_row / MACRO_D == row && flip_bit / MACRO_W == column) begin
            u_obuf.g_bank_b[bank].u_ram.g_macro.g_row[row].g_column[column].g_rf64x64.u_macro.mem_r[flip_row%MACRO_D][flip_bit%MACRO_W] ^= 1'b1;
          end
        end
      end
    end
  end

  // flip bits of a written line in every copy, for the next reads to find
  task automatic flip_line(input int unsigned line, input int unsigned flips);
    for (int word = 0; word < LINE_WORDS; word++) begin
      for (int f = 0; f < int'(flips); f++) begin
        flip_copy = FAR_COPIES;
        flip_bank = line % 2;
        flip_row  = line / 2;
        flip_bit  = ECC_CODE_W * word + 5 + 11 * f;
        ->flip_now;
        #0;
      end
    end
  endtask

  // the same in the replica rows of copy A, which hold a 4 KB page again
  task automatic flip_replicas(input int unsigned line, input int unsigned flips);
    for (int row = 1; row <= int'(REPLICA_ROWS); row++) begin
      for (int word = 0; word < LINE_WORDS; word++) begin
        for (int f = 0; f < int'(flips); f++) begin
          flip_copy = COPY_A;
          flip_bank = line % 2;
          flip_row  = line / 2 + MACRO_D * row;
          flip_bit  = ECC_CODE_W * word + 5 + 11 * f;
          ->flip_now;
          #0;
        end
      end
    end
  endtask

  // a page whose second half copies its first from far away, with the first
  // half's lines damaged before they are read
  task automatic ecc_page(input int unsigned flips);
    int unsigned half;
    half = PAGE_4K / 2;
    queue.delete();
    for (int at = 0; at < int'(half); at += 16) queue.push_back(lit(16, at));
    page_size  = SIZE_W'(PAGE_4K);
    lines_seen = 0;
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    while (!(queue.size() == 0 && idle)) @(negedge clk);
    for (int line = 0; line < int'(half / LINE_BYTES); line++) flip_line(line, flips);
    queue.push_back(match(half, half, half));
    while (!(queue.size() == 0 && idle) && err_count == 0) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  // A 64 KB page of short far pairs beyond 20 KB. Each pair reads from above
  // or below 16 KB in all four mixes, so two reads meet on copy A, and a
  // first read below 16 KB gives copy A to the second. The page ends with a
  // match at offset 65,535.
  task automatic pair_page();
    int unsigned at;
    queue.delete();
    at = 0;
    while (at < 20480) begin
      queue.push_back(lit(16, at));
      at += 16;
    end
    while (at < PAGE_64K - 64) begin
      int unsigned mix;
      int unsigned offset;
      mix = $urandom_range(3);
      for (int half = 0; half < 2; half++) begin
        bit high;
        high = (half == 0) ? mix[0] : mix[1];
        queue.push_back(lit($urandom_range(1, 2), at));
        at += queue[$].len;
        offset = high ? $urandom_range(129, at - PAGE_16K) : at - $urandom_range(0, PAGE_16K - 200);
        queue.push_back(match(offset, $urandom_range(4, 6), at));
        at += queue[$].len;
      end
    end
    while (at < PAGE_64K - 1) begin
      int unsigned count;
      count = (PAGE_64K - 1 - at > 16) ? 16 : PAGE_64K - 1 - at;
      queue.push_back(lit(count, at));
      at += count;
    end
    queue.push_back(match(PAGE_64K - 1, 1, at));
    page_size  = SIZE_W'(PAGE_64K);
    lines_seen = 0;
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    while (!(queue.size() == 0 && idle && op == SIZE_W'(PAGE_64K))) @(negedge clk);
    checks++;
    if (lines_seen != PAGE_64K / LINE_BYTES) begin
      errors++;
      $error("%0d lines for the pair page", lines_seen);
    end
  endtask

  // A 64 KB page of short far pairs whose line pairs end within 12 bytes of
  // 16 KB, from 16.5 KB of output on, so every mix of reads just below and
  // just above the end of copy B meets in one cycle.
  task automatic edge_page();
    int unsigned at;
    int unsigned wait_cycles;
    queue.delete();
    at = 0;
    while (at < 16512) begin
      queue.push_back(lit(16, at));
      at += 16;
    end
    for (int group = 0; group < 600; group++) begin
      for (int half = 0; half < 2; half++) begin
        int unsigned pair_end;
        queue.push_back(lit($urandom_range(1, (half == 0) ? 4 : 2), at));
        at += queue[$].len;
        pair_end = PAGE_16K - 12 + $urandom_range(24);
        queue.push_back(match(at + LINE_BYTES - pair_end, $urandom_range(4, 5), at));
        at += queue[$].len;
      end
    end
    while (at < PAGE_64K) begin
      queue.push_back(lit((PAGE_64K - at > 16) ? 16 : PAGE_64K - at, at));
      at += queue[$].len;
    end
    page_size  = SIZE_W'(PAGE_64K);
    lines_seen = 0;
    edge_run   = 1'b1;
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    wait_cycles = 0;
    while (!(queue.size() == 0 && idle && op == SIZE_W'(PAGE_64K))) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 4 * PAGE_64K) begin
        errors++;
        $error("edge page did not finish, op %0d", op);
        break;
      end
    end
    edge_run = 1'b0;
    checks++;
    if (lines_seen != PAGE_64K / LINE_BYTES) begin
      errors++;
      $error("%0d lines for the edge page", lines_seen);
    end
  endtask

  // copy A damaged above 16 KB, read back from a 64 KB page
  task automatic ecc_page_64k(input int unsigned flips);
    int unsigned fill;
    fill = 40960;
    queue.delete();
    for (int at = 0; at < int'(fill); at += 16) queue.push_back(lit(16, at));
    page_size  = SIZE_W'(PAGE_64K);
    lines_seen = 0;
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    while (!(queue.size() == 0 && idle)) @(negedge clk);
    for (int line = 512; line < 544; line++) flip_line(line, flips);
    queue.push_back(match(fill - 32768, 2048, fill));
    while (!(queue.size() == 0 && idle) && err_count == 0) @(negedge clk);
    repeat (4) @(negedge clk);
    // the page is left short, so the job is flushed before the next one
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
  endtask

  // Random pages of combined segments: 0 to 16 literals and a match of 4 to
  // 300 bytes, between literal-only segments, at short, window and far
  // offsets.
  task automatic make_combined(input int unsigned size);
    int unsigned at;
    queue.delete();
    at = 0;
    while (at < size) begin
      int unsigned left;
      int unsigned lits;
      int unsigned count;
      int unsigned offset;
      left = size - at;
      lits = ($urandom_range(3) == 0) ? $urandom_range(0, 16) : $urandom_range(0, 3);
      if ($urandom_range(5) == 0 || at + lits == 0 || lits + 4 > left) begin
        count = (left > LIT_BYTES) ? $urandom_range(1, LIT_BYTES) : left;
        queue.push_back(lit(count, at));
        at += count;
        continue;
      end
      case ($urandom_range(
          6
      ))
        0: offset = $urandom_range(1, 15);
        1: offset = $urandom_range(1, lits + 1);
        2: offset = $urandom_range(14, 18);
        3: offset = $urandom_range(120, 136);
        4: offset = $urandom_range(17, 127);
        5: offset = $urandom_range(129, 4000);
        default: offset = $urandom_range(129, 65535);
      endcase
      if (offset > at + lits) offset = at + lits;
      case ($urandom_range(
          2
      ))
        0: count = $urandom_range(4, 6);
        1: count = $urandom_range(4, 20);
        default: count = $urandom_range(4, 300);
      endcase
      if (lits + count > left) count = left - lits;
      queue.push_back(combined(lits, offset, count, at));
      at += lits + count;
    end
  endtask

  task automatic run_segments(input int unsigned size, output int unsigned wait_cycles);
    lines_seen = 0;
    page_size  = SIZE_W'(size);
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    wait_cycles = 0;
    while (!(queue.size() == 0 && idle && op == SIZE_W'(size))) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 4 * size + 100) begin
        errors++;
        $error("page did not finish, op %0d", op);
        break;
      end
    end
    checks++;
    if (lines_seen != size / LINE_BYTES) begin
      errors++;
      $error("%0d lines for a page of %0d", lines_seen, size);
    end
  endtask

  // 4 KB rate pages of short sequences after 16 literals: 4-byte far
  // matches whose sources sweep every line, 1 literal and a 4-byte match,
  // and 0 and 1 or 0 and 2 literals in turn with 4-byte matches
  task automatic make_rate(input int unsigned style);
    int unsigned at;
    int unsigned n;
    queue.delete();
    queue.push_back(lit(16, 0));
    at = 16;
    n  = 0;
    while (at < PAGE_4K) begin
      int unsigned lits;
      int unsigned offset;
      int unsigned left;
      left = PAGE_4K - at;
      case (style)
        0: lits = 0;
        1: lits = 1;
        2: lits = n % 2;
        default: lits = 2 * (n % 2);
      endcase
      if (lits + 4 > left) begin
        queue.push_back(lit(left, at));
        break;
      end
      if (style == 0) begin
        if (at + lits < 400) begin
          offset = $urandom_range(129, 4000);
        end else if (n % 2 == 0) begin
          offset = at + lits - (n * 37) % (at + lits - 129);
        end else begin
          offset = $urandom_range(129, 4000);
        end
      end else begin
        offset = $urandom_range(1) ? $urandom_range(129, 4000) : $urandom_range(4, 128);
      end
      if (offset > at + lits) offset = at + lits;
      queue.push_back(combined(lits, offset, 4, at));
      at += lits + 4;
      n++;
    end
  endtask

  // Every page line is read back through the replica ports with one or two
  // flipped bits per word in each row and copy that holds it.
  task automatic ecc_ports(input int unsigned flips);
    int unsigned half;
    int unsigned at;
    int unsigned wait_cycles;
    half = PAGE_4K / 2;
    queue.delete();
    for (at = 0; at < half; at += 16) queue.push_back(lit(16, at));
    page_size  = SIZE_W'(PAGE_4K);
    lines_seen = 0;
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    while (!(queue.size() == 0 && idle)) @(negedge clk);
    for (int line = 0; line < int'(half / LINE_BYTES); line++) begin
      flip_line(line, flips);
      flip_replicas(line, flips);
    end
    at = half;
    while (at + 4 <= PAGE_4K) begin
      queue.push_back(combined(0, at - $urandom_range(0, half - 16), 4, at));
      at += 4;
    end
    wait_cycles = 0;
    while (!(queue.size() == 0 && idle) && wait_cycles < PAGE_4K) begin
      @(negedge clk);
      wait_cycles++;
    end
    repeat (4) @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
  endtask

  // Cycles of an ideal layout that takes four segments or 16 bytes a cycle,
  // whichever ends first. Far reads never hold it up.
  function automatic int unsigned layout_cycles();
    int unsigned cycles_needed;
    int unsigned head;
    int unsigned rem;
    cycles_needed = 0;
    head = 0;
    rem = (queue.size() > 0) ? int'(queue[0].len) : 0;
    while (head < queue.size()) begin
      int unsigned room;
      int unsigned slot;
      room = COPY_BYTES;
      slot = 0;
      while (room > 0 && slot < SLOTS && head < queue.size()) begin
        if (rem <= room) begin
          room -= rem;
          head++;
          rem = (head < queue.size()) ? int'(queue[head].len) : 0;
        end else begin
          rem -= room;
          room = 0;
        end
        slot++;
      end
      cycles_needed++;
    end
    return cycles_needed;
  endfunction

  // combined segments, rate pages, errors on every port
  task automatic combined_tests();
    // The ideal layout's cycles (256 when four segments always hold 16
    // bytes), and the start cycle with the four stages behind layout.
    localparam int unsigned RATE_FILL = 6;
    int unsigned used;
    int unsigned ideal;
    string names[4] = '{"4-byte far matches", "1 + 4", "0 + 4 and 1 + 4", "0 + 4 and 2 + 4"};
    foreach (kinds[i]) kinds[i] = 0;
    own_chains = 0;
    chains = 0;
    err_count = 0;
    corr_count = 0;
    count_kinds = 1'b1;
    for (int n = 0; n < 24; n++) begin
      int unsigned size;
      size = (n % 8 == 7) ? PAGE_64K : (n % 4 == 3) ? PAGE_16K : PAGE_4K;
      drain_pct = (n % 3 == 2) ? 15 : 100;
      make_combined(size);
      run_segments(size, used);
    end
    count_kinds = 1'b0;
    foreach (kinds[i]) begin
      checks++;
      if (kinds[i] == 0) begin
        errors++;
        $error("piece mix %0d of the first three slots never seen", i);
      end
    end
    checks++;
    if (own_chains == 0) begin
      errors++;
      $error("short offsets into own literals %0d, chained hops %0d", own_chains, chains);
    end
    $display("combined pages: %0d short offsets into own literals, %0d cycles with three chained hops",
             own_chains, chains);

    drain_pct = 100;
    for (int style = 0; style < 4; style++) begin
      foreach (port_reads[p]) port_reads[p] = 0;
      make_rate(style);
      ideal = layout_cycles();
      run_segments(PAGE_4K, used);
      $display("rate page, %s: %0d cycles for 4096 bytes (ideal layout %0d), reads by port %0d %0d %0d %0d",
               names[style], used, ideal, port_reads[0], port_reads[1], port_reads[2], port_reads[3]);
      checks++;
      if (used > ideal + RATE_FILL) begin
        errors++;
        $error("rate page %s took %0d cycles, ideal layout %0d", names[style], used, ideal);
      end
    end

    foreach (port_corr[p]) port_corr[p] = 0;
    foreach (port_err[p]) port_err[p] = 0;
    corr_count = 0;
    err_count = 0;
    ecc_ports(1);
    checks++;
    if (corr_count == 0 || err_count != 0) begin
      errors++;
      $error("single flips on the ports: %0d corrected, %0d uncorrectable", corr_count, err_count);
    end
    ecc_ports(2);
    checks++;
    if (err_count == 0) begin
      errors++;
      $error("double flips on the ports were not reported");
    end
    $display("history errors by port: corrected %0d %0d %0d %0d, uncorrectable %0d %0d %0d %0d",
             port_corr[0], port_corr[1], port_corr[2], port_corr[3], port_err[0], port_err[1],
             port_err[2], port_err[3]);
    foreach (port_corr[p]) begin
      checks++;
      if (port_corr[p] == 0 || port_err[p] == 0) begin
        errors++;
        $error("port %0d saw %0d single and %0d double errors", p, port_corr[p], port_err[p]);
      end
    end
    err_count = 0;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    corr_count = 0;
    err_count = 0;
    cycles = 0;
    chains = 0;
    foreach (combos[i]) combos[i] = 0;
    start = 1'b0;
    flush = 1'b0;
    page_size = SIZE_W'(PAGE_4K);
    dict = 1'b0;
    dict_bytes = '0;
    load_valid = 1'b0;
    load_high = 1'b0;
    load_line = '0;
    load_data = '0;
    dict_err_seen = 1'b0;
    count_kinds = 1'b0;
    drain_pct = 100;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int n = 0; n < PAGES; n++) begin
      drain_pct = (n % 4 == 3) ? 15 : 100;
      run_page((n % 10 == 9) ? PAGE_16K : PAGE_4K, n % 3);
    end

    // output rate on unbroken short segments
    drain_pct = 100;
    cycles = 0;
    queue.delete();
    run_page(PAGE_4K, 1);
    $display("short segments: %0d cycles for 4096 bytes", cycles);

    for (int mix = 0; mix < 16; mix++) begin
      checks++;
      if (combos[mix] == 0) begin
        errors++;
        $error("slot mix %b never seen", mix);
      end
    end
    checks++;
    if (chains == 0) begin
      errors++;
      $error("no cycle with three chained short offsets");
    end

    // corrected and uncorrectable history errors
    corr_count = 0;
    ecc_page(1);
    checks++;
    if (corr_count == 0 || err_count != 0) begin
      errors++;
      $error("single flips: %0d corrected, %0d uncorrectable", corr_count, err_count);
    end
    ecc_page(2);
    checks++;
    if (err_count == 0) begin
      errors++;
      $error("double flips were not reported");
    end
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;

    // 64 KB pages with offsets up to 65,535
    err_count = 0;
    corr_count = 0;
    copy_waits = 0;
    swaps = 0;
    edge_run = 1'b0;
    edge_low = 0;
    edge_carry = 0;
    edge_waits = 0;
    edge_swaps = 0;
    for (int n = 0; n < 6; n++) begin
      drain_pct = (n % 3 == 2) ? 15 : 100;
      run_page(PAGE_64K, (n < 3) ? n : 3);
    end
    drain_pct = 100;
    pair_page();
    drain_pct = 20;
    pair_page();
    drain_pct = 100;
    $display("64 KB pages: %0d waits for copy A, %0d first far reads on copy B", copy_waits, swaps);
    edge_page();
    $display("16 KB edge: %0d reads of copy B ending below it, %0d reaching it by placement",
             edge_low, edge_carry);
    $display("16 KB edge: %0d waits and %0d swaps next to it", edge_waits, edge_swaps);
    checks++;
    if (edge_low == 0 || edge_carry == 0 || edge_waits == 0 || edge_swaps == 0) begin
      errors++;
      $error("the edge page missed a case at 16 KB");
    end
    checks++;
    if (copy_waits == 0 || swaps == 0) begin
      errors++;
      $error("copy A was never contended or never swapped");
    end
    ecc_page_64k(1);
    checks++;
    if (corr_count == 0 || err_count != 0) begin
      errors++;
      $error("64 KB single flips: %0d corrected, %0d uncorrectable", corr_count, err_count);
    end
    ecc_page_64k(2);
    checks++;
    if (err_count == 0) begin
      errors++;
      $error("64 KB double flips were not reported");
    end
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;

    // preset dictionaries, after every other page so that those keep their draws
    dictionary_tests();

    combined_tests();

    if (errors != 0 || checks == 0) begin
      $fatal(1, "TEST FAILED tmc_dcopy_tb, %0d errors in %0d checks", errors, checks);
    end
    $display("TEST PASSED tmc_dcopy_tb, %0d checks, %0d cycles with three chained hops", checks,
             chains);
    $finish;
  end

endmodule
