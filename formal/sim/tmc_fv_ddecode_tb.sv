module tmc_fv_ddecode_tb;

  import tmc_pkg::*;
  import tmc_dlane_pkg::*;

  localparam int unsigned PAGE_BYTES = 256;
  localparam int unsigned JOBS = 600;
  localparam int unsigned STREAM_MAX = 512;
  localparam int unsigned JOB_CYCLES = 4000;
  localparam int unsigned DICT_BYTES = 64;

  logic                         clk;
  logic                         rst_n;
  int unsigned                  seed;
  int unsigned                  decoded_jobs;
  int unsigned                  failed_jobs;
  int unsigned                  stopped_jobs;
  int unsigned                  replica_reads;
  int unsigned                  four_reads;

  logic                         start;
  logic                         dict;
  int unsigned                  dict_jobs;
  logic        [BEAT_OFS_W-1:0] head;
  logic        [     LEN_W-1:0] src_len;
  logic                         beat_valid;
  logic        [    DATA_W-1:0] beat_data;
  logic                         stop;
  logic                         drain_end;
  logic                         line_send;
  logic        [    PAIR_W-1:0] rd_data      [FAR_READS];
  logic        [PAIR_WORDS-1:0] rd_single    [FAR_READS];
  logic        [PAIR_WORDS-1:0] rd_double    [FAR_READS];

  tmc_ddecode_fv #(
      .PAGE_BYTES(PAGE_BYTES),
      .DICT_BYTES(DICT_BYTES)
  ) u_fv (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_start     (start),
      .i_dict      (dict),
      .i_head      (head),
      .i_src_len   (src_len),
      .i_beat_valid(beat_valid),
      .i_beat_data (beat_data),
      .i_stop      (stop),
      .i_drain_end (drain_end),
      .i_line_send (line_send),
      .i_rd_data   (rd_data),
      .i_rd_single (rd_single),
      .i_rd_double (rd_double)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // stream bytes, with the source starting at byte head of the first beat
  byte unsigned stream   [STREAM_MAX];
  int unsigned  stream_len;
  int unsigned  beats_sent;

  function automatic void put_length(input int unsigned extra);
    int unsigned rest;
    rest = extra;
    while (rest >= 255) begin
      stream[stream_len++] = 8'd255;
      rest -= 255;
    end
    stream[stream_len++] = 8'(rest);
  endfunction

  // An LZ4 block of one page: random sequences under the end-of-block
  // rules, then the last literals. A quarter of the pages are made of
  // sequences of 0 to 3 literals and 4- to 6-byte matches, far back where
  // the page allows, so that one issue can take four far matches.
  function automatic void make_stream();
    int unsigned op;
    int unsigned lits;
    int unsigned match;
    int unsigned offset;
    int unsigned token_at;
    logic        short_far;
    stream_len = 0;
    op = 0;
    short_far = ($urandom_range(3) == 0);
    while (PAGE_BYTES - op > MFLIMIT + MIN_MATCH && (short_far || $urandom_range(9) != 0)) begin
      lits = $urandom_range(0, (op == 0) ? 20 : 8);
      if ($urandom_range(7) == 0) begin
        lits = $urandom_range(14, 40);
      end
      if (short_far) begin
        lits = $urandom_range(0, 3);
      end
      if (op + lits == 0) begin
        lits = 1;
      end
      if (op + lits > PAGE_BYTES - MFLIMIT) begin
        break;
      end
      match = $urandom_range(MIN_MATCH, ($urandom_range(3) == 0) ? 60 : 20);
      if (short_far) begin
        match = $urandom_range(MIN_MATCH, MIN_MATCH + 2);
      end
      if (op + lits + match > PAGE_BYTES - LAST_LITERALS) begin
        match = PAGE_BYTES - LAST_LITERALS - op - lits;
      end
      if (match < MIN_MATCH) begin
        break;
      end
      offset = $urandom_range(1, op + lits);
      if ($urandom_range(3) == 0) begin
        offset = $urandom_range(1, (op + lits < 16) ? op + lits : 16);
      end
      // a dictionary job also reaches back into its dictionary
      if (dict && $urandom_range(2) == 0) begin
        offset = op + lits + $urandom_range(1, DICT_BYTES);
      end
      if (short_far && op + lits > WINDOW_BYTES) begin
        offset = $urandom_range(WINDOW_BYTES + 1, op + lits + (dict ? DICT_BYTES : 0));
      end
      token_at = stream_len++;
      stream[token_at] = 8'({((lits < 15) ? lits : 15), 4'(0)} | ((match - MIN_MATCH < 15) ? match - MIN_MATCH : 15));
      if (lits >= 15) begin
        put_length(lits - 15);
      end
      for (int i = 0; i < lits; i++) begin
        stream[stream_len++] = 8'($urandom);
      end
      stream[stream_len++] = 8'(offset);
      stream[stream_len++] = 8'(offset >> 8);
      if (match - MIN_MATCH >= 15) begin
        put_length(match - MIN_MATCH - 15);
      end
      op += lits + match;
    end
    lits = PAGE_BYTES - op;
    stream[stream_len++] = 8'({((lits < 15) ? lits : 15), 4'(0)});
    if (lits >= 15) begin
      put_length(lits - 15);
    end
    for (int i = 0; i < lits; i++) begin
      stream[stream_len++] = 8'($urandom);
    end
  endfunction

  // bit flips, a truncation, a longer stated length or random bytes
  function automatic void corrupt_stream();
    case ($urandom_range(
        4
    ))
      0: begin
        for (int i = $urandom_range(1, 3); i > 0; i--) begin
          stream[$urandom_range(stream_len-1)] ^= 8'(1 << $urandom_range(7));
        end
      end
      1: stream_len = $urandom_range(stream_len - 1);
      2: begin
        for (int i = stream_len; i < stream_len + 8; i++) begin
          stream[i] = 8'($urandom);
        end
        stream_len += $urandom_range(1, 8);
      end
      3: begin
        stream_len = $urandom_range(1, 300);
        for (int i = 0; i < stream_len; i++) begin
          stream[i] = 8'($urandom);
        end
      end
      default: begin
        stream[$urandom_range(stream_len-1)] = 8'($urandom);
      end
    endcase
  endfunction

  function automatic logic [DATA_W-1:0] beat_at(input int unsigned beat);
    logic [DATA_W-1:0] data;
    int                at;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      at = int'(beat * BEAT_BYTES + b) - int'(head);
      data[8*b+:8] = (at >= 0 && at < int'(stream_len)) ? stream[at] : 8'($urandom);
    end
    return data;
  endfunction

  // seam stimulus: beats only of the source, the write side and far reads free
  always @(posedge clk) begin
    beat_valid <= 1'b0;
    if (rst_n && u_fv.beats_left_r != '0 && u_fv.state_r == u_fv.JS_RUN && $urandom_range(
            3
        ) != 0) begin
      int unsigned beat;
      beat = beats_sent;
      if (beat_valid && u_fv.beat_ready) begin
        beat++;
      end
      if (!(beat_valid && u_fv.beat_ready && u_fv.beats_left_r == 1)) begin
        beat_valid <= 1'b1;
        beat_data  <= beat_at(beat);
      end
    end
    if (beat_valid && u_fv.beat_ready) begin
      beats_sent <= beats_sent + 1;
    end
    line_send <= ($urandom_range(2) != 0);
    drain_end <= ($urandom_range(3) == 0);
    stop <= ($urandom_range(999) == 0);
    for (int p = 0; p < FAR_READS; p++) begin
      for (int w = 0; w < PAIR_W / 32; w++) begin
        rd_data[p][32*w+:32] <= $urandom;
      end
      rd_single[p] <= '0;
      rd_double[p] <= '0;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    decoded_jobs = 0;
    dict_jobs = 0;
    dict = 1'b0;
    failed_jobs = 0;
    stopped_jobs = 0;
    replica_reads = 0;
    four_reads = 0;
    start = 1'b0;
    beat_valid = 1'b0;
    beats_sent = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int job = 0; job < JOBS; job++) begin
      int unsigned cycles;
      dict = (job % 2 == 1);
      make_stream();
      if ($urandom_range(2) == 0) begin
        corrupt_stream();
      end
      #1;
      head    = BEAT_OFS_W'($urandom);
      src_len = LEN_W'(stream_len);
      start   = 1'b1;
      beats_sent = 0;
      @(posedge clk);
      #1 start = 1'b0;
      cycles = 0;
      @(posedge clk);
      #1;
      while (u_fv.state_r != u_fv.JS_IDLE && cycles < JOB_CYCLES) begin
        if (u_fv.state_r == u_fv.JS_RUN && u_fv.decoded) begin
          decoded_jobs++;
        end
        if (u_fv.state_r == u_fv.JS_RUN && u_fv.parse_err_valid) begin
          failed_jobs++;
        end
        if (u_fv.state_r == u_fv.JS_RUN && stop && !u_fv.parse_err_valid) begin
          stopped_jobs++;
        end
        if (u_fv.rd_en[READ_A1] || u_fv.rd_en[READ_A2]) begin
          replica_reads++;
        end
        if (u_fv.rd_en[READ_A] && u_fv.rd_en[READ_B] && u_fv.rd_en[READ_A1] && u_fv.rd_en[READ_A2]) begin
          four_reads++;
        end
        @(posedge clk);
        #1;
        cycles++;
      end
      if (dict) begin
        dict_jobs++;
      end
      if (cycles >= JOB_CYCLES) begin
        $fatal(1, "TEST FAILED tmc_fv_ddecode_tb, job %0d did not end", job);
      end
      if ($urandom_range(49) == 0) begin
        #1 rst_n = 1'b0;
        @(posedge clk);
        #1 rst_n = 1'b1;
      end
    end
    if (decoded_jobs < 200 || failed_jobs < 100) begin
      $fatal(1, "TEST FAILED tmc_fv_ddecode_tb, only %0d decoded and %0d failed jobs",
             decoded_jobs, failed_jobs);
    end
    if (four_reads < 10) begin
      $fatal(1, "TEST FAILED tmc_fv_ddecode_tb, only %0d cycles reading all four ports", four_reads);
    end
    $display(
        "TEST PASSED tmc_fv_ddecode_tb, %0d decoded, %0d decode errors, %0d stopped, %0d with a dictionary, %0d cycles reading a replica row, %0d reading all four ports",
        decoded_jobs, failed_jobs, stopped_jobs, dict_jobs, replica_reads, four_reads);
    $finish;
  end

endmodule
