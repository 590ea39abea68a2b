module tmc_dlane_fuzz_tb;

  import tmc_pkg::*;
  import tmc_dlane_pkg::*;

  localparam int unsigned MAXB = 70000;

  import "DPI-C" function void dpi_stream_set(
    input int index,
    input int value
  );
  import "DPI-C" function int dpi_model_page_get(input int index);
  import "DPI-C" function void dpi_dict_set(
    input int index,
    input int value
  );
  import "DPI-C" function int dpi_model_decode(
    input  int length,
    input  int page_size,
    output int cause,
    output int consumed
  );
  import "DPI-C" function int dpi_model_decode_dict(
    input  int length,
    input  int page_size,
    input  int dict_size,
    output int cause,
    output int consumed
  );
  import "DPI-C" function int dpi_lz4_decompress(
    input int length,
    input int page_size
  );
  import "DPI-C" function int dpi_lz4_decompress_dict(
    input int length,
    input int page_size,
    input int dict_size
  );
  import "DPI-C" function int dpi_lz4_page_get(input int index);

  logic clk;
  logic rst_n;
  logic start;
  logic drain;
  logic halt;
  logic [BEAT_OFS_W-1:0] head;
  logic [LEN_W-1:0] src_len;
  logic [SIZE_W-1:0] page_size;
  logic [SIZE_W-1:0] dict_bytes;
  logic dict;

  logic beat_valid;
  logic [DATA_W-1:0] beat_data;
  logic beat_ready;

  logic seg_room;
  logic [PUSH_COUNT_W-1:0] push_count;
  dseg_t push_seg[SLOTS];
  logic [SLOTS-1:0] late_mark;
  logic parse_done;
  logic parse_err;
  cause_e parse_cause;
  logic starved;
  logic [LEN_W-1:0] ip;
  logic retract;

  logic seg_empty;
  logic [SEGQ_COUNT_W-1:0] seg_count;
  dseg_t seg_head[SLOTS];
  logic [PUSH_COUNT_W-1:0] pop_count;

  logic [WLINES_COUNT_W-1:0] line_free;
  logic replica;
  logic rd_en[FAR_READS];
  logic [BANK_ADDR_W-1:0] rd_even_addr[FAR_READS];
  logic [BANK_ADDR_W-1:0] rd_odd_addr[FAR_READS];
  logic [PAIR_W-1:0] rd_data[FAR_READS];
  logic [PAIR_WORDS-1:0] rd_single[FAR_READS];
  logic [PAIR_WORDS-1:0] rd_double[FAR_READS];
  logic line_valid;
  logic [LINE_IDX_W-1:0] line_idx;
  logic [LINE_W-1:0] line_data;
  logic [PAIR_W-1:0] line_pair;
  logic ecc_corr;
  logic ecc_err;
  logic ecc_dict;
  logic load_valid;
  logic load_high;
  logic [LINE_IDX_W-1:0] load_line;
  logic [DATA_W-1:0] load_data;
  logic load_wr;
  logic copy_blocked;
  logic copy_idle;
  logic [SIZE_W-1:0] copy_op;

  tmc_dparse u_dparse (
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
      .o_done      (parse_done),
      .o_err_valid (parse_err),
      .o_err_cause (parse_cause),
      .o_starved   (starved),
      .o_ip        (ip),
      .o_retract   (retract)
  );

  tmc_dsegq u_dsegq (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_flush     (start || drain),
      .i_push_count(push_count),
      .i_push_seg  (push_seg),
      .i_late_mark (late_mark),
      .i_retract   (retract),
      .o_room      (seg_room),
      .o_empty     (seg_empty),
      .o_count     (seg_count),
      .o_head      (seg_head),
      .i_pop_count (pop_count)
  );

  tmc_dcopy u_dcopy (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start       (start),
      .i_flush       (drain),
      .i_page_size   (page_size),
      .i_dict        (dict),
      .i_dict_bytes  (dict_bytes),
      .i_seg_count   (seg_count),
      .i_seg         (seg_head),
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
      .o_blocked     (copy_blocked),
      .o_idle        (copy_idle),
      .o_op          (copy_op)
  );

  tmc_dobuf u_dobuf (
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

  int unsigned errors;
  int unsigned checks;
  byte unsigned stream[MAXB];
  int unsigned slen;
  byte unsigned dict_mem[DICT_MAX];
  byte unsigned model_page[PAGE_64K];
  logic [7:0] shadow[PAGE_64K];
  int unsigned shadow_len;
  int model_produced;
  int model_cause;
  int unsigned beat_pct;
  int unsigned drain_pct;
  int unsigned beat_next;
  int unsigned beats_total;
  int unsigned held_count;
  dseg_t held_seg[SLOTS];
  int unsigned held_lines;
  int unsigned lines_seen;
  int unsigned next_line;
  int unsigned errs_seen;
  cause_e cause_seen;
  int unsigned job_errors;
  string job_name;

  // tallies
  longint unsigned sequences;
  longint unsigned rider_steps;
  longint unsigned rider_literals;
  longint unsigned four_steps;
  longint unsigned retracts;
  longint unsigned marks_seen;
  longint unsigned port_reads[FAR_READS];
  longint unsigned cycles;
  int unsigned cause_jobs[7];
  int unsigned kind_jobs[4];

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
  end

  function automatic void fail(input string what);
    errors++;
    job_errors++;
    if (job_errors <= 4) $error("%s: %s", job_name, what);
  endfunction

  // pushes applied to a shadow page a cycle later, unless taken back then
  always @(posedge clk) begin
    if (rst_n) begin
      cycles++;
      if (beat_valid && beat_ready) beat_next++;
      if (retract && held_count != 0) retracts++;
      if (!retract) begin
        for (int s = 0; s < int'(held_count); s++) begin
          dseg_t g;
          g = held_seg[s];
          if (g.lits > 5'(LIT_BYTES)) fail($sformatf("segment of %0d literals", g.lits));
          for (int i = 0; i < int'(g.lits) && shadow_len < PAGE_64K; i++) begin
            shadow[shadow_len] = g.data[8*i+:8];
            shadow_len++;
          end
          if (g.is_match) begin
            sequences++;
            if (int'(g.len) < int'(g.lits) + int'(MIN_MATCH)) begin
              fail($sformatf("match segment of %0d bytes with %0d literals", g.len, g.lits));
            end
            if (late_mark[s] != (dict_bytes != 0 && int'(g.offset) > int'(shadow_len))) begin
              fail($sformatf("mark %0d on slot %0d, offset %0d at %0d", late_mark[s], s, g.offset,
                             shadow_len));
            end
            if (late_mark[s]) marks_seen++;
            for (int i = int'(g.lits); i < int'(g.len) && shadow_len < PAGE_64K; i++) begin
              int from;
              from = int'(shadow_len) - int'(g.offset);
              shadow[shadow_len] = (from >= 0) ? shadow[from]
                                 : ((int'(dict_bytes) + from >= 0) ? dict_mem[int'(dict_bytes)+from] : 8'hxx);
              shadow_len++;
            end
          end else if (g.len != SIZE_W'(g.lits) || g.lits == '0) begin
            fail($sformatf("literal segment of %0d bytes counts %0d literals", g.len, g.lits));
          end
        end
      end
      held_count = int'(push_count);
      held_seg   = push_seg;
      if (push_count >= 3'd3 && !parse_err) begin
        rider_steps++;
        if (push_seg[2].lits != 0 || (push_count == 3'd4 && push_seg[3].lits != 0)) rider_literals++;
        if (push_count == 3'd4) four_steps++;
      end
      if (parse_err) begin
        errs_seen++;
        cause_seen = parse_cause;
      end
      for (int p = 0; p < FAR_READS; p++) if (rd_en[p]) port_reads[p]++;
    end
  end

  // lines against the model's page, through a write side that drains at random
  always @(posedge clk) begin
    if (!rst_n || start) begin
      held_lines <= 0;
    end else begin
      int unsigned next;
      next = held_lines;
      if (line_valid) begin
        lines_seen++;
        if (int'(line_idx) != int'(next_line)) begin
          fail($sformatf("line %0d written, %0d expected", line_idx, next_line));
        end
        next_line = int'(line_idx) + 1;
        if (64 * (int'(line_idx) + 1) > model_produced) begin
          fail($sformatf("line %0d written, the model makes %0d bytes", line_idx, model_produced));
        end else begin
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (line_data[8*b+:8] != model_page[64*int'(line_idx)+b]) begin
              fail($sformatf("line %0d byte %0d is %h, model %h", line_idx, b, line_data[8*b+:8],
                             model_page[64*int'(line_idx)+b]));
              break;
            end
          end
        end
        next++;
        if (next > WLINES) fail("line written without room");
      end
      if (next != 0 && $urandom_range(99) < drain_pct) next--;
      held_lines <= next;
    end
  end

  assign line_free = WLINES_COUNT_W'(WLINES - held_lines);

  always @(posedge clk) begin
    if (rst_n && (ecc_corr || ecc_err)) fail("history error on clean RAM");
  end

  // stream writing
  task automatic put(input int unsigned value);
    if (slen < MAXB) stream[slen] = byte'(value);
    slen++;
  endtask

  task automatic put_ext(input int unsigned value);
    while (value >= 255) begin
      put(255);
      value -= 255;
    end
    put(value);
  endtask

  int unsigned alphabet;

  task automatic put_lits(input int unsigned count);
    for (int i = 0; i < int'(count); i++) put($urandom_range(alphabet - 1));
  endtask

  int unsigned seq_offset_at[$];
  int unsigned seq_match_at[$];

  task automatic put_seq(input int unsigned lits, input int unsigned offset,
                         input int unsigned length, input int unsigned at);
    int unsigned field;
    field = length - MIN_MATCH;
    put(((lits >= 15 ? 15 : lits) << 4) | (field >= 15 ? 15 : field));
    if (lits >= 15) put_ext(lits - 15);
    put_lits(lits);
    seq_offset_at.push_back(slen);
    seq_match_at.push_back(at + lits);
    put(offset & 255);
    put(offset >> 8);
    if (field >= 15) put_ext(field - 15);
  endtask

  task automatic put_last(input int unsigned lits);
    put((lits >= 15 ? 15 : lits) << 4);
    if (lits >= 15) put_ext(lits - 15);
    put_lits(lits);
  endtask

  int unsigned recent[8];

  function automatic int unsigned draw_lits(input int unsigned style);
    int unsigned r;
    r = $urandom_range(99);
    if (style == 0) return $urandom_range(3);
    if (r < 70) return $urandom_range(3);
    if (r < 85) return $urandom_range(4, 14);
    if (r < 95) return $urandom_range(15, 40);
    return $urandom_range(41, 300);
  endfunction

  function automatic int unsigned draw_length(input int unsigned style);
    int unsigned r;
    r = $urandom_range(99);
    if (style == 0) return $urandom_range(4, 6);
    if (r < 80) return $urandom_range(4, 18);
    if (r < 95) return $urandom_range(19, 64);
    return $urandom_range(65, 600);
  endfunction

  // offset of a match at position at, with the dictionary behind the page
  function automatic int unsigned draw_offset(input int unsigned at, input int unsigned dsize,
                                              input int unsigned offset_mix);
    int unsigned reach;
    int unsigned r;
    int unsigned offset;
    reach = at + dsize;
    if (reach > 65535) reach = 65535;
    r = $urandom_range(99);
    case (offset_mix)
      0: offset = (r < 50) ? $urandom_range(1, 15) : $urandom_range(16, 128);
      1: offset = $urandom_range(129, 4096);
      3: offset = $urandom_range(129, (reach > 129) ? reach : 129);
      default: begin
        if (r < 20) offset = $urandom_range(1, 15);
        else if (r < 40) offset = $urandom_range(16, 128);
        else if (r < 70) offset = $urandom_range(129, reach > 129 ? reach : 129);
        else if (r < 80) offset = recent[$urandom_range(7)];
        else if (r < 88) offset = at;
        else if (r < 94 && dsize != 0) offset = at + $urandom_range(1, dsize);
        else offset = (reach > 16) ? reach - $urandom_range(0, 16) : reach;
      end
    endcase
    if (offset > reach) offset = $urandom_range(1, reach);
    if (offset == 0) offset = 1;
    return offset;
  endfunction

  // A stream for a page of size bytes, written as sequences of its own
  // rather than by a compressor, so every offset and length class appears.
  // The target may miss the page size by a few bytes to reach its end rules.
  task automatic make_stream(input int unsigned size, input int unsigned dsize,
                             input int unsigned style, input int unsigned offset_mix,
                             input int signed miss);
    int unsigned at;
    int unsigned target;
    slen = 0;
    at = 0;
    seq_offset_at.delete();
    seq_match_at.delete();
    target = int'(size) + miss;
    foreach (recent[i]) recent[i] = $urandom_range(1, 3000);
    forever begin
      int unsigned lits;
      int unsigned length;
      int unsigned offset;
      lits = draw_lits(style);
      length = draw_length(style);
      if (at + dsize + lits == 0) lits = 1;
      if (at + lits + MFLIMIT > target || at + lits + length + LAST_LITERALS > target) begin
        if ($urandom_range(3) == 0 && at + lits + length + LAST_LITERALS <= target + 8) begin
          // a last match near or past the end rules
        end else begin
          put_last(target > at ? target - at : 0);
          break;
        end
      end
      offset = draw_offset(at + lits, dsize, offset_mix);
      recent[$urandom_range(7)] = offset;
      put_seq(lits, offset, length, at);
      at += lits + length;
      if (slen > MAXB - 400) break;
    end
  endtask

  // random damage, aimed at the riders
  task automatic corrupt(input int unsigned kind, input int unsigned dsize);
    case (kind)
      1: begin
        repeat ($urandom_range(1, 3)) stream[$urandom_range(slen - 1)] = byte'($urandom_range(255));
      end
      2: begin
        int unsigned cut;
        cut = ($urandom_range(1) == 0) ? $urandom_range(1, 80) : $urandom_range(1, slen - 1);
        if (cut >= slen) cut = slen - 1;
        slen -= cut;
      end
      3: begin
        repeat ($urandom_range(1, 40)) put($urandom_range(255));
      end
      4: begin
        int unsigned at;
        at = $urandom_range(slen - 1);
        stream[at] = 8'h00;
        if (at + 1 < slen) stream[at+1] = byte'($urandom_range(1) ? 0 : $urandom_range(255));
      end
      5: begin
        int unsigned k;
        int unsigned offset;
        if (seq_offset_at.size() != 0) begin
          repeat ($urandom_range(1, 2)) begin
            k = $urandom_range(seq_offset_at.size() - 1);
            case ($urandom_range(3))
              0: offset = 0;
              1: offset = seq_match_at[k] + dsize + 1;
              2: offset = seq_match_at[k] + dsize;
              default: offset = seq_match_at[k] + dsize + $urandom_range(2, 300);
            endcase
            if (offset > 65535) offset = 65535;
            stream[seq_offset_at[k]] = byte'(offset & 255);
            stream[seq_offset_at[k]+1] = byte'(offset >> 8);
          end
        end
      end
      default: begin
      end
    endcase
  endtask

  // a dictionary, loaded through the copy engine as the lane does
  int unsigned held_dict;

  task automatic load_dict(input int unsigned dsize);
    for (int i = 0; i < int'(dsize); i++) begin
      dict_mem[i] = byte'($urandom_range(alphabet - 1));
      dpi_dict_set(i, int'(dict_mem[i]));
    end
    for (int beat = 0; beat < int'(dsize) / BEAT_BYTES; beat++) begin
      @(negedge clk);
      load_valid = ($urandom_range(3) != 0);
      while (!load_valid) begin
        @(negedge clk);
        load_valid = ($urandom_range(3) != 0);
      end
      load_high = beat[0];
      load_line = LINE_IDX_W'(1024 - int'(dsize) / LINE_BYTES + beat / 2);
      for (int b = 0; b < BEAT_BYTES; b++) load_data[8*b+:8] = dict_mem[BEAT_BYTES*beat+b];
    end
    @(negedge clk);
    load_valid = 1'b0;
    repeat (3) @(negedge clk);
    held_dict = dsize;
  endtask

  task automatic run_job(input int unsigned size, input int unsigned dsize, input int unsigned style,
                         input int unsigned offset_mix, input int signed miss,
                         input int unsigned damage);
    int cause;
    int consumed;
    int lz4_produced;
    int unsigned wait_cycles;
    job_errors = 0;
    job_name = $sformatf("page %0d, dictionary %0d, style %0d, offsets %0d, miss %0d, damage %0d",
                         size, dsize, style, offset_mix, miss, damage);
    if (dsize != 0 && (held_dict != dsize || $urandom_range(7) == 0)) begin
      dict = 1'b1;
      dict_bytes = SIZE_W'(dsize);
      load_dict(dsize);
    end
    make_stream(size, dsize, style, offset_mix, miss);
    corrupt(damage, dsize);
    if (slen == 0) slen = 1;
    for (int i = 0; i < int'(slen); i++) dpi_stream_set(i, int'(stream[i]));
    if (dsize != 0) begin
      model_produced = dpi_model_decode_dict(int'(slen), int'(size), int'(dsize), cause, consumed);
      lz4_produced = dpi_lz4_decompress_dict(int'(slen), int'(size), int'(dsize));
    end else begin
      model_produced = dpi_model_decode(int'(slen), int'(size), cause, consumed);
      lz4_produced = dpi_lz4_decompress(int'(slen), int'(size));
    end
    model_cause = cause;
    for (int i = 0; i < model_produced && i < PAGE_64K; i++) begin
      model_page[i] = byte'(dpi_model_page_get(i));
    end
    // the library is laxer at the end rules, so it is compared only where both decode
    if (cause == 0 && lz4_produced == int'(size)) begin
      for (int i = 0; i < int'(size); i++) begin
        if (dpi_lz4_page_get(i) != int'(model_page[i])) begin
          fail($sformatf("model and library differ at byte %0d", i));
          break;
        end
      end
    end
    cause_jobs[cause]++;

    head = BEAT_OFS_W'($urandom_range(31));
    src_len = LEN_W'(slen);
    page_size = SIZE_W'(size);
    dict = (dsize != 0);
    dict_bytes = SIZE_W'(dsize);
    beats_total = (int'(head) + slen + 31) / 32;
    beat_next = 0;
    shadow_len = 0;
    held_count = 0;
    errs_seen = 0;
    lines_seen = 0;
    next_line = 0;
    @(negedge clk);
    start = 1'b1;
    halt = 1'b0;
    @(negedge clk);
    start = 1'b0;
    wait_cycles = 0;
    forever begin
      @(negedge clk);
      wait_cycles++;
      if (errs_seen != 0 && seg_empty && copy_idle) break;
      if (parse_done && seg_empty && copy_idle && copy_op == SIZE_W'(size)) break;
      if (wait_cycles > 20 * (slen + size) + 1000) begin
        fail($sformatf("hung, ip %0d of %0d, op %0d, %0d lines", ip, slen, copy_op, lines_seen));
        break;
      end
    end
    repeat (8) @(negedge clk);
    halt = 1'b1;
    drain = 1'b1;
    @(negedge clk);
    drain = 1'b0;
    @(negedge clk);

    checks++;
    if (cause == 0) begin
      if (errs_seen != 0) begin
        fail($sformatf("cause %0d, the model decodes the page", cause_seen));
      end else if (ip != LEN_W'(slen) || shadow_len != size || lines_seen != size / LINE_BYTES) begin
        fail($sformatf("ip %0d of %0d, %0d bytes pushed, %0d lines", ip, slen, shadow_len,
                       lines_seen));
      end
    end else if (errs_seen != 1 || int'(cause_seen) != cause) begin
      fail($sformatf("%0d errors, cause %0d, model cause %0d", errs_seen, cause_seen, cause));
    end
    if (int'(shadow_len) > model_produced) begin
      fail($sformatf("%0d bytes pushed, the model makes %0d", shadow_len, model_produced));
    end
    for (int i = 0; i < int'(shadow_len) && i < model_produced; i++) begin
      if (shadow[i] !== model_page[i]) begin
        fail($sformatf("pushed byte %0d is %h, model %h", i, shadow[i], model_page[i]));
        break;
      end
    end
    if (job_errors != 0) begin
      $display("failed job: %s, head %0d, %0d stream bytes, beats %0d%%, drain %0d%%", job_name,
               head, slen, beat_pct, drain_pct);
      if (job_errors <= 1) begin
        for (int i = 0; i < int'(slen) && i < 96; i++) $write("%02h", stream[i]);
        $write("\n");
      end
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned jobs;
    int unsigned fixed_page;
    int fixed_style;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 200;
    if (!$value$plusargs("page=%d", fixed_page)) fixed_page = 0;
    if (!$value$plusargs("style=%d", fixed_style)) fixed_style = -1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    start = 1'b0;
    drain = 1'b0;
    halt = 1'b1;
    dict = 1'b0;
    dict_bytes = '0;
    page_size = SIZE_W'(PAGE_4K);
    src_len = '0;
    head = '0;
    load_valid = 1'b0;
    load_high = 1'b0;
    load_line = '0;
    load_data = '0;
    held_dict = 0;
    beat_pct = 100;
    drain_pct = 100;
    alphabet = 256;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    for (int n = 0; n < int'(jobs); n++) begin
      int unsigned size;
      int unsigned dsize;
      int unsigned r;
      int unsigned style;
      int unsigned damage;
      int signed miss;
      r = $urandom_range(99);
      size = (r < 70) ? PAGE_4K : ((r < 90) ? PAGE_16K : PAGE_64K);
      if (fixed_page != 0) size = fixed_page;
      dsize = 0;
      if (size != PAGE_64K && $urandom_range(3) == 0) begin
        dsize = 64 * (($urandom_range(1) == 0) ? $urandom_range(1, 4) : $urandom_range(1, 256));
      end
      if (size == PAGE_64K) held_dict = 0;
      style = (fixed_style >= 0) ? fixed_style : $urandom_range(1);
      alphabet = ($urandom_range(2) == 0) ? 4 : 256;
      r = $urandom_range(99);
      damage = (r < 60) ? 0 : ((r < 68) ? 1 : ((r < 74) ? 2 : ((r < 77) ? 3 : ((r < 80) ? 4 : 5))));
      miss = ($urandom_range(9) == 0) ? $signed($urandom_range(80)) - 40 : 0;
      beat_pct = ($urandom_range(2) == 0) ? $urandom_range(20, 100) : 100;
      drain_pct = ($urandom_range(2) == 0) ? $urandom_range(10, 100) : 100;
      kind_jobs[style + 2 * (dsize != 0)]++;
      run_job(size, dsize, style, $urandom_range(3), miss, damage);
    end

    $display("%0d jobs: %0d match sequences, %0d steps of three or four (%0d of four, %0d with rider literals)",
             jobs, sequences, rider_steps, four_steps, rider_literals);
    $display("causes by the model: %p; kinds %p", cause_jobs, kind_jobs);
    $display("%0d retracts, %0d marked matches, far reads by port %p, %0d cycles", retracts,
             marks_seen, port_reads, cycles);
    if (errors != 0 || checks == 0) begin
      $fatal(1, "TEST FAILED tmc_dlane_fuzz_tb, %0d errors in %0d checks", errors, checks);
    end
    $display("TEST PASSED tmc_dlane_fuzz_tb, %0d checks", checks);
    $finish;
  end

endmodule
