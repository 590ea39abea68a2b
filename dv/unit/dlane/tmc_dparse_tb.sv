module tmc_dparse_tb;

  import tmc_pkg::*;
  import tmc_dlane_pkg::*;

  localparam int unsigned MAXB = 65856;

  import "DPI-C" function void dpi_page_set(
    input int index,
    input int value
  );
  import "DPI-C" function void dpi_stream_set(
    input int index,
    input int value
  );
  import "DPI-C" function int dpi_stream_get(input int index);
  import "DPI-C" function int dpi_model_page_get(input int index);
  import "DPI-C" function int dpi_lz4_compress(input int page_size);
  import "DPI-C" function int dpi_lz4_page_get(input int index);
  import "DPI-C" function void dpi_dict_set(
    input int index,
    input int value
  );
  import "DPI-C" function int dpi_lz4_compress_dict(
    input int dict_size,
    input int page_size
  );
  import "DPI-C" function int dpi_lz4_decompress_dict(
    input int length,
    input int page_size,
    input int dict_size
  );
  import "DPI-C" function int dpi_model_decode(
    input  int length,
    input  int page_size,
    output int cause,
    output int consumed
  );

  logic                           clk;
  logic                           rst_n;
  logic                           start;
  logic                           halt;
  logic        [  BEAT_OFS_W-1:0] head;
  logic        [       LEN_W-1:0] src_len;
  logic        [      SIZE_W-1:0] page_size;
  logic        [      SIZE_W-1:0] dict_bytes;
  logic                           beat_valid;
  logic        [      DATA_W-1:0] beat_data;
  logic                           beat_ready;
  logic                           seg_room;
  logic        [PUSH_COUNT_W-1:0] push_count;
  dseg_t                          push_seg   [SLOTS];
  logic                           done;
  logic                           err_valid;
  cause_e                         err_cause;
  logic                           starved;
  logic        [       LEN_W-1:0] ip;
  logic                           retract;
  logic        [       SLOTS-1:0] late_mark;
  int unsigned                    held_count;
  dseg_t                          held_seg   [SLOTS];
  int                             head_fixed;

  tmc_dparse u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_start     (start),
      .i_halt      (halt),
      .i_head      (head),
      .i_src_len   (src_len),
      .i_page_size (page_size),
      .i_dict_bytes(dict_bytes),
      .i_beat_valid(beat_valid),
      .i_beat_data (beat_data),
      .o_beat_ready(beat_ready),
      .i_seg_room  (seg_room),
      .o_push_count(push_count),
      .o_push_seg  (push_seg),
      .o_late_mark (late_mark),
      .o_done      (done),
      .o_err_valid (err_valid),
      .o_err_cause (err_cause),
      .o_starved   (starved),
      .o_ip        (ip),
      .o_retract   (retract)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned  errors;
  int unsigned  checks;
  byte unsigned stream      [    MAXB];
  byte unsigned page        [PAGE_64K];
  byte unsigned out         [PAGE_64K];
  int unsigned  out_len;
  int unsigned  slen;
  int unsigned  beat_pct;
  int unsigned  room_pct;
  int unsigned  beat_next;
  int unsigned  beats_total;
  int unsigned  errs_seen;
  cause_e       cause_seen;
  int unsigned  pair_cycles;
  int unsigned  marks_seen;
  int unsigned  marks_wrong;
  int unsigned  busy_cycles;
  int unsigned  cycle_count;
  int unsigned  rider_steps;
  int unsigned  rider_literals;
  byte unsigned dict_mem    [DICT_MAX];

  // beats of the stream, beat 0 holding the first byte at head
  always @(negedge clk) begin
    if (beat_next < beats_total && $urandom_range(99) < beat_pct) begin
      beat_valid = 1'b1;
      for (int i = 0; i < BEAT_BYTES; i++) begin
        int position;
        position = 32 * int'(beat_next) + i - int'(head);
        beat_data[8*i+:8] = (position >= 0 && position < int'(slen)) ? stream[position]
                                                                       : byte'($urandom_range(255));
      end
    end else begin
      beat_valid = 1'b0;
    end
    seg_room = ($urandom_range(99) < room_pct);
  end

  // segments applied to a page as the copy engine would
  always @(posedge clk) begin
    if (rst_n) begin
      if (beat_valid && beat_ready) begin
        beat_next++;
      end
      // pushes land a cycle later, unless the parser takes them back then
      if (!retract) begin
        for (int s = 0; s < int'(held_count); s++) begin
          for (int i = 0; i < int'(held_seg[s].lits); i++) begin
            out[out_len] = held_seg[s].data[8*i+:8];
            out_len++;
          end
          if (held_seg[s].is_match) begin
            // a match is marked when its first source byte lies before the page
            if ((held_seg[s].before_page || late_mark[s])
                != (dict_bytes != 0 && int'(held_seg[s].offset) > int'(out_len))) begin
              marks_wrong++;
            end
            if (held_seg[s].before_page || late_mark[s]) marks_seen++;
            for (int i = int'(held_seg[s].lits); i < int'(held_seg[s].len); i++) begin
              int from;
              from = int'(out_len) - int'(held_seg[s].offset);
              out[out_len] = (from >= 0) ? out[from] : dict_mem[int'(dict_bytes)+from];
              out_len++;
            end
          end else if (held_seg[s].len != 17'(held_seg[s].lits)) begin
            errors++;
            $error("literal segment of %0d bytes counts %0d literals", held_seg[s].len,
                   held_seg[s].lits);
          end
        end
      end
      held_count = int'(push_count);
      held_seg   = push_seg;
      if (push_count != 0) begin
        busy_cycles++;
      end
      if (push_count >= 3'd2) begin
        pair_cycles++;
      end
      // third and fourth sequences behind a and b with literals
      if (push_count >= 3'd3 && push_seg[0].is_match && push_seg[1].is_match && !err_valid) begin
        rider_steps++;
        if (push_seg[0].lits + push_seg[1].lits != 0 && push_seg[2].lits != 0) rider_literals++;
      end
      cycle_count++;
      if (err_valid) begin
        errs_seen++;
        cause_seen = err_cause;
      end
    end
  end

  task automatic put(input int unsigned value);
    stream[slen] = byte'(value);
    slen++;
  endtask

  localparam int unsigned EXT_RUNS[6] = '{0, 1, 200, 254, 255, 258};

  task automatic put_ext(input int unsigned value);
    while (value >= 255) begin
      put(255);
      value -= 255;
    end
    put(value);
  endtask

  task automatic run(input string name, input int unsigned size);
    int produced;
    int cause;
    int consumed;
    int unsigned wait_cycles;
    for (int i = 0; i < int'(slen); i++) dpi_stream_set(i, int'(stream[i]));
    produced = dpi_model_decode(int'(slen), int'(size), cause, consumed);
    head = BEAT_OFS_W'($urandom_range(31));
    if (head_fixed >= 0) head = BEAT_OFS_W'(head_fixed);
    src_len = LEN_W'(slen);
    page_size = SIZE_W'(size);
    beats_total = (int'(head) + slen + 31) / 32;
    beat_next = 0;
    out_len = 0;
    held_count = 0;
    errs_seen = 0;
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    wait_cycles = 0;
    while (!done && errs_seen == 0) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 100 * (slen + size)) begin
        errors++;
        $error("%s: parser hung at input byte %0d", name, ip);
        break;
      end
    end
    repeat (2) @(negedge clk);
    checks++;
    if (cause == 0) begin
      if (!done || errs_seen != 0 || ip != LEN_W'(slen) || out_len != size) begin
        errors++;
        $error("%s: done %0d, %0d errors, ip %0d of %0d, %0d bytes", name, done, errs_seen, ip,
               slen, out_len);
      end
    end else if (errs_seen != 1 || int'(cause_seen) != cause) begin
      errors++;
      $error("%s: cause %0d, model %0d", name, cause_seen, cause);
    end
    if (int'(out_len) > produced) begin
      errors++;
      $error("%s: %0d bytes out, model %0d", name, out_len, produced);
    end
    for (int i = 0; i < int'(out_len) && i < produced; i++) begin
      if (out[i] != byte'(dpi_model_page_get(i))) begin
        errors++;
        $error("%s: byte %0d is %h, model %h", name, i, out[i], dpi_model_page_get(i));
        break;
      end
    end
    halt = 1'b1;
    @(negedge clk);
    halt = 1'b0;
  endtask

  // one sequence, or the last literals alone when the offset is negative
  task automatic put_seq(input int unsigned literals, input int offset, input int unsigned length);
    int unsigned lit_nibble;
    int unsigned match_nibble;
    lit_nibble   = (literals >= 15) ? 15 : literals;
    match_nibble = (offset < 0) ? 0 : ((length - 4 >= 15) ? 15 : length - 4);
    put(lit_nibble << 4 | match_nibble);
    if (lit_nibble == 15) put_ext(literals - 15);
    for (int i = 0; i < int'(literals); i++) put($urandom_range(255));
    if (offset >= 0) begin
      put(offset & 255);
      put(offset >> 8);
      if (match_nibble == 15) put_ext(length - 19);
    end
  endtask

  // A dictionary job: the lz4 library's dictionary decoder gives the page,
  // and a stream that it rejects must end with the cause given.
  task automatic run_dict(input string name, input int unsigned size, input int unsigned dsize,
                          input cause_e cause);
    int produced;
    int unsigned wait_cycles;
    for (int i = 0; i < int'(slen); i++) dpi_stream_set(i, int'(stream[i]));
    produced = dpi_lz4_decompress_dict(int'(slen), int'(size), int'(dsize));
    checks++;
    if ((produced == int'(size)) != (cause == CAUSE_NONE)) begin
      errors++;
      $error("%s: the lz4 library decodes %0d bytes, expected cause %0d", name, produced, cause);
    end
    head = BEAT_OFS_W'($urandom_range(31));
    if (head_fixed >= 0) head = BEAT_OFS_W'(head_fixed);
    src_len = LEN_W'(slen);
    page_size = SIZE_W'(size);
    dict_bytes = SIZE_W'(dsize);
    beats_total = (int'(head) + slen + 31) / 32;
    beat_next = 0;
    out_len = 0;
    held_count = 0;
    errs_seen = 0;
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    wait_cycles = 0;
    while (!done && errs_seen == 0 && wait_cycles <= 100 * (slen + size)) begin
      @(negedge clk);
      wait_cycles++;
    end
    repeat (2) @(negedge clk);
    checks++;
    if (cause == CAUSE_NONE) begin
      if (!done || errs_seen != 0 || ip != LEN_W'(slen) || out_len != size) begin
        errors++;
        $error("%s: done %0d, %0d errors, ip %0d of %0d, %0d bytes", name, done, errs_seen, ip,
               slen, out_len);
      end
      for (int i = 0; i < int'(size); i++) begin
        if (out[i] != byte'(dpi_lz4_page_get(i))) begin
          errors++;
          $error("%s: byte %0d is %h, the lz4 library gives %h", name, i, out[i], dpi_lz4_page_get(
                 i));
          break;
        end
      end
    end else if (errs_seen != 1 || cause_seen != cause) begin
      errors++;
      $error("%s: cause %0d, expected %0d", name, cause_seen, cause);
    end
    halt = 1'b1;
    @(negedge clk);
    halt = 1'b0;
    dict_bytes = '0;
  endtask

  task automatic new_dict(input int unsigned dsize);
    for (int i = 0; i < int'(dsize); i++) begin
      dict_mem[i] = byte'(($urandom_range(3) == 0) ? $urandom_range(255) : i % 7);
      dpi_dict_set(i, int'(dict_mem[i]));
    end
  endtask

  // Offsets at the dictionary's first byte and one beyond, checked on every
  // path of the parser: a token, a match extension, the offset after a
  // literal extension, and the second sequence of a pair.
  task automatic dict_edges(input int unsigned dsize);
    for (int beyond = 0; beyond < 2; beyond++) begin
      cause_e cause;
      cause = beyond ? CAUSE_OFFSET_BEGIN : CAUSE_NONE;
      slen  = 0;
      put_seq(6, 6 + dsize + beyond, 8);
      put_seq(PAGE_4K - 14, -1, 0);
      run_dict($sformatf("%0d-byte dictionary, token, %0d beyond", dsize, beyond), PAGE_4K, dsize,
               cause);
      slen = 0;
      put_seq(6, 6 + dsize + beyond, 40);
      put_seq(PAGE_4K - 46, -1, 0);
      run_dict($sformatf("%0d-byte dictionary, match extension, %0d beyond", dsize, beyond),
               PAGE_4K, dsize, cause);
      slen = 0;
      put_seq(20, 20 + dsize + beyond, 8);
      put_seq(PAGE_4K - 28, -1, 0);
      run_dict($sformatf("%0d-byte dictionary, after literal extension, %0d beyond", dsize, beyond),
               PAGE_4K, dsize, cause);
      slen = 0;
      put_seq(8, 1, 100);
      put_seq(1, 1, 4);
      put_seq(2, 115 + dsize + beyond, 4);
      put_seq(5, 1, PAGE_4K - 5 - 124);
      put_seq(5, -1, 0);
      run_dict($sformatf("%0d-byte dictionary, pair, %0d beyond", dsize, beyond), PAGE_4K, dsize,
               cause);
    end
  endtask

  task automatic dictionary_tests();
    // library streams with dictionaries, input and room at random
    for (int n = 0; n < 40; n++) begin
      int unsigned dsize;
      int unsigned size;
      beat_pct = $urandom_range(20, 100);
      room_pct = $urandom_range(20, 100);
      dsize = (n % 4 == 0) ? 64 : ((n % 4 == 1) ? DICT_MAX : 64 * $urandom_range(1, 256));
      size = (n % 5 == 4) ? PAGE_16K : PAGE_4K;
      new_dict(dsize);
      for (int i = 0; i < int'(size); i++) begin
        page[i] = ($urandom_range(1) == 0) ? dict_mem[(i*7+n)%dsize] : byte'(i % 11);
      end
      for (int i = 0; i < int'(size); i++) dpi_page_set(i, int'(page[i]));
      slen = dpi_lz4_compress_dict(int'(dsize), int'(size));
      for (int i = 0; i < int'(slen); i++) stream[i] = byte'(dpi_stream_get(i));
      run_dict($sformatf("library stream %0d, %0d-byte dictionary", n, dsize), size, dsize,
               CAUSE_NONE);
    end
    beat_pct = 100;
    room_pct = 100;
    new_dict(DICT_MAX);
    dict_edges(64);
    dict_edges(DICT_MAX);
    dict_edges(4096);
  endtask

  // The steps that take an offset with the last literal chunk or after 15
  // literals, at every alignment of the source in its first beat: extension
  // bytes of 255 there, the input ending just before and inside the
  // extension, and literal runs around one and two chunks.
  task automatic span_alignments();
    localparam int unsigned RUNS[12] = '{15, 16, 17, 30, 31, 32, 33, 269, 270, 271, 272, 273};
    for (int align = 0; align < 32; align++) begin
      head_fixed = align;
      beat_pct = (align % 2 == 0) ? 100 : 40;
      foreach (RUNS[r]) begin
        int unsigned length;
        length = (r % 3 == 0) ? 20 : ((r % 3 == 1) ? 19 + 255 + 3 : 19 + 254);
        slen = 0;
        put_seq(RUNS[r], 15, length);
        put_seq(PAGE_4K - RUNS[r] - length, -1, 0);
        run($sformatf("literals %0d, match %0d, source at %0d", RUNS[r], length, align), PAGE_4K);
      end
      for (int literals = 15; literals <= 17; literals++) begin
        for (int cut = 1; cut <= 3; cut++) begin
          slen = 0;
          put_seq(literals, 15, 19 + 255 + 1);
          slen = slen - cut;
          run($sformatf("literals %0d, extension of 255 cut by %0d, source at %0d", literals, cut,
                        align), PAGE_4K);
        end
      end
    end
    head_fixed = -1;
    beat_pct = 100;
  endtask

  // Offsets at the dictionary's first byte and one beyond on the offset
  // step after 15 literals and on the last literal chunk, each with a match
  // extension byte taken in the same step, where the mark of the match is
  // made in slot 0 and slot 1.
  task automatic dict_span_edges(input int unsigned dsize);
    for (int beyond = 0; beyond < 2; beyond++) begin
      cause_e cause;
      cause = beyond ? CAUSE_OFFSET_BEGIN : CAUSE_NONE;
      for (int align = 0; align < 32; align += 7) begin
        head_fixed = align;
        slen = 0;
        put_seq(15, 15 + dsize + beyond, 40);
        put_seq(PAGE_4K - 55, -1, 0);
        run_dict($sformatf("%0d-byte dictionary, after 15 literals, %0d beyond, source at %0d",
                           dsize, beyond, align), PAGE_4K, dsize, cause);
        slen = 0;
        put_seq(17, 17 + dsize + beyond, 40);
        put_seq(PAGE_4K - 57, -1, 0);
        run_dict($sformatf("%0d-byte dictionary, last chunk, %0d beyond, source at %0d", dsize,
                           beyond, align), PAGE_4K, dsize, cause);
        slen = 0;
        put_seq(31, 31 + dsize + beyond, 19 + 255 + 2);
        put_seq(PAGE_4K - 31 - 276, -1, 0);
        run_dict($sformatf("%0d-byte dictionary, last chunk and 255, %0d beyond, source at %0d",
                           dsize, beyond, align), PAGE_4K, dsize, cause);
      end
    end
    head_fixed = -1;
  endtask

  task automatic lz4_stream(input int unsigned kind, input int unsigned size);
    case (kind)
      0: for (int i = 0; i < int'(size); i++) page[i] = byte'($urandom_range(255));
      1:
      for (int i = 0; i < int'(size) / 8; i++) begin
        for (int b = 0; b < 8; b++)
        page[8*i+b] = byte'((64'h7f00_1234_0000 + 64'(8 * i)) >> (8 * b));
      end
      2:
      for (int i = 0; i < int'(size); i++)
        page[i] = byte'(($urandom_range(3) == 0) ? $urandom_range(255) : i % 5);
      default:
      for (int i = 0; i < int'(size); i++)
        page[i] = byte'((i % 97 < 40) ? $urandom_range(7) : i % 13);
    endcase
    for (int i = 0; i < int'(size); i++) dpi_page_set(i, int'(page[i]));
    slen = dpi_lz4_compress(int'(size));
    for (int i = 0; i < int'(slen); i++) stream[i] = byte'(dpi_stream_get(i));
  endtask

  // Literal runs around the token step's 31 literals, with match nibbles 0,
  // 1 and 14, and 15 with extension bytes 0, 1, 254 and 255 (then 3).
  localparam int unsigned SPAN_RUNS[24] = '{
      14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 46, 47, 48, 49
  };
  localparam int unsigned SPAN_MATCHES[7] = '{4, 5, 18, 19, 20, 273, 277};
  localparam int unsigned SPAN_COMBOS = 24 * 7;

  import "DPI-C" function int dpi_model_decode_dict(
    input  int length,
    input  int page_size,
    input  int dict_size,
    output int cause,
    output int consumed
  );

  function automatic int unsigned extension_bytes(input int unsigned field);
    return (field >= 15) ? (field - 15) / 255 + 1 : 0;
  endfunction

  function automatic int unsigned sequence_bytes(input int unsigned literals,
                                                 input int unsigned length);
    return 3 + literals + extension_bytes(literals) + extension_bytes(length - 4);
  endfunction

  // short, window and far offsets, as far back as the output allows
  function automatic int unsigned any_offset(input int unsigned reach);
    case ($urandom_range(2))
      0: return $urandom_range(1, (reach < 15) ? reach : 15);
      1: return $urandom_range(1, (reach < 128) ? reach : 128);
      default: return $urandom_range(1, (reach < 65535) ? reach : 65535);
    endcase
  endfunction

  // whole words up to 64 back, now and then one beyond the window
  function automatic int unsigned word_offset(input int unsigned reach);
    int unsigned offset;
    if (reach > 128 && $urandom_range(7) == 0) begin
      return $urandom_range(129, (reach < 1000) ? reach : 1000);
    end
    offset = 4 * $urandom_range(1, 16);
    return (offset <= reach) ? offset : $urandom_range(1, reach);
  endfunction

  // one long match at offset 1 and five literals close the page
  task automatic put_page_end(input int unsigned op, input int unsigned size);
    put_seq(0, 1, size - op - 5);
    put_seq(5, -1, 0);
  endtask

  // the dictionary job's cause from the model, then the job
  task automatic run_dict_model(input string name, input int unsigned size,
                                input int unsigned dsize, input cause_e expected);
    int cause;
    int consumed;
    for (int i = 0; i < int'(slen); i++) dpi_stream_set(i, int'(stream[i]));
    void'(dpi_model_decode_dict(int'(slen), int'(size), int'(dsize), cause, consumed));
    checks++;
    if (cause != int'(expected)) begin
      errors++;
      $error("%s: model cause %0d, expected %0d", name, cause, expected);
    end
    run_dict(name, size, dsize, cause_e'(cause));
  endtask

  // Every run and match of the lists at every alignment, packed into 4 KB
  // pages in an order that starts each page on a different sequence.
  task automatic span_grid();
    for (int align = 0; align < 32; align++) begin
      int unsigned op;
      int unsigned page_count;
      head_fixed = align;
      beat_pct = (align % 2 == 0) ? 100 : $urandom_range(20, 100);
      room_pct = (align % 2 == 0) ? 100 : $urandom_range(20, 100);
      slen = 0;
      op = 0;
      page_count = 0;
      for (int n = 0; n < int'(SPAN_COMBOS); n++) begin
        int unsigned combo;
        int unsigned literals;
        int unsigned length;
        combo = (25 * n + 37 * align) % SPAN_COMBOS;
        literals = SPAN_RUNS[combo/7];
        length = SPAN_MATCHES[combo%7];
        if (op + literals + length > PAGE_4K - 16) begin
          put_page_end(op, PAGE_4K);
          run($sformatf("span page %0d, source at %0d", page_count, align), PAGE_4K);
          page_count++;
          slen = 0;
          op = 0;
        end
        put_seq(literals, any_offset(op + literals), length);
        op += literals + length;
      end
      put_page_end(op, PAGE_4K);
      run($sformatf("span page %0d, source at %0d", page_count, align), PAGE_4K);
    end
    head_fixed = -1;
    beat_pct = 100;
    room_pct = 100;
  endtask

  // A sequence of the lists with the input ending at the given byte of it,
  // first in the stream or after a short sequence, at an alignment drawn
  // from the count.
  task automatic span_cut(input int unsigned literals, input int unsigned length,
                          input int unsigned cut, input int unsigned count);
    int unsigned lead;
    int unsigned op;
    head_fixed = count % 32;
    beat_pct = (count % 3 == 2) ? 40 : 100;
    slen = 0;
    op = 0;
    if (count % 5 >= 3) begin
      put_seq(3, 2, 5);
      op = 8;
    end
    lead = slen;
    put_seq(literals, any_offset(op + literals), length);
    slen = lead + cut;
    run($sformatf("literals %0d, match %0d, input ends at byte %0d, source at %0d", literals,
                  length, cut, head_fixed), PAGE_4K);
  endtask

  // The input ending at every byte of each run, with the match rotating over
  // the literal bytes and every match over the offset and extension bytes.
  task automatic span_cuts();
    int unsigned count;
    count = 0;
    foreach (SPAN_RUNS[r]) begin
      int unsigned literals;
      int unsigned head_bytes;
      literals = SPAN_RUNS[r];
      head_bytes = 1 + extension_bytes(literals);
      for (int cut = 1; cut <= int'(head_bytes + literals); cut++) begin
        span_cut(literals, SPAN_MATCHES[(cut+r)%7], cut, count);
        count++;
      end
      foreach (SPAN_MATCHES[m]) begin
        int unsigned total;
        total = sequence_bytes(literals, SPAN_MATCHES[m]);
        for (int cut = head_bytes + literals + 1; cut <= int'(total); cut++) begin
          span_cut(literals, SPAN_MATCHES[m], cut, count);
          count++;
        end
      end
    end
    head_fixed = -1;
    beat_pct = 100;
  endtask

  // A zero offset and an offset one beyond the output on every sequence of
  // the lists, and on every run offsets to the first byte of 64-byte and
  // 4 KB dictionaries and one beyond.
  task automatic span_offsets();
    int unsigned count;
    count = 0;
    foreach (SPAN_RUNS[r]) begin
      foreach (SPAN_MATCHES[m]) begin
        for (int kind = 0; kind < 2; kind++) begin
          int unsigned op;
          head_fixed = count % 32;
          slen = 0;
          op = 0;
          if (count % 5 >= 3) begin
            put_seq(3, 2, 5);
            op = 8;
          end
          put_seq(SPAN_RUNS[r], (kind == 0) ? 0 : op + SPAN_RUNS[r] + 1, SPAN_MATCHES[m]);
          put_page_end(op + SPAN_RUNS[r] + SPAN_MATCHES[m], PAGE_4K);
          run($sformatf("literals %0d, match %0d, %s, source at %0d", SPAN_RUNS[r],
                        SPAN_MATCHES[m], (kind == 0) ? "zero offset" : "offset one beyond",
                        head_fixed), PAGE_4K);
          count++;
        end
      end
      for (int d = 0; d < 4; d++) begin
        int unsigned dsize;
        int unsigned beyond;
        int unsigned length;
        int unsigned op;
        string       name;
        dsize = (d < 2) ? 64 : 4096;
        beyond = d % 2;
        length = SPAN_MATCHES[(r+d)%7];
        head_fixed = count % 32;
        slen = 0;
        op = 0;
        if (count % 5 >= 3) begin
          put_seq(3, 2, 5);
          op = 8;
        end
        put_seq(SPAN_RUNS[r], op + SPAN_RUNS[r] + dsize + beyond, length);
        put_page_end(op + SPAN_RUNS[r] + length, PAGE_4K);
        name = $sformatf("literals %0d, match %0d, %0d-byte dictionary, %0d beyond", SPAN_RUNS[r],
                         length, dsize, beyond);
        run_dict_model($sformatf("%s, source at %0d", name, head_fixed), PAGE_4K, dsize,
                       (beyond != 0) ? CAUSE_OFFSET_BEGIN : CAUSE_NONE);
        count++;
      end
    end
    head_fixed = -1;
  endtask

  // Trains of zero-literal sequences, eight at a time, one of which is
  // replaced by a fault: a zero offset, an offset beyond the page bytes, a
  // nibble of 15 (match, or literal on odd counts) or one literal.
  localparam int unsigned TRAIN = 8;
  localparam int unsigned FAULT_ZERO = 0;
  localparam int unsigned FAULT_BEYOND = 1;
  localparam int unsigned FAULT_NIBBLE = 2;
  localparam int unsigned FAULT_LITERAL = 3;
  localparam string FAULT_NAMES[4] = '{"zero offset", "offset beyond", "nibble 15", "one literal"};

  int unsigned train_literals[TRAIN];
  int unsigned train_length  [TRAIN];

  task automatic draw_train(input int unsigned fault, input int unsigned at,
                            input int unsigned longest, input int unsigned count,
                            output int unsigned bytes, output int unsigned made);
    localparam int unsigned NIBBLE_LENGTHS[4] = '{19, 20, 273, 277};
    bytes = 0;
    made  = 0;
    for (int i = 0; i < int'(TRAIN); i++) begin
      train_literals[i] = 0;
      train_length[i]   = $urandom_range(4, longest);
      if (i == int'(at) && fault == FAULT_NIBBLE) begin
        if (count % 2 == 1) begin
          train_literals[i] = 15;
        end else begin
          train_length[i] = NIBBLE_LENGTHS[$urandom_range((longest > 8) ? 3 : 1)];
        end
      end
      if (i == int'(at) && fault == FAULT_LITERAL) train_literals[i] = 1;
      bytes += sequence_bytes(train_literals[i], train_length[i]);
      made  += train_literals[i] + train_length[i];
    end
  endtask

  // the drawn train from output position op; a beyond fault reaches extra
  // bytes before page position 0
  task automatic put_train(input int unsigned op, input int unsigned fault, input int unsigned at,
                           input int unsigned extra);
    for (int i = 0; i < int'(TRAIN); i++) begin
      int unsigned reach;
      int unsigned offset;
      reach  = op + train_literals[i];
      offset = word_offset(reach);
      if (i == int'(at) && fault == FAULT_ZERO) offset = 0;
      if (i == int'(at) && fault == FAULT_BEYOND) offset = reach + extra;
      put_seq(train_literals[i], offset, train_length[i]);
      op += train_literals[i] + train_length[i];
    end
  endtask

  // Full rate or random gaps. The parity adds count / 4 and count / 16 to
  // the count, so that every fault and place of the callers' loops meets
  // both.
  task automatic train_gaps(input int unsigned count);
    bit gaps;
    gaps = 1'((count + count / 4 + count / 16) % 2);
    beat_pct = gaps ? $urandom_range(20, 100) : 100;
    room_pct = gaps ? $urandom_range(20, 100) : 100;
  endtask

  task automatic check_built(input string name, input string what, input int unsigned built,
                             input int unsigned want);
    if (built != want) begin
      errors++;
      $error("%s: stream built with %0d %s, not %0d", name, built, what, want);
    end
  endtask

  // The train starts with the given input left. A 400-byte match behind it
  // keeps the room large, then four-byte matches and 8 to 10 literals.
  task automatic train_input_end(input int unsigned fault, input int unsigned at,
                                 input int unsigned left, input int unsigned count);
    localparam int unsigned PREFIX_LITERALS[3] = '{8, 20, 40};
    int unsigned bytes;
    int unsigned made;
    int unsigned rest;
    int unsigned final_literals;
    int unsigned fours;
    int unsigned op;
    int unsigned start;
    int unsigned literals;
    string name;
    draw_train(fault, at, 18, count, bytes, made);
    rest = left - bytes - sequence_bytes(0, 400);
    final_literals = 8 + (rest - 9) % 3;
    fours = (rest - 1 - final_literals) / 3;
    op = PAGE_4K - made - 400 - 4 * fours - final_literals;
    literals = PREFIX_LITERALS[count%3];
    train_gaps(count);
    slen = 0;
    put_seq(literals, $urandom_range(1, literals), op - literals);
    start = slen;
    put_train(op, fault, at, 1);
    op += made;
    put_seq(0, word_offset(op), 400);
    op += 400;
    for (int i = 0; i < int'(fours); i++) begin
      put_seq(0, word_offset(op), 4);
      op += 4;
    end
    put_seq(final_literals, -1, 0);
    name = $sformatf("%s on train sequence %0d, %0d input bytes left", FAULT_NAMES[fault], at + 1,
                     left);
    check_built(name, "input bytes left", slen - start, left);
    run(name, PAGE_4K);
  endtask

  // The train starts with the given room left, of short matches so that the
  // input left stays above the window.
  task automatic train_page_end(input int unsigned fault, input int unsigned at,
                                input int unsigned room, input int unsigned count);
    int unsigned bytes;
    int unsigned made;
    int unsigned rest;
    int unsigned final_literals;
    int unsigned fours;
    int unsigned op;
    string name;
    draw_train(fault, at, 6, count, bytes, made);
    rest = room - made;
    final_literals = 8 + (rest - 8) % 4;
    fours = (rest - final_literals) / 4;
    op = PAGE_4K - room;
    train_gaps(count);
    slen = 0;
    put_seq(20, $urandom_range(1, 20), op - 20);
    put_train(op, fault, at, 1);
    op += made;
    for (int i = 0; i < int'(fours); i++) begin
      put_seq(0, word_offset(op), 4);
      op += 4;
    end
    put_seq(final_literals, -1, 0);
    name = $sformatf("%s on train sequence %0d, %0d bytes of room left", FAULT_NAMES[fault], at + 1,
                     room);
    check_built(name, "page bytes", op + final_literals, PAGE_4K);
    run(name, PAGE_4K);
  endtask

  // A train near the page start whose beyond fault reaches page byte 0 or
  // one beyond without a dictionary, and with one reaches inside it, its
  // first byte or one beyond. Sixteen zero-literal sequences follow, so that
  // the input left exceeds the window.
  task automatic train_page_start(input int unsigned dsize, input int unsigned at,
                                  input int unsigned place, input int unsigned count);
    int unsigned bytes;
    int unsigned made;
    int unsigned op;
    int unsigned extra;
    string       name;
    if (dsize == 0) extra = place;
    else extra = (place == 0) ? $urandom_range(1, dsize - 1) : dsize + place - 1;
    draw_train(FAULT_BEYOND, at, 18, count, bytes, made);
    train_gaps(count);
    slen = 0;
    put_seq(12, $urandom_range(1, 12), 4);
    op = 16;
    put_train(op, FAULT_BEYOND, at, extra);
    op += made;
    for (int i = 0; i < 16; i++) begin
      int unsigned length;
      length = $urandom_range(4, 18);
      put_seq(0, word_offset(op), length);
      op += length;
    end
    put_page_end(op, PAGE_4K);
    name = (dsize == 0) ? "no dictionary" : $sformatf("%0d-byte dictionary", dsize);
    name = $sformatf("%s, train sequence %0d reaches %0d before the page", name, at + 1, extra);
    if (dsize == 0) run(name, PAGE_4K);
    else run_dict_model(name, PAGE_4K, dsize, (extra > dsize) ? CAUSE_OFFSET_BEGIN : CAUSE_NONE);
  endtask

  task automatic zero_trains();
    int unsigned count;
    count = 0;
    for (int left = 60; left <= 70; left++) begin
      for (int fault = 0; fault < 4; fault++) begin
        for (int at = 0; at < 4; at++) begin
          train_input_end(fault, at, left, count);
          count++;
        end
      end
    end
    for (int room = 100; room <= 140; room++) begin
      for (int at = 0; at < 4; at++) begin
        train_page_end((room + at) % 4, at, room, count);
        count++;
      end
    end
    for (int at = 0; at < 4; at++) begin
      for (int place = 0; place < 4; place++) begin
        train_page_start(0, at, place / 2, count);
        count++;
      end
    end
    for (int d = 0; d < 2; d++) begin
      for (int at = 0; at < 4; at++) begin
        for (int place = 0; place < 3; place++) begin
          for (int gaps = 0; gaps < 2; gaps++) begin
            train_page_start((d == 0) ? 64 : 4096, at, place, count);
            count++;
          end
        end
      end
    end
    beat_pct = 100;
    room_pct = 100;
  endtask

  // Sequences of 15 to 31 literals whose match meets the page end: starting
  // 11 and 12 bytes before it, and ending 4 and 5 bytes before it, short and
  // long, at every source alignment. The last literals fill the page, so a
  // parser that skips the check of the sequence ends the job without error.
  localparam int unsigned END_EXTENSIONS[4] = '{0, 1, 9, 16};
  localparam int unsigned END_ROOM[6] = '{11, 12, 12, 12, 32, 32};
  localparam int unsigned END_MATCH[6] = '{4, 4, 8, 7, 28, 27};
  localparam cause_e END_CAUSE[6] = '{
      CAUSE_END_OF_BLOCK, CAUSE_NONE, CAUSE_OUT_OVERRUN, CAUSE_NONE, CAUSE_OUT_OVERRUN, CAUSE_NONE
  };

  task automatic head_page_end();
    for (int align = 0; align < 32; align++) begin
      head_fixed = align;
      beat_pct = (align % 2 == 0) ? 100 : 40;
      foreach (END_EXTENSIONS[x]) begin
        foreach (END_ROOM[k]) begin
          int unsigned literals;
          int unsigned op;
          int cause;
          int consumed;
          string name;
          literals = 15 + END_EXTENSIONS[x];
          op = PAGE_4K - END_ROOM[k] - literals;
          slen = 0;
          put_seq(8, $urandom_range(1, 8), op - 8);
          put_seq(literals, any_offset(op + literals), END_MATCH[k]);
          put_seq(PAGE_4K - op - literals - END_MATCH[k], -1, 0);
          name = $sformatf("literals %0d, match %0d from %0d before the page end, source at %0d",
                           literals, END_MATCH[k], END_ROOM[k], align);
          for (int i = 0; i < int'(slen); i++) dpi_stream_set(i, int'(stream[i]));
          void'(dpi_model_decode(int'(slen), int'(PAGE_4K), cause, consumed));
          checks++;
          if (cause != int'(END_CAUSE[k])) begin
            errors++;
            $error("%s: model cause %0d, expected %0d", name, cause, END_CAUSE[k]);
          end
          run(name, PAGE_4K);
        end
      end
    end
    head_fixed = -1;
    beat_pct = 100;
  endtask

  // Trains of short sequences behind a pair a, b of 0 to 14 literals. The
  // first four of the train take the literal counts of a combination, one of
  // them may be replaced by a fault, and the rest have 0 to 3 literals.
  localparam int unsigned RIDE_NONE = 0;
  localparam int unsigned RIDE_ZERO = 1;
  localparam int unsigned RIDE_BEYOND = 2;
  localparam int unsigned RIDE_NIBBLE = 3;
  localparam int unsigned RIDE_FOUR = 4;
  localparam int unsigned RIDE_LIT15 = 5;
  localparam int unsigned RIDE_DICT_AT = 6;
  localparam int unsigned RIDE_DICT_BEYOND = 7;
  localparam int unsigned RIDE_FAULTS = 6;
  localparam int unsigned RIDE_MOST = 14;
  localparam string RIDE_NAMES[8] = '{
      "no fault", "zero offset", "offset one beyond", "match nibble 15", "four literals",
      "literal nibble 15", "offset at the dictionary's first byte", "offset one beyond the dictionary"
  };

  int unsigned ride_count;
  int unsigned ride_literals[14];
  int unsigned ride_length  [14];

  // a and b, then the train; the fault sits on train sequence at
  task automatic draw_ride(input int unsigned combo, input int unsigned fault, input int unsigned at,
                           input int unsigned longest);
    ride_count = 2 + $urandom_range(8, 12);
    for (int i = 0; i < int'(ride_count); i++) begin
      ride_literals[i] = (i < 2) ? $urandom_range(RIDE_MOST) : $urandom_range(3);
      if (i >= 2 && i < 6) ride_literals[i] = (combo >> (2 * (i - 2))) % 4;
      ride_length[i] = $urandom_range(4, longest);
    end
    if (fault == RIDE_NIBBLE) begin
      ride_length[2+at] = (at % 2 == 0 || longest < 18) ? 19 : 19 + $urandom_range(1, 300);
    end
    if (fault == RIDE_FOUR) ride_literals[2+at] = 4;
    if (fault == RIDE_LIT15) ride_literals[2+at] = 15 + $urandom_range(2);
  endtask

  function automatic int unsigned ride_bytes();
    int unsigned bytes;
    bytes = 0;
    for (int i = 0; i < int'(ride_count); i++) begin
      bytes += sequence_bytes(ride_literals[i], ride_length[i]);
    end
    return bytes;
  endfunction

  function automatic int unsigned ride_made();
    int unsigned made;
    made = 0;
    for (int i = 0; i < int'(ride_count); i++) made += ride_literals[i] + ride_length[i];
    return made;
  endfunction

  // Fewer literals in a and b, then fewer sequences, then fewer literals and
  // shorter matches behind the fault, until the train fits. The first four
  // lose literals only when nothing else is left.
  function automatic bit ride_fits(input int unsigned bytes_most, input int unsigned made_most);
    return ride_bytes() <= bytes_most && ride_made() <= made_most;
  endfunction

  task automatic shrink_ride(input int unsigned fault, input int unsigned at,
                             input int unsigned bytes_most, input int unsigned made_most);
    while (!ride_fits(bytes_most, made_most) && ride_literals[0] + ride_literals[1] != 0) begin
      if (ride_literals[0] >= ride_literals[1]) ride_literals[0]--;
      else ride_literals[1]--;
    end
    while (!ride_fits(bytes_most, made_most) && ride_count > 10) ride_count--;
    for (int i = int'(ride_count) - 1; i >= 0 && !ride_fits(bytes_most, made_most); i--) begin
      if (i >= 6) ride_literals[i] = 0;
      if (!(i == int'(2 + at) && fault == RIDE_NIBBLE)) ride_length[i] = 4;
    end
    for (int i = 2; i < 6 && !ride_fits(bytes_most, made_most); i++) begin
      if (!(i == int'(2 + at) && fault inside {RIDE_FOUR, RIDE_LIT15})) ride_literals[i] = 0;
    end
    if (!ride_fits(bytes_most, made_most)) begin
      errors++;
      $error("a train of %0d sequences does not fit %0d input and %0d page bytes", ride_count,
             bytes_most, made_most);
    end
  endtask

  // the drawn train from output position op; a beyond fault reaches extra
  // bytes before page position 0, and offsets reach at least 48 back
  task automatic put_ride(input int unsigned op, input int unsigned fault, input int unsigned at,
                          input int unsigned extra);
    for (int i = 0; i < int'(ride_count); i++) begin
      int unsigned reach;
      int unsigned offset;
      reach  = op + ride_literals[i];
      offset = word_offset(reach);
      if (i == int'(2 + at) && fault == RIDE_ZERO) offset = 0;
      if (i == int'(2 + at) && fault inside {RIDE_BEYOND, RIDE_DICT_AT, RIDE_DICT_BEYOND}) begin
        offset = reach + extra;
      end
      put_seq(ride_literals[i], offset, ride_length[i]);
      op += ride_literals[i] + ride_length[i];
    end
  endtask

  // literals alone of exactly the given input bytes, at least five
  task automatic put_last_bytes(input int unsigned bytes);
    put_seq((bytes <= 16) ? bytes - 1 : bytes - 2, -1, 0);
  endtask

  // The pair a, b starts with 60 to 70 input bytes left. A long match ahead
  // of it fills the page and the last literals take the input left.
  task automatic ride_input_end(input int unsigned combo, input int unsigned fault,
                                input int unsigned at, input int unsigned left,
                                input int unsigned count);
    int unsigned op;
    int unsigned start;
    int unsigned rest;
    string name;
    draw_ride(combo, fault, at, 18);
    shrink_ride(fault, at, left - 6, 400);
    rest = left - ride_bytes();
    if (rest == 16) begin
      if (ride_literals[0] < RIDE_MOST) ride_literals[0]++;
      else ride_literals[0]--;
      rest = left - ride_bytes();
    end
    op = PAGE_4K - ride_made() - ((rest <= 16) ? rest - 1 : rest - 2);
    train_gaps(count);
    slen = 0;
    put_seq(20, $urandom_range(1, 20), op - 20);
    start = slen;
    put_ride(op, fault, at, 1);
    put_last_bytes(rest);
    name = $sformatf("%s on rider %0d of literals %0d, %0d, %0d, %0d behind %0d and %0d, %0d input bytes left",
                     RIDE_NAMES[fault], at + 1, ride_literals[2], ride_literals[3], ride_literals[4],
                     ride_literals[5], ride_literals[0], ride_literals[1], slen - start);
    check_built(name, "input bytes left", slen - start, left);
    run(name, PAGE_4K);
  endtask

  // The pair a, b starts with the given room left. Four-byte matches behind
  // the train keep the input left above the window.
  task automatic ride_page_end(input int unsigned combo, input int unsigned fault,
                               input int unsigned at, input int unsigned room,
                               input int unsigned count);
    int unsigned made;
    int unsigned rest;
    int unsigned final_literals;
    int unsigned fours;
    int unsigned op;
    string name;
    draw_ride(combo, fault, at, 6);
    shrink_ride(fault, at, 1000, room - 8);
    made = ride_made();
    rest = room - made;
    final_literals = 8 + (rest - 8) % 4;
    fours = (rest - final_literals) / 4;
    op = PAGE_4K - room;
    train_gaps(count);
    slen = 0;
    put_seq(20, $urandom_range(1, 20), op - 20);
    put_ride(op, fault, at, 1);
    op += made;
    for (int i = 0; i < int'(fours); i++) begin
      put_seq(0, word_offset(op), 4);
      op += 4;
    end
    put_seq(final_literals, -1, 0);
    name = $sformatf("%s on rider %0d of literals %0d, %0d, %0d, %0d behind %0d and %0d, %0d bytes of room left",
                     RIDE_NAMES[fault], at + 1, ride_literals[2], ride_literals[3], ride_literals[4],
                     ride_literals[5], ride_literals[0], ride_literals[1], room);
    check_built(name, "page bytes", op + final_literals, PAGE_4K);
    run(name, PAGE_4K);
  endtask

  // The pair a, b near the page start, so that offsets reach page byte 0,
  // and with a dictionary its first byte, or one beyond.
  task automatic ride_page_start(input int unsigned combo, input int unsigned fault,
                                 input int unsigned at, input int unsigned dsize,
                                 input int unsigned count);
    int unsigned op;
    int unsigned extra;
    string name;
    cause_e expected;
    extra = 1;
    if (fault == RIDE_DICT_AT) extra = dsize;
    if (fault == RIDE_DICT_BEYOND) extra = dsize + 1;
    draw_ride(combo, fault, at, 18);
    train_gaps(count);
    slen = 0;
    put_seq(12, $urandom_range(1, 12), 4);
    op = 16;
    put_ride(op, fault, at, extra);
    op += ride_made();
    for (int i = 0; i < 16; i++) begin
      int unsigned literals;
      int unsigned length;
      literals = $urandom_range(3);
      length = $urandom_range(4, 18);
      put_seq(literals, word_offset(op + literals), length);
      op += literals + length;
    end
    put_page_end(op, PAGE_4K);
    name = $sformatf("%s on rider %0d of literals %0d, %0d, %0d, %0d behind %0d and %0d at the page start",
                     RIDE_NAMES[fault], at + 1, ride_literals[2], ride_literals[3], ride_literals[4],
                     ride_literals[5], ride_literals[0], ride_literals[1]);
    if (dsize == 0) begin
      run(name, PAGE_4K);
    end else begin
      expected = (fault == RIDE_DICT_BEYOND) ? CAUSE_OFFSET_BEGIN : CAUSE_NONE;
      run_dict_model($sformatf("%s, %0d-byte dictionary", name, dsize), PAGE_4K, dsize, expected);
    end
  endtask

  // The longest a to d that can ride with the given room left: 18-byte
  // matches and 24 literals, the most that leaves d within the 36 bytes the
  // parser sees. Where the room is short of them and the last literals,
  // short sequences follow so that the input left stays above the window,
  // and the model gives the cause.
  localparam int unsigned EDGE_A[4] = '{14, 10, 7, 12};
  task automatic ride_room_edge(input int unsigned room, input int unsigned shorter,
                                input int unsigned count);
    int unsigned op;
    int unsigned rest;
    int unsigned made;
    ride_count = 4;
    ride_literals = '{EDGE_A[shorter], 18 - EDGE_A[shorter], 3, 3, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    for (int i = 0; i < 4; i++) ride_length[i] = 18;
    made = ride_made();
    op = PAGE_4K - room;
    train_gaps(count);
    slen = 0;
    put_seq(20, $urandom_range(1, 20), op - 20);
    put_ride(op, RIDE_NONE, 0, 1);
    op += made;
    rest = (room > made) ? room - made : 0;
    if (rest < 5) begin
      // input enough to keep more than the window left at a
      for (int i = 0; i < 10; i++) put_seq(0, word_offset(op), 4);
      put_seq(5, -1, 0);
    end else if (rest < 12) begin
      put_seq(rest, -1, 0);
    end else begin
      while (rest >= 12) begin
        int unsigned length;
        length = (rest - 8 < 18) ? rest - 8 : $urandom_range(4, 18);
        put_seq(0, word_offset(op), length);
        op += length;
        rest -= length;
      end
      put_seq(rest, -1, 0);
    end
    run($sformatf("longest riders making %0d bytes, %0d bytes of room left", made, room), PAGE_4K);
  endtask

  task automatic ride_trains();
    int unsigned count;
    count = 0;
    // every mix of the first four, faults and places in turn
    for (int combo = 0; combo < 256; combo++) begin
      for (int place = 0; place < 3; place++) begin
        int unsigned fault;
        int unsigned at;
        fault = (combo + place) % RIDE_FAULTS;
        at = (combo / RIDE_FAULTS + place) % 4;
        case (place)
          0: ride_input_end(combo, fault, at, 60 + (combo + count) % 11, count);
          1: ride_page_end(combo, fault, at, 100 + (combo + count) % 41, count);
          default: ride_page_start(combo, fault, at, 0, count);
        endcase
        count++;
      end
    end
    // every fault and place at every input and room edge
    for (int left = 60; left <= 70; left++) begin
      for (int fault = 0; fault < RIDE_FAULTS; fault++) begin
        for (int at = 0; at < 4; at++) begin
          ride_input_end($urandom_range(255), fault, at, left, count);
          count++;
        end
      end
    end
    for (int room = 100; room <= 140; room++) begin
      for (int at = 0; at < 4; at++) begin
        ride_page_end($urandom_range(255), (room + at) % RIDE_FAULTS, at, room, count);
        count++;
      end
    end
    for (int room = 80; room <= 140; room++) begin
      for (int shorter = 0; shorter < 4; shorter++) begin
        ride_room_edge(room, shorter, count);
        count++;
      end
    end
    // offsets to a dictionary's first byte and one beyond
    for (int d = 0; d < 2; d++) begin
      new_dict(DICT_MAX);
      for (int at = 0; at < 4; at++) begin
        for (int n = 0; n < 8; n++) begin
          ride_page_start($urandom_range(255), RIDE_DICT_AT + n % 2, at, (d == 0) ? 64 : 4096,
                          count);
          count++;
        end
      end
    end
    beat_pct = 100;
    room_pct = 100;
  endtask

  // Pages made only of sequences of 0 to 3 literals and 4- to 6-byte
  // matches must make 16 bytes a step on average with the input and the
  // queue always ready. A 48-literal run and a 16-byte match open the page,
  // so that every offset can reach 48 bytes back.
  localparam int unsigned RATE_PAGES = 7;
  localparam int unsigned RATE_BYTES = 16;
  localparam string RATE_NAMES[RATE_PAGES] = '{
      "1+4", "0+4 and 1+4 in turn", "0+4 and 2+4 in turn", "3+4", "0+4 and 3+4 in turn",
      "0 to 3 literals and 4 to 6 at random", "0+4 and 3+6 in turn"
  };

  task automatic rate_page(input int unsigned kind);
    int unsigned op;
    int unsigned n;
    int unsigned start_cycle;
    int unsigned cycles;
    int unsigned bytes_per_step;
    beat_pct = 100;
    room_pct = 100;
    slen = 0;
    put_seq(48, 1, 16);
    op = 64;
    n = 0;
    while (op + 20 < PAGE_4K) begin
      int unsigned literals;
      int unsigned length;
      case (kind)
        0: begin literals = 1; length = 4; end
        1: begin literals = n % 2; length = 4; end
        2: begin literals = 2 * (n % 2); length = 4; end
        3: begin literals = 3; length = 4; end
        4: begin literals = 3 * (n % 2); length = 4; end
        5: begin literals = $urandom_range(3); length = $urandom_range(4, 6); end
        default: begin literals = 3 * (n % 2); length = 4 + 2 * (n % 2); end
      endcase
      put_seq(literals, $urandom_range(1, op - 48), length);
      op += literals + length;
      n++;
    end
    put_page_end(op, PAGE_4K);
    busy_cycles = 0;
    start_cycle = cycle_count;
    run($sformatf("rate page %s", RATE_NAMES[kind]), PAGE_4K);
    cycles = cycle_count - start_cycle;
    checks++;
    $display("rate page %s: %0d sequences, %0d steps, %0d cycles, %0d.%02d bytes a step", RATE_NAMES[kind],
             n, busy_cycles, cycles, PAGE_4K / busy_cycles, (100 * PAGE_4K / busy_cycles) % 100);
    if (PAGE_4K < RATE_BYTES * busy_cycles) begin
      errors++;
      $error("rate page %s: %0d steps for %0d bytes, fewer than %0d bytes a step", RATE_NAMES[kind],
             busy_cycles, PAGE_4K, RATE_BYTES);
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    start = 1'b0;
    halt = 1'b0;
    head = '0;
    src_len = '0;
    page_size = SIZE_W'(PAGE_4K);
    dict_bytes = '0;
    head_fixed = -1;
    beat_valid = 1'b0;
    beat_data = '0;
    seg_room = 1'b1;
    beat_pct = 100;
    room_pct = 100;
    beat_next = 0;
    beats_total = 0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // sequences a cycle on the pointer page
    lz4_stream(1, PAGE_4K);
    pair_cycles = 0;
    busy_cycles = 0;
    run("pointer page", PAGE_4K);
    checks++;
    if (pair_cycles * 2 < busy_cycles) begin
      errors++;
      $error("pointer page: %0d of %0d cycles carried two sequences", pair_cycles, busy_cycles);
    end
    $display("pointer page: %0d input bytes, %0d cycles pushed, %0d with two sequences", slen,
             busy_cycles, pair_cycles);

    // library streams and random corruption, input and room at random
    for (int n = 0; n < 400; n++) begin
      beat_pct = $urandom_range(20, 100);
      room_pct = $urandom_range(20, 100);
      lz4_stream(n % 4, (n % 10 == 9) ? PAGE_16K : PAGE_4K);
      case (n % 5)
        0: begin
        end
        1: stream[$urandom_range(slen-1)] ^= 8'h01 << $urandom_range(7);
        2: slen = $urandom_range(1, slen);
        3:
        for (int i = $urandom_range(slen - 1); i < int'(slen); i++)
        stream[i] = byte'($urandom_range(255));
        default: begin
          for (int k = 0; k < 4; k++) stream[$urandom_range(slen-1)] = byte'($urandom_range(255));
        end
      endcase
      run($sformatf("stream %0d", n), (n % 10 == 9) ? PAGE_16K : PAGE_4K);
    end

    // length extensions at the input and page boundaries
    foreach (EXT_RUNS[r]) begin
      for (int delta = -2; delta <= 2; delta++) begin
        int unsigned literals;
        literals = 15 + EXT_RUNS[r];
        slen = 0;
        put(8'hF1);
        put_ext(EXT_RUNS[r]);
        for (int i = 0; i < int'(literals); i++) put($urandom_range(255));
        put(1);
        put(0);
        slen = slen - 2 + delta;
        run($sformatf("literal run %0d, input %0d", literals, delta), PAGE_4K);

        slen = 0;
        put(8'h2F);
        put(7);
        put(9);
        put(2);
        put(0);
        put_ext(EXT_RUNS[r]);
        for (int i = 0; i < 5; i++) put($urandom_range(255));
        slen = slen - 5 + 2 + delta;
        run($sformatf("match run %0d, input %0d", 19 + EXT_RUNS[r], delta), PAGE_4K);
      end
    end
    for (int delta = -2; delta <= 2; delta++) begin
      slen = 0;
      put(8'hF0);
      put_ext(PAGE_4K - 15 + delta);
      for (int i = 0; i < int'(PAGE_4K) + delta; i++) put($urandom_range(255));
      run($sformatf("page-long literal run %0d", delta), PAGE_4K);

      slen = 0;
      put(8'h4F);
      for (int i = 0; i < 4; i++) put($urandom_range(255));
      put(4);
      put(0);
      put_ext(PAGE_4K - 5 - 4 - 19 + delta);
      put(8'h50);
      for (int i = 0; i < 5; i++) put($urandom_range(255));
      run($sformatf("page-long match %0d", delta), PAGE_4K);
    end

    // short random token soup, where every rule fires near its boundary
    for (int n = 0; n < 400; n++) begin
      slen = $urandom_range(1, 24);
      for (int i = 0; i < int'(slen); i++) begin
        case ($urandom_range(
            5
        ))
          0: stream[i] = 8'hff;
          1: stream[i] = 8'h00;
          2: stream[i] = byte'($urandom_range(15)) << 4 | byte'($urandom_range(15));
          default: stream[i] = byte'($urandom_range(255));
        endcase
      end
      run($sformatf("soup %0d", n), PAGE_4K);
    end

    // 64 KB pages: library streams, then literal runs and matches over the
    // whole page, whose extensions take 256 bytes of 255, with the input
    // and the page ending two bytes either side
    for (int n = 0; n < 20; n++) begin
      beat_pct = $urandom_range(20, 100);
      room_pct = $urandom_range(20, 100);
      lz4_stream(n % 4, PAGE_64K);
      case (n % 5)
        0: begin
        end
        1: stream[$urandom_range(slen-1)] ^= 8'h01 << $urandom_range(7);
        2: slen = $urandom_range(1, slen);
        3:
        for (int i = $urandom_range(slen - 1); i < int'(slen); i++)
        stream[i] = byte'($urandom_range(255));
        default: begin
          for (int k = 0; k < 4; k++) stream[$urandom_range(slen-1)] = byte'($urandom_range(255));
        end
      endcase
      run($sformatf("64 KB stream %0d", n), PAGE_64K);
    end
    beat_pct = 100;
    room_pct = 100;
    for (int delta = -2; delta <= 2; delta++) begin
      slen = 0;
      put(8'hF0);
      put_ext(PAGE_64K - 15 + delta);
      for (int i = 0; i < int'(PAGE_64K) + delta; i++) put($urandom_range(255));
      run($sformatf("64 KB page-long literal run %0d", delta), PAGE_64K);

      slen = 0;
      put(8'hF0);
      put_ext(PAGE_64K - 15);
      for (int i = 0; i < int'(PAGE_64K); i++) put($urandom_range(255));
      slen = slen + delta;
      run($sformatf("64 KB page-long literal run, input %0d", delta), PAGE_64K);

      slen = 0;
      put(8'h4F);
      for (int i = 0; i < 4; i++) put($urandom_range(255));
      put(4);
      put(0);
      put_ext(PAGE_64K - 5 - 4 - 19 + delta);
      put(8'h50);
      for (int i = 0; i < 5; i++) put($urandom_range(255));
      run($sformatf("64 KB page-long match %0d", delta), PAGE_64K);
    end

    // preset dictionaries, after every other stream so that those keep their draws
    marks_seen = 0;
    dictionary_tests();
    new_dict(DICT_MAX);
    dict_span_edges(64);
    dict_span_edges(4096);
    dict_span_edges(DICT_MAX);
    span_alignments();

    // the token step of 15 to 31 literals and the trains of zero-literal
    // sequences, after every earlier case so that those keep their draws
    span_grid();
    span_cuts();
    span_offsets();
    zero_trains();

    // whole sequences at the page end
    head_page_end();

    // riders with literals and the rate of short sequences, drawn last
    rider_steps = 0;
    rider_literals = 0;
    ride_trains();
    $display("rider trains: %0d steps of three or four sequences, %0d with literals ahead of and in c",
             rider_steps, rider_literals);
    checks++;
    if (rider_literals == 0) begin
      errors++;
      $error("rider trains: no third sequence with literals rode behind literals");
    end
    for (int kind = 0; kind < int'(RATE_PAGES); kind++) rate_page(kind);

    $display("dictionary matches: %0d marked as starting before the page, %0d marked wrongly",
             marks_seen, marks_wrong);
    checks++;
    if (marks_wrong != 0 || marks_seen == 0) begin
      errors++;
      $error("matches before the page marked wrongly");
    end

    if (errors != 0 || checks == 0) begin
      $fatal(1, "TEST FAILED tmc_dparse_tb, %0d errors in %0d checks", errors, checks);
    end
    $display("TEST PASSED tmc_dparse_tb, %0d checks", checks);
    $finish;
  end

endmodule
