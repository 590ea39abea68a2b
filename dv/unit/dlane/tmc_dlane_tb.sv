module tmc_dlane_tb;

  import tmc_pkg::*;

  // Cycle watchdog. A job may spend the specification's cycle bound plus
  // this margin in cycles that the testbench does not see as memory waits.
  // The margin covers the hand-off, the completion and the cycles that the
  // lane and the testbench count differently, and it is also the limit for
  // an idle lane to take the next job.
  localparam longint WATCHDOG_MARGIN = 1024;

  localparam int unsigned MAXB = 65856;
  localparam logic [47:0] SRC_BASE = 48'h0000_1000_0000;
  localparam logic [47:0] DST_BASE = 48'h0000_2000_0000;
  localparam int unsigned DST_SPAN = 3 * PAGE_64K;
  localparam int unsigned SRC_SPAN = 66560;
  // jobs of 4 KB and 16 KB pages refill only these spans, so that their
  // random draws stay those of the runs before the 64 KB pages
  localparam int unsigned DST_SPAN_SMALL = 3 * PAGE_16K;
  localparam int unsigned SRC_SPAN_SMALL = 20480;

  import "DPI-C" function void dpi_page_set(
    input int index,
    input int value
  );
  import "DPI-C" function void dpi_stream_set(
    input int index,
    input int value
  );
  import "DPI-C" function int dpi_stream_get(input int index);
  import "DPI-C" function int dpi_lz4_page_get(input int index);
  import "DPI-C" function int dpi_model_page_get(input int index);
  import "DPI-C" function int dpi_lz4_compress(input int page_size);
  import "DPI-C" function int dpi_lz4_decompress(
    input int length,
    input int page_size
  );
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
  import "DPI-C" function int dpi_page_crc32(input int length);
  import "DPI-C" function int dpi_stream_crc32(input int length);
  import "DPI-C" function int dpi_model_decompress(
    input  int length,
    input  int page_size,
    input  int check_stream_crc,
    input  int expected_stream_crc,
    input  int expected_page_crc,
    output int status,
    output int cause,
    output int page_crc,
    output int stream_crc
  );
  import "DPI-C" function int dpi_model_decompress_dict(
    input  int length,
    input  int page_size,
    input  int dict_size,
    input  int check_stream_crc,
    input  int expected_stream_crc,
    input  int expected_page_crc,
    output int status,
    output int cause,
    output int page_crc,
    output int stream_crc
  );

  logic       clk;
  logic       rst_n;
  logic       job_valid;
  djob_t      job;
  logic       job_ready;
  logic       idle;
  logic       stop_valid;
  job_id_t    stop_job;
  logic       err_valid;
  job_err_t   err;
  logic       done_valid;
  lane_done_t done;
  logic       rd_req_valid;
  rd_req_t    rd_req;
  logic       rd_req_ready;
  logic       rd_beat_valid;
  rd_beat_t   rd_beat;
  logic       aw_valid;
  wr_req_t    aw;
  logic       aw_ready;
  logic       w_valid;
  wr_beat_t   w;
  logic       w_ready;
  logic       ecc_corr;
  logic       dict_drop;

  tmc_dlane #(
      .LANE(0)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_job_valid    (job_valid),
      .i_job          (job),
      .o_job_ready    (job_ready),
      .o_idle         (idle),
      .i_stop_valid   (stop_valid),
      .i_stop_job     (stop_job),
      .o_err_valid    (err_valid),
      .o_err          (err),
      .o_done_valid   (done_valid),
      .o_done         (done),
      .o_rd_req_valid (rd_req_valid),
      .o_rd_req       (rd_req),
      .i_rd_req_ready (rd_req_ready),
      .i_rd_beat_valid(rd_beat_valid),
      .i_rd_beat      (rd_beat),
      .o_wr_aw_valid  (aw_valid),
      .o_wr_aw        (aw),
      .i_wr_aw_ready  (aw_ready),
      .o_wr_w_valid   (w_valid),
      .o_wr_w         (w),
      .i_wr_w_ready   (w_ready),
      .o_ecc_corr     (ecc_corr),
      .o_dict_drop    (dict_drop)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // test state
  int unsigned            errors;
  int unsigned            checks;
  int unsigned            jobs_run;
  longint unsigned        cycle;

  byte unsigned           src_mem          [SRC_SPAN];
  byte unsigned           dst_mem          [DST_SPAN];
  byte unsigned           stream           [    MAXB];
  byte unsigned           page             [PAGE_64K];
  byte unsigned           model_page       [PAGE_64K];

  // memory behaviour knobs
  int unsigned            rd_latency;
  int unsigned            rd_jitter;
  int unsigned            rd_ready_pct;
  int unsigned            aw_ready_pct;
  int unsigned            w_ready_pct;
  int                     err_beat;
  int                     err_burst;
  bit                     err_last_burst;
  axi_resp_e              err_resp;
  int                     src_align;

  // current job window
  logic            [47:0] cur_src;
  int unsigned            cur_len;
  logic            [47:0] cur_dst;
  int unsigned            cur_page;
  int unsigned            beats_seen;
  int unsigned            bursts_seen;
  pasid_t                 cur_pasid;
  bit                     fault_seen;
  logic            [47:0] fault_addr;
  logic            [47:0] last_burst_addr;
  longint unsigned        first_data_cycle;
  longint unsigned        last_w_cycle;
  int unsigned            ecc_corr_count;
  int unsigned            w_beats;
  int unsigned            w_zero_beats;
  int unsigned            err_pulses;
  job_err_t               err_seen;
  int unsigned            copy_waits;
  longint unsigned        memory_waits;
  longint                 bound_slack_max;

  // dictionary in memory and the lane's reads and drops of it
  localparam logic [47:0] DICT_BASE = 48'h0000_3000_0000;
  // the lane's allowance for a load beyond its beats
  localparam int DICT_DEPTH_TB = 16;
  byte unsigned        dict_mem       [DICT_MAX];
  int unsigned         cur_dict_len;
  logic         [47:0] cur_dict;
  int unsigned         dict_bursts;
  int unsigned         dict_drops;
  int                  dict_slack_max;
  int                  load_extra_max;
  // dictionary of the next run_job, none when zero
  int unsigned         run_dict_size;
  bit                  run_dict_load;
  lane_done_t          last_done;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // the specification's bound on a job's cycles not spent waiting on memory
  function automatic longint job_bound(input int unsigned length, input int unsigned size,
                                       input bit flag, input int unsigned dict_size);
    if (flag) begin
      return longint'(length) + longint'(size) + longint'(dict_size / 32) + 160;
    end
    return longint'(length) + longint'(size) + 96;
  endfunction

  // cycles since the given start that were not memory waits
  function automatic longint working_cycles(input longint unsigned start_cycle,
                                            input longint unsigned start_waits);
    return longint'(cycle - start_cycle) - longint'(memory_waits - start_waits);
  endfunction

  // read side
  typedef struct {
    longint unsigned due;
    logic [47:0]     addr;
    logic [47:0]     burst_addr;
    logic            last;
    logic            bad;
    job_id_t         job;
  } rbeat_t;

  rbeat_t rq[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      rq.delete();
      rd_req_ready  <= 1'b0;
      rd_beat_valid <= 1'b0;
    end else begin
      rd_req_ready <= ($urandom_range(99) < rd_ready_pct);
      if (rd_req_valid && rd_req_ready) begin
        logic [47:0] first_beat;
        logic [47:0] last_beat;
        longint unsigned due;
        bit burst_bad;
        bit in_dict;
        first_beat = {cur_src[47:5], 5'd0};
        last_beat  = {(cur_src + 48'(cur_len) - 1) >> 5, 5'd0};
        checks++;
        if (rd_req.pasid != cur_pasid) begin
          errors++;
          $error("read request with pasid %h, job has %h", rd_req.pasid, cur_pasid);
        end
        // a dictionary burst lies wholly in the job's dictionary
        in_dict = cur_dict_len != 0 && rd_req.addr >= cur_dict
               && rd_req.addr + (48'(rd_req.beats_m1) << 5) < cur_dict + 48'(cur_dict_len);
        if (in_dict) begin
          dict_bursts++;
          first_beat = cur_dict;
          last_beat  = cur_dict + 48'(cur_dict_len) - 32;
        end
        burst_bad = (err_burst == int'(bursts_seen))
                 || (err_last_burst && !in_dict
                     && rd_req.addr + (48'(rd_req.beats_m1) << 5) == last_beat);
        if (!in_dict && rd_req.addr + (48'(rd_req.beats_m1) << 5) == last_beat) begin
          last_burst_addr = rd_req.addr;
        end
        bursts_seen++;
        if (rd_req.addr[4:0] != 0 || rd_req.addr < first_beat
            || rd_req.addr + (48'(rd_req.beats_m1) << 5) > last_beat
            || (rd_req.addr[7:5] + 4'(rd_req.beats_m1)) > 4'd7) begin
          errors++;
          $error("read request outside the source: addr %h beats %0d", rd_req.addr,
                 rd_req.beats_m1 + 1);
        end
        due = cycle + rd_latency;
        if (rq.size() != 0 && rq[$].due >= due) begin
          due = rq[$].due + 1;
        end
        for (int b = 0; b <= int'(rd_req.beats_m1); b++) begin
          rbeat_t beat;
          beat.due = due + longint'(b) + longint'($urandom_range(rd_jitter));
          if (rq.size() != 0 && beat.due <= rq[$].due) begin
            beat.due = rq[$].due + 1;
          end
          beat.addr = rd_req.addr + 48'(32 * b);
          beat.burst_addr = rd_req.addr;
          beat.bad = burst_bad;
          beat.last = (b == int'(rd_req.beats_m1));
          beat.job = rd_req.job;
          rq.push_back(beat);
        end
      end
      rd_beat_valid <= 1'b0;
      if (rq.size() != 0 && rq[0].due <= cycle) begin
        rbeat_t beat;
        bit     bad;
        beat = rq.pop_front();
        bad  = beat.bad || (err_beat >= 0 && beats_seen == err_beat);
        if (bad && !fault_seen) begin
          fault_seen = 1'b1;
          fault_addr = beat.burst_addr;
        end
        rd_beat_valid <= 1'b1;
        rd_beat.job   <= beat.job;
        rd_beat.last  <= beat.last;
        rd_beat.resp  <= bad ? err_resp : RESP_OKAY;
        for (int i = 0; i < 32; i++) begin
          if (beat.addr >= DICT_BASE) begin
            rd_beat.data[8*i+:8] <= dict_mem[int'(beat.addr-cur_dict)+i];
          end else begin
            rd_beat.data[8*i+:8] <= src_mem[int'(beat.addr-SRC_BASE)+i];
          end
        end
        if (beats_seen == 0) begin
          first_data_cycle = cycle;
        end
        beats_seen++;
      end
    end
  end

  // write side, beats pulled in address order
  typedef struct {
    logic [47:0] addr;
    int unsigned beat;
  } wburst_t;

  wburst_t wq[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      wq.delete();
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
    end else begin
      if (aw_valid && aw_ready) begin
        wburst_t burst;
        checks++;
        if (aw.addr < cur_dst || aw.addr + 256 > cur_dst + 48'(cur_page) || aw.addr[7:0] != 0
            || aw.beats_m1 != 3'd7) begin
          errors++;
          $error("write burst outside the page: %h", aw.addr);
        end
        if (aw.pasid != cur_pasid || 48'(aw.beat_idx) != (aw.addr - cur_dst) >> 5) begin
          errors++;
          $error("write burst at %h with pasid %h and beat index %0d, job has pasid %h", aw.addr,
                 aw.pasid, aw.beat_idx, cur_pasid);
        end
        burst.addr = aw.addr;
        burst.beat = 0;
        wq.push_back(burst);
      end
      if (w_valid && w_ready) begin
        if (wq.size() == 0) begin
          errors++;
          $error("write beat without an accepted burst");
        end else begin
          logic [47:0] addr;
          addr = wq[0].addr + 48'(32 * wq[0].beat);
          if (w.last != (wq[0].beat == 7)) begin
            errors++;
            $error("wlast on beat %0d", wq[0].beat);
          end
          for (int i = 0; i < 32; i++) begin
            if (w.strb[i]) begin
              if (addr + 48'(i) < cur_dst || addr + 48'(i) >= cur_dst + 48'(cur_page)) begin
                errors++;
                $error("byte written outside the page at %h", addr + 48'(i));
              end else begin
                dst_mem[int'(addr-DST_BASE)+i] <= w.data[8*i+:8];
              end
            end
          end
          last_w_cycle = cycle;
          w_beats++;
          if (w.strb == '0) begin
            w_zero_beats++;
          end
          wq[0].beat++;
          if (wq[0].beat == 8) begin
            void'(wq.pop_front());
          end
        end
      end
      aw_ready <= ($urandom_range(99) < aw_ready_pct);
      w_ready  <= ($urandom_range(99) < w_ready_pct);
    end
  end

  // cycles with a read or write in flight or on offer and not taken
  always @(posedge clk) begin
    if (rst_n && (rq.size() != 0 || wq.size() != 0 || rd_beat_valid
                  || (rd_req_valid && !rd_req_ready) || (aw_valid && !aw_ready)
                  || (w_valid && !w_ready))) begin
      memory_waits <= memory_waits + 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && ecc_corr) begin
      ecc_corr_count++;
    end
    if (rst_n && err_valid) begin
      err_pulses++;
      err_seen = err;
    end
    if (rst_n && u_dut.u_dcopy.issue && u_dut.u_dcopy.copy_wait) begin
      copy_waits++;
    end
    if (rst_n && dict_drop) begin
      dict_drops++;
    end
    // cycles of a load that are not memory waits, beyond its beats
    if (rst_n && u_dut.load_done) begin
      if (int'(u_dut.progress_r) - int'(u_dut.load_total) > load_extra_max) begin
        load_extra_max = int'(u_dut.progress_r) - int'(u_dut.load_total);
      end
    end
  end

  // stream building
  int unsigned slen;
  int unsigned sequences;

  function automatic void stream_to_c(input int unsigned length);
    for (int i = 0; i < int'(length); i++) dpi_stream_set(i, int'(stream[i]));
  endfunction

  function automatic void stream_from_c(input int unsigned length);
    for (int i = 0; i < int'(length); i++) stream[i] = byte'(dpi_stream_get(i));
  endfunction

  function automatic void page_to_c(input int unsigned size);
    for (int i = 0; i < int'(size); i++) dpi_page_set(i, int'(page[i]));
  endfunction

  // compress the page buffer with the lz4 library into the stream buffer
  function automatic int compress_page(input int unsigned size);
    int length;
    page_to_c(size);
    length = dpi_lz4_compress(int'(size));
    stream_from_c(length);
    return length;
  endfunction

  // model result for the stream buffer
  function automatic int model_run(input int unsigned length, input int unsigned size,
                                   input bit crc_en, input logic [31:0] exp_stream,
                                   input logic [31:0] exp_page, output int status, output int cause,
                                   output int page_crc, output int stream_crc);
    int produced;
    stream_to_c(length);
    if (run_dict_size != 0) begin
      produced = dpi_model_decompress_dict(
          int'(length),
          int'(size),
          int'(run_dict_size),
          int'(crc_en),
          int'(exp_stream),
          int'(exp_page),
          status,
          cause,
          page_crc,
          stream_crc
      );
    end else begin
      produced = dpi_model_decompress(
          int'(length),
          int'(size),
          int'(crc_en),
          int'(exp_stream),
          int'(exp_page),
          status,
          cause,
          page_crc,
          stream_crc
      );
    end
    for (int i = 0; i < int'(size); i++) model_page[i] = byte'(dpi_model_page_get(i));
    return produced;
  endfunction

  task automatic put(input int unsigned value);
    stream[slen] = byte'(value);
    slen++;
  endtask

  task automatic put_len(input int unsigned value);
    while (value >= 255) begin
      put(255);
      value -= 255;
    end
    put(value);
  endtask

  // one sequence, the last literal-only one when the offset is negative
  task automatic put_seq(input int unsigned literals, input int offset, input int unsigned length);
    int unsigned lit_nibble;
    int unsigned match_nibble;
    sequences++;
    lit_nibble   = (literals >= 15) ? 15 : literals;
    match_nibble = (offset < 0) ? 0 : ((length - 4 >= 15) ? 15 : length - 4);
    put(lit_nibble << 4 | match_nibble);
    if (lit_nibble == 15) begin
      put_len(literals - 15);
    end
    for (int i = 0; i < int'(literals); i++) begin
      put($urandom_range(255));
    end
    if (offset >= 0) begin
      put(offset & 255);
      put(offset >> 8);
      if (match_nibble == 15) begin
        put_len(length - 19);
      end
    end
  endtask

  // page contents for the compressor
  task automatic make_page(input int unsigned kind, input int unsigned size);
    case (kind)
      0: begin
        for (int i = 0; i < int'(size); i++) page[i] = byte'($urandom_range(255));
      end
      1: begin
        longint unsigned base;
        base = 64'h0000_7f3a_1c20_0000 + 64'($urandom_range(4095)) * 64;
        for (int i = 0; i < int'(size) / 8; i++) begin
          for (int b = 0; b < 8; b++) page[8*i+b] = byte'((base + 64'(8 * i)) >> (8 * b));
        end
      end
      2: begin
        string words[8] = '{"lane ", "page ", "queue ", "the ", "copy ", "match ", "of ", "a "};
        int i;
        i = 0;
        while (i < int'(size)) begin
          string word_text;
          word_text = words[$urandom_range(7)];
          for (int c = 0; c < word_text.len() && i < int'(size); c++) begin
            page[i] = word_text[c];
            i++;
          end
        end
      end
      3: begin
        int unsigned period;
        period = $urandom_range(1, 17);
        for (int i = 0; i < int'(period); i++) page[i] = byte'($urandom_range(255));
        for (int i = int'(period); i < int'(size); i++) page[i] = page[i-int'(period)];
      end
      4: begin
        int i;
        i = 0;
        while (i < int'(size)) begin
          int run;
          run = $urandom_range(1, 40);
          if (i > 0 && $urandom_range(1) == 1) begin
            int distance;
            distance = $urandom_range(1, (i < 600) ? i : 600);
            for (int k = 0; k < run && i < int'(size); k++, i++) page[i] = page[i-distance];
          end else begin
            for (int k = 0; k < run && i < int'(size); k++, i++)
            page[i] = byte'($urandom_range(255));
          end
        end
      end
      6: begin
        // runs copied from anywhere behind them, up to the largest offset
        int i;
        i = 0;
        while (i < int'(size)) begin
          int run;
          run = $urandom_range(4, 24);
          if (i > 64 && $urandom_range(2) != 0) begin
            int distance;
            distance = $urandom_range(1, (i < 65535) ? i : 65535);
            for (int k = 0; k < run && i < int'(size); k++, i++) page[i] = page[i-distance];
          end else begin
            for (int k = 0; k < run && i < int'(size); k++, i++)
            page[i] = byte'($urandom_range(255));
          end
        end
      end
      7: begin
        // the last match of the page reaches back to byte 0, the longest
        // offset a valid page can hold (size - 12)
        for (int i = 0; i < 16; i++) page[i] = byte'($urandom_range(1, 255));
        for (int i = 16; i < int'(size); i++) page[i] = 8'h00;
        for (int i = 0; i < 12; i++) page[int'(size)-12+i] = page[i];
      end
      default: begin
        for (int i = 0; i < int'(size); i++) begin
          page[i] = ($urandom_range(15) == 0) ? byte'($urandom_range(255)) : 8'h00;
        end
      end
    endcase
  endtask

  // hand-made stream with length edges and offsets around the copy width and window
  task automatic make_edges(input int unsigned size);
    int unsigned op;
    int unsigned lit_edges[ 8] = '{0, 1, 14, 15, 16, 270, 271, 3};
    int unsigned len_edges[10] = '{4, 5, 18, 19, 20, 273, 274, 7, 16, 33};
    int          off_edges[14] = '{1, 2, 3, 5, 7, 8, 15, 16, 17, 127, 128, 129, 130, 256};
    slen = 0;
    op   = 0;
    forever begin
      int unsigned literals;
      int          offset;
      int unsigned length;
      literals = lit_edges[$urandom_range(7)];
      length   = len_edges[$urandom_range(9)];
      if ($urandom_range(3) == 0) begin
        offset = $urandom_range(1, 40);
      end else begin
        offset = off_edges[$urandom_range(13)];
      end
      if (op == 0 && literals == 0) literals = 1;
      if (offset > int'(op + literals)) offset = op + literals;
      if (op + literals > size - 12 || op + literals + length > size - 5) break;
      put_seq(literals, offset, length);
      op += literals + length;
    end
    put_seq(size - op, -1, 0);
  endtask

  // far-match page: both matches of every pair lie outside the window, in
  // lines of the same parity
  task automatic make_far_page();
    slen = 0;
    put_seq(384, 256, 7);
    for (int i = 0; i < 411; i++) begin
      put_seq(1, (i % 2 == 0) ? 384 : 256, 7);
    end
    put_seq(0, 256, PAGE_4K - 5 - (384 + 7 + 411 * 8));
    put_seq(5, -1, 0);
  endtask

  // an idle lane takes the offered job within the margin
  task automatic wait_ready(input string name);
    longint unsigned start_cycle;
    longint unsigned start_waits;
    start_cycle = cycle;
    start_waits = memory_waits;
    while (!job_ready) begin
      @(negedge clk);
      if (working_cycles(start_cycle, start_waits) > WATCHDOG_MARGIN) begin
        $fatal(
            1,
            "TEST FAILED tmc_dlane_tb, %s: lane not ready within %0d cycles not waiting on memory",
            name, WATCHDOG_MARGIN);
      end
    end
  endtask

  function automatic void note_slack(input longint slack);
    if (slack > bound_slack_max) begin
      bound_slack_max = slack;
    end
  endfunction

  // run one job and compare it with the model
  task automatic run_job(input string name, input int unsigned len, input int unsigned size,
                         input bit verify, input bit crc_en, input logic [31:0] exp_stream,
                         input logic [31:0] exp_page, input int stop_after, input bit must_succeed,
                         input bit print_cycles);
    int              produced;
    int              status;
    int              cause;
    int              model_page_crc;
    int              model_stream_crc;
    int unsigned     align;
    int unsigned     src_fill;
    int unsigned     dst_fill;
    longint unsigned start_cycle;
    longint unsigned start_waits;
    longint          limit;
    bit              stopped;
    lane_done_t      result;

    // model first
    produced = model_run(len, size, crc_en, exp_stream, exp_page, status, cause, model_page_crc,
                         model_stream_crc);

    // place the stream and clear the destination
    align = (src_align >= 0) ? src_align : $urandom_range(31) + 32 * $urandom_range(3);
    cur_src = SRC_BASE + 48'(align);
    cur_len = len;
    cur_page = size;
    cur_dst = DST_BASE + 48'(size * $urandom_range(1));
    src_fill = (size > PAGE_16K) ? SRC_SPAN : SRC_SPAN_SMALL;
    dst_fill = (size > PAGE_16K) ? DST_SPAN : DST_SPAN_SMALL;
    for (int i = 0; i < int'(src_fill); i++) src_mem[i] = byte'($urandom_range(255));
    for (int i = 0; i < int'(len); i++) src_mem[align+i] = stream[i];
    for (int i = 0; i < int'(dst_fill); i++) dst_mem[i] = 8'hA5;
    beats_seen = 0;
    bursts_seen = 0;
    fault_seen = 1'b0;
    fault_addr = '0;
    last_burst_addr = '0;
    cur_pasid = next_pasid(cur_pasid);
    ecc_corr_count = 0;
    err_pulses = 0;
    first_data_cycle = 0;
    last_w_cycle = 0;

    if ($test$plusargs("trace")) begin
      $display("%0t job %0d %s: length %0d, model status %0d cause %0d", $time, jobs_run, name,
               len, status, cause);
    end
    @(negedge clk);
    job_valid = 1'b1;
    job.job = job_id_t'(jobs_run);
    job.pasid = cur_pasid;
    job.verify = verify;
    job.page = (size == PAGE_64K) ? PG_64K : ((size == PAGE_16K) ? PG_16K : PG_4K);
    job.stream_crc_en = crc_en;
    job.src_addr = cur_src;
    job.src_len = LEN_W'(len);
    job.dst_addr = cur_dst;
    job.page_crc = exp_page;
    job.stream_crc = exp_stream;
    if (run_dict_size != 0) begin
      job.dict = 1'b1;
      job.dict_load = run_dict_load;
      job.dict_cfg.base = DICT_BASE_W'(cur_dict >> 6);
      job.dict_cfg.size = DICT_SIZE_W'(run_dict_size / 64);
      cur_dict_len = run_dict_size;
    end
    wait_ready(name);
    @(negedge clk);
    job_valid = 1'b0;
    start_cycle = cycle;
    start_waits = memory_waits;

    stopped = 1'b0;
    limit = job_bound(len, size, run_dict_size != 0, run_dict_size) + WATCHDOG_MARGIN;
    while (!done_valid) begin
      stop_valid = 1'b0;
      if (stop_after >= 0 && cycle - start_cycle == longint'(stop_after)) begin
        stop_valid = 1'b1;
        stop_job = job_id_t'(jobs_run);
        stopped = 1'b1;
      end
      @(negedge clk);
      if (working_cycles(start_cycle, start_waits) > limit) begin
        $fatal(
            1,
            "TEST FAILED tmc_dlane_tb, %s: no completion within %0d cycles not waiting on memory",
            name, limit);
      end
    end
    result = done;
    last_done = result;
    note_slack(working_cycles(start_cycle, start_waits) - job_bound(
               len, size, run_dict_size != 0, run_dict_size));
    stop_valid = 1'b0;
    repeat (2) @(negedge clk);
    jobs_run++;
    checks++;
    if (run_dict_size != 0) begin
      cur_dict_len = 0;
      job.dict = 1'b0;
      job.dict_load = 1'b0;
      job.dict_cfg = '0;
    end

    // status, detail, size and crcs
    if (stopped) begin
      if (!(result.status inside {ST_ABORTED, ST_DECODE_ERR}) || result.result != '0) begin
        errors++;
        $error("%s: stopped job ended as %s, result %h", name, result.status.name(), result.result);
      end
    end else if (fault_seen && status != ST_DECODE_ERR) begin
      if (result.status != ST_RD_ERR || result.detail != 4'(err_resp)
          || result.result != 64'(fault_addr) || result.out_size != '0) begin
        errors++;
        $error("%s: expected RD_ERR at %h, got %s at %h", name, fault_addr, result.status.name(),
               result.result);
      end
    end else if (int'(result.status) != status) begin
      errors++;
      $error("%s: status %s, model %0d cause %0d", name, result.status.name(), status, cause);
    end else if (status == ST_DECODE_ERR) begin
      if (int'(result.detail) != cause || err_pulses != 1 || err_seen.status != ST_DECODE_ERR
          || int'(err_seen.detail) != cause || result.result != '0) begin
        errors++;
        $error("%s: cause %0d, model %0d, %0d error reports", name, result.detail, cause,
               err_pulses);
      end
    end else begin
      if (result.out_size != SIZE_W'(size) || result.result[31:0] != model_page_crc
          || result.result[63:32] != model_stream_crc || err_pulses != 0) begin
        errors++;
        $error("%s: size %0d crcs %h, model %h %h", name, result.out_size, result.result,
               model_stream_crc, model_page_crc);
      end
      if (!verify) begin
        for (int i = 0; i < int'(size); i++) begin
          if (dst_mem[int'(cur_dst-DST_BASE)+i] != model_page[i]) begin
            errors++;
            $error("%s: byte %0d is %h, model %h", name, i, dst_mem[int'(cur_dst-DST_BASE)+i],
                   model_page[i]);
            break;
          end
        end
      end
    end
    if (must_succeed && result.status != ST_SUCCESS) begin
      errors++;
      $error("%s: expected SUCCESS, got %s", name, result.status.name());
    end
    if (verify) begin
      for (int i = 0; i < int'(dst_fill); i++) begin
        if (dst_mem[i] != 8'hA5) begin
          errors++;
          $error("%s: verify job wrote byte %0d", name, i);
          break;
        end
      end
    end
    if (print_cycles) begin
      $display("%s: %0d input bytes, %0d cycles from first read data to last write beat", name,
               len, last_w_cycle - first_data_cycle);
    end
  endtask

  // compress a page with the lz4 library and decompress it on the lane
  task automatic lz4_job(input string name, input int unsigned kind, input int unsigned size,
                         input bit verify, input bit crc_en, input bit print_cycles);
    int          length;
    int          check;
    logic [31:0] page_crc;
    logic [31:0] stream_crc;
    make_page(kind, size);
    length = compress_page(size);
    check  = dpi_lz4_decompress(length, int'(size));
    checks++;
    for (int i = 0; i < int'(size); i++) begin
      if (byte'(dpi_lz4_page_get(i)) != page[i]) check = -1;
    end
    if (check != int'(size)) begin
      errors++;
      $error("%s: lz4 round trip failed", name);
    end
    page_crc   = dpi_page_crc32(int'(size));
    stream_crc = dpi_stream_crc32(length);
    run_job(name, length, size, verify, crc_en, stream_crc, page_crc, -1, 1'b1, print_cycles);
    if (!verify) begin
      for (int i = 0; i < int'(size); i++) begin
        if (dst_mem[int'(cur_dst-DST_BASE)+i] != page[i]) begin
          errors++;
          $error("%s: byte %0d differs from the original page", name, i);
          break;
        end
      end
    end
  endtask

  // model-checked run of whatever is in the stream buffer
  task automatic stream_job(input string name, input int unsigned size, input bit crc_en,
                            input logic [31:0] exp_stream);
    int status;
    int cause;
    int page_crc;
    int stream_crc;
    void'(model_run(slen, size, 1'b0, 0, 0, status, cause, page_crc, stream_crc));
    run_job(name, slen, size, 1'b0, crc_en, exp_stream, page_crc, -1, 1'b0, 1'b0);
  endtask

  task automatic expect_cause(input string name, input int unsigned size, input cause_e cause);
    int status;
    int model_cause;
    int page_crc;
    int stream_crc;
    void'(model_run(slen, size, 1'b0, 0, 0, status, model_cause, page_crc, stream_crc));
    checks++;
    if (model_cause != int'(cause)) begin
      errors++;
      $error("%s: rules give cause %0d, model %0d", name, cause, model_cause);
    end
    stream_job(name, size, 1'b0, 0);
  endtask

  task automatic memory_defaults();
    rd_latency = 80;
    rd_jitter = 0;
    rd_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    err_beat = -1;
    err_burst = -1;
    err_last_burst = 1'b0;
    err_resp = RESP_SLVERR;
    src_align = -1;
  endtask

  task automatic memory_random();
    rd_latency = $urandom_range(2, 60);
    rd_jitter = $urandom_range(3);
    rd_ready_pct = $urandom_range(30, 100);
    aw_ready_pct = $urandom_range(20, 100);
    w_ready_pct = $urandom_range(20, 100);
    err_beat = -1;
    err_burst = -1;
    err_last_burst = 1'b0;
  endtask

  // a new address space for every job, now and then untagged
  function automatic pasid_t next_pasid(input pasid_t previous);
    pasid_t value;
    do begin
      value.valid = ($urandom_range(3) != 0);
      value.priv  = 1'($urandom_range(1));
      value.pasid = value.valid ? PASID_W'($urandom) : '0;
    end while (value == previous);
    return value;
  endfunction

  // read fault on a chosen burst or beat of a compressed 4 KB page
  task automatic fault_job(input string name, input bit verify, input int burst,
                           input bit last_burst, input int beat, input axi_resp_e resp);
    int          length;
    logic [47:0] first_beat;
    logic [47:0] last_beat;
    memory_random();
    make_page(4, PAGE_4K);
    length = compress_page(PAGE_4K);
    err_burst = burst;
    err_last_burst = last_burst;
    err_beat = beat;
    err_resp = resp;
    run_job(name, length, PAGE_4K, verify, 1'b1, dpi_stream_crc32(length), dpi_page_crc32(PAGE_4K),
            -1, 1'b0, 1'b0);
    first_beat = {cur_src[47:5], 5'd0};
    last_beat  = {(cur_src + 48'(cur_len) - 1) >> 5, 5'd0};
    checks++;
    if (!fault_seen || done.status != ST_RD_ERR) begin
      errors++;
      $error("%s: fault injected %0d, job ended as %s", name, fault_seen, done.status.name());
    end
    if (burst == 0 && fault_addr != first_beat) begin
      errors++;
      $error("%s: first burst at %h, source starts in beat %h", name, fault_addr, first_beat);
    end
    if (burst > 0 && !(fault_addr > first_beat && fault_addr[47:8] < last_beat[47:8])) begin
      errors++;
      $error("%s: burst at %h is not a middle burst", name, fault_addr);
    end
    if (last_burst && (fault_addr != last_burst_addr || fault_addr[47:8] != last_beat[47:8])) begin
      errors++;
      $error("%s: failing burst at %h, last burst at %h", name, fault_addr, last_burst_addr);
    end
    if (beat >= 0 && fault_addr[47:8] != (first_beat + 48'(32 * beat)) >> 8) begin
      errors++;
      $error("%s: failing burst at %h does not hold beat %0d", name, fault_addr, beat);
    end
    err_burst = -1;
    err_last_burst = 1'b0;
    err_beat = -1;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    jobs_run = 0;
    cycle = 0;
    memory_waits = 0;
    bound_slack_max = -1000000;
    job_valid = 1'b0;
    job = '0;
    cur_pasid = '0;
    stop_valid = 1'b0;
    stop_job = '0;
    run_dict_size = 0;
    run_dict_load = 1'b0;
    memory_defaults();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if ($test$plusargs("short_literals")) begin
      short_literal_tests();
      if (errors != 0 || checks == 0) begin
        $fatal(1, "TEST FAILED tmc_dlane_tb short literals, %0d errors in %0d checks", errors,
               checks);
      end
      $display("TEST PASSED tmc_dlane_tb short literals, %0d checks", checks);
      $finish;
    end
    if ($test$plusargs("short_fuzz")) begin
      short_fuzz_tests();
      if (errors != 0 || checks == 0) begin
        $fatal(1, "TEST FAILED tmc_dlane_tb short fuzz, %0d errors in %0d checks", errors, checks);
      end
      $display("TEST PASSED tmc_dlane_tb short fuzz, %0d checks, %0d jobs", checks, jobs_run);
      $finish;
    end

    // latency pages at 80-cycle memory
    make_far_page();
    stream_job("far-match page", PAGE_4K, 1'b0, 0);
    $display("far-match page: %0d input bytes, %0d cycles from first read data to last write beat",
             slen, last_w_cycle - first_data_cycle);
    lz4_job("pointer page", 1, PAGE_4K, 1'b0, 1'b1, 1'b1);
    lz4_job("text page", 2, PAGE_4K, 1'b0, 1'b1, 1'b1);
    lz4_job("mixed page", 4, PAGE_4K, 1'b0, 1'b1, 1'b1);
    if ($test$plusargs("quick")) begin
      $display("quick run: %0d errors in %0d checks", errors, checks);
      $finish;
    end

    // library streams, every page kind, random memory timing
    for (int n = 0; n < 36; n++) begin
      memory_random();
      lz4_job($sformatf("lz4 kind %0d", n % 6), n % 6, (n % 9 == 8) ? PAGE_16K : PAGE_4K,
              (n % 5 == 4), n[0], 1'b0);
    end

    // hand-made edges
    for (int n = 0; n < 24; n++) begin
      memory_random();
      make_edges((n % 6 == 5) ? PAGE_16K : PAGE_4K);
      stream_job($sformatf("edges %0d", n), (n % 6 == 5) ? PAGE_16K : PAGE_4K, 1'b0, 0);
    end

    // every cause at its boundary
    memory_random();
    slen = 0;
    put(8'h10);
    put(8'h41);
    put(0);
    put(0);
    expect_cause("zero offset", PAGE_4K, CAUSE_ZERO_OFFSET);
    slen = 0;
    put_seq(4, 5, 4);
    expect_cause("offset past start by one", PAGE_4K, CAUSE_OFFSET_BEGIN);
    slen = 0;
    put_seq(4, 4, 4);
    put_seq(0, 9, 4);
    expect_cause("offset past start after a match", PAGE_4K, CAUSE_OFFSET_BEGIN);
    slen = 0;
    put(8'hF0);
    put_len(PAGE_4K + 1 - 15);
    expect_cause("literals one past the page", PAGE_4K, CAUSE_OUT_OVERRUN);
    slen = 0;
    put_seq(8, 1, PAGE_4K - 5 - 8 + 1);
    put_seq(5, -1, 0);
    expect_cause("match into the last five bytes", PAGE_4K, CAUSE_OUT_OVERRUN);
    slen = 0;
    put_seq(8, 1, PAGE_4K - 5 - 8);
    put_seq(5, -1, 0);
    expect_cause("match ending at the last five bytes", PAGE_4K, CAUSE_NONE);
    slen = 0;
    put(8'h50);
    put(1);
    put(2);
    put(3);
    put(4);
    expect_cause("literals one past the input", PAGE_4K, CAUSE_IN_OVERRUN);
    slen = 0;
    put(8'hF0);
    expect_cause("input ends in literal extension", PAGE_4K, CAUSE_TRUNCATED);
    slen = 0;
    put(8'hF0);
    put(255);
    expect_cause("input ends after a 255 extension", PAGE_4K, CAUSE_TRUNCATED);
    slen = 0;
    put_seq(4, 1, 4);
    slen--;
    expect_cause("input ends inside the offset", PAGE_4K, CAUSE_TRUNCATED);
    slen = 0;
    put_seq(4, 1, 19);
    slen--;
    expect_cause("input ends before match extension", PAGE_4K, CAUSE_TRUNCATED);
    slen = 0;
    put_seq(4, 1, 30);
    expect_cause("input ends after a match", PAGE_4K, CAUSE_END_OF_BLOCK);
    slen = 0;
    put_seq(8, 1, PAGE_4K - 12 - 8 + 1 - 4 + 4);
    put_seq(0, 1, 4);
    put_seq(5, -1, 0);
    expect_cause("match starting past the limit", PAGE_4K, CAUSE_END_OF_BLOCK);
    slen = 0;
    put_seq(8, 1, 100);
    put_seq(5, -1, 0);
    expect_cause("output short at the end", PAGE_4K, CAUSE_END_OF_BLOCK);
    slen = 0;
    put_seq(PAGE_4K, -1, 0);
    expect_cause("one literal run", PAGE_4K, CAUSE_NONE);

    // the same rules on the second sequence of a pair, after a sequence with
    // an extension byte so that the pair starts at the next token
    slen = 0;
    put_seq(8, 1, PAGE_4K - 28);
    put_seq(1, 1, 4);
    put_seq(4, 1, 6);
    put_seq(5, -1, 0);
    expect_cause("pair, second match starts past the limit", PAGE_4K, CAUSE_END_OF_BLOCK);
    slen = 0;
    put_seq(8, 1, PAGE_4K - 32);
    put_seq(1, 1, 4);
    put_seq(4, 1, 10);
    put_seq(5, -1, 0);
    expect_cause("pair, second match ends at the limit", PAGE_4K, CAUSE_NONE);
    slen = 0;
    put_seq(8, 1, PAGE_4K - 32);
    put_seq(1, 1, 4);
    put_seq(4, 1, 11);
    put_seq(4, -1, 0);
    expect_cause("pair, second match into the last five", PAGE_4K, CAUSE_OUT_OVERRUN);
    slen = 0;
    put_seq(8, 1, 100);
    put_seq(1, 1, 4);
    put_seq(2, 116, 4);
    put_seq(5, -1, 0);
    expect_cause("pair, second offset past start", PAGE_4K, CAUSE_OFFSET_BEGIN);
    slen = 0;
    put_seq(8, 1, 100);
    put_seq(1, 1, 4);
    put_seq(2, 115, 4);
    put_seq(5, 1, PAGE_4K - 5 - 124);
    put_seq(5, -1, 0);
    expect_cause("pair, second offset reaches start", PAGE_4K, CAUSE_NONE);
    slen = 0;
    put_seq(8, 1, 100);
    put_seq(1, 1, 4);
    put(8'h20);
    put(1);
    put(2);
    put(0);
    put(0);
    expect_cause("pair, second offset zero", PAGE_4K, CAUSE_ZERO_OFFSET);
    slen = 0;
    put_seq(8, 1, 100);
    put_seq(1, 1, 4);
    put(8'h30);
    put(1);
    put(2);
    put(3);
    put(4);
    expect_cause("pair, second truncated in offset", PAGE_4K, CAUSE_TRUNCATED);

    // early decode error with every read outstanding, then a good page
    memory_defaults();
    slen = 0;
    put(8'h40);
    put(1);
    put(2);
    put(3);
    put(4);
    put(0);
    put(0);
    while (slen < 2000) put($urandom_range(255));
    stream_job("zero offset at byte 6 of 2000", PAGE_4K, 1'b0, 0);
    lz4_job("good page after an early error", 4, PAGE_4K, 1'b0, 1'b1, 1'b0);

    // read errors and stops
    memory_random();
    err_beat = 5;
    err_resp = RESP_DECERR;
    lz4_job_expect_fail("decerr on beat 5");
    err_beat  = -1;

    // fault address with the source at byte 13 of its third beat, and with
    // the source in the last byte of a beat
    src_align = 77;
    fault_job("fault on the first burst", 1'b0, 0, 1'b0, -1, RESP_SLVERR);
    fault_job("fault on a middle burst", 1'b0, 4, 1'b0, -1, RESP_DECERR);
    fault_job("fault on the last burst", 1'b0, -1, 1'b1, -1, RESP_SLVERR);
    fault_job("fault on a middle beat of a burst", 1'b0, -1, 1'b0, 9, RESP_DECERR);
    fault_job("fault on the last beat of a burst", 1'b0, -1, 1'b0, 13, RESP_SLVERR);
    fault_job("faults on two bursts", 1'b0, 6, 1'b0, 20, RESP_SLVERR);
    fault_job("verify fault on the first burst", 1'b1, 0, 1'b0, -1, RESP_DECERR);
    fault_job("verify fault on a middle burst", 1'b1, 3, 1'b0, -1, RESP_SLVERR);
    fault_job("verify fault on the last burst", 1'b1, -1, 1'b1, -1, RESP_SLVERR);
    src_align = 31;
    fault_job("fault on the first burst, source at byte 31", 1'b0, 0, 1'b0, -1, RESP_DECERR);
    fault_job("fault on the last burst, source at byte 31", 1'b0, -1, 1'b1, -1, RESP_SLVERR);
    src_align = -1;
    lz4_job("good page after faults", 4, PAGE_4K, 1'b0, 1'b1, 1'b0);
    lz4_job("verify after faults", 2, PAGE_4K, 1'b1, 1'b1, 1'b0);
    for (int n = 0; n < 6; n++) begin
      int length;
      memory_random();
      make_page(4, PAGE_4K);
      length = compress_page(PAGE_4K);
      run_job($sformatf("stop %0d", n), length, PAGE_4K, 1'b0, 1'b0, 0, 0, 20 + 60 * n, 1'b0, 1'b0);
    end
    lz4_job("good page after stops", 1, PAGE_4K, 1'b0, 1'b1, 1'b0);

    // a stop while a burst is offered and not yet taken, whose beats then go
    // with their strobes off
    memory_defaults();
    aw_ready_pct = 0;
    w_beats = 0;
    w_zero_beats = 0;
    fork
      begin
        int length;
        make_page(4, PAGE_4K);
        length = compress_page(PAGE_4K);
        run_job("stop with a burst offered", length, PAGE_4K, 1'b0, 1'b0, 0, 0, 300, 1'b0, 1'b0);
      end
      begin
        repeat (400) @(negedge clk);
        aw_ready_pct = 100;
      end
    join
    checks++;
    if (done.status != ST_ABORTED || w_beats != 8 || w_zero_beats != 8) begin
      errors++;
      $error("stop with a burst offered: %s, %0d beats, %0d without strobes", done.status.name(),
             w_beats, w_zero_beats);
    end
    for (int i = 0; i < DST_SPAN_SMALL; i++) begin
      if (dst_mem[i] != 8'hA5) begin
        errors++;
        $error("stop with a burst offered: byte %0d written", i);
        break;
      end
    end

    // reset in the middle of a job, then a good page
    memory_random();
    make_page(1, PAGE_4K);
    slen = compress_page(PAGE_4K);
    fork
      begin
        run_job("cut by reset", slen, PAGE_4K, 1'b0, 1'b0, 0, 0, -1, 1'b0, 1'b0);
      end
      begin
        repeat (150) @(negedge clk);
      end
    join_any
    disable fork;
    rst_n = 1'b0;
    job_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    checks++;
    if (!idle) begin
      errors++;
      $error("lane not idle after reset");
    end
    lz4_job("good page after a reset", 2, PAGE_4K, 1'b0, 1'b1, 1'b0);

    // bit flips, truncations and splices against the model
    for (int n = 0; n < 90; n++) begin
      int          length;
      logic [31:0] stream_crc;
      memory_random();
      make_page(n % 6, PAGE_4K);
      length = compress_page(PAGE_4K);
      stream_crc = dpi_stream_crc32(length);
      case (n % 3)
        0: begin
          int position;
          position = $urandom_range(length - 1);
          stream[position] = stream[position] ^ (8'h01 << $urandom_range(7));
        end
        1: length = $urandom_range(1, length - 1);
        default: begin
          int cut;
          cut = $urandom_range(1, length - 1);
          for (int i = cut; i < length; i++) stream[i] = byte'($urandom_range(255));
        end
      endcase
      slen = length;
      stream_job($sformatf("corrupt %0d", n), PAGE_4K, 1'b1, stream_crc);
    end

    // 64 KB pages, after every 4 KB and 16 KB job so that those keep their draws
    copy_waits = 0;
    for (int n = 0; n < 16; n++) begin
      int unsigned kind;
      kind = (n < 8) ? n : ((n % 2 == 0) ? 6 : 4);
      memory_random();
      lz4_job($sformatf("64 KB lz4 kind %0d", kind), kind, PAGE_64K, (n % 5 == 4), n[0], 1'b0);
      if (kind >= 6) begin
        $display("64 KB lz4 kind %0d: %0d input bytes, largest offset %0d", kind, cur_len,
                 largest_offset(cur_len));
      end
    end
    checks++;
    if (copy_waits == 0) begin
      errors++;
      $error("no 64 KB far pair met on copy A");
    end
    $display("64 KB lz4 pages: %0d cycles with a far read waiting for copy A", copy_waits);
    for (int n = 0; n < 3; n++) begin
      memory_random();
      make_edges(PAGE_64K);
      stream_job($sformatf("64 KB edges %0d", n), PAGE_64K, 1'b0, 0);
    end
    memory_random();
    page_64k_edges();

    // the longest source, a literal page at byte 255 of a block (259 bursts),
    // with a fault on its last burst, and the same length with a tail that
    // runs to the stated 65,809
    src_align = 255;
    slen = 0;
    put_seq(PAGE_64K, -1, 0);
    memory_defaults();
    src_align = 255;
    stream_job("64 KB literal page at byte 255", PAGE_64K, 1'b0, 0);
    checks++;
    if (bursts_seen != 259 || done.status != ST_SUCCESS) begin
      errors++;
      $error("64 KB literal page: %0d bursts, %s", bursts_seen, done.status.name());
    end
    err_last_burst = 1'b1;
    stream_job("64 KB literal page, fault on burst 259", PAGE_64K, 1'b0, 0);
    checks++;
    if (done.status != ST_RD_ERR || done.result != 64'(last_burst_addr)) begin
      errors++;
      $error("64 KB fault on the last burst: %s at %h, burst at %h", done.status.name(),
             done.result, last_burst_addr);
    end
    err_last_burst = 1'b0;
    while (slen < BOUND_64K) put($urandom_range(255));
    stream_job("64 KB stream of 65,809 bytes with a tail", PAGE_64K, 1'b0, 0);
    src_align = -1;

    // corrupt 64 KB streams, a stop and a verify
    for (int n = 0; n < 12; n++) begin
      int          length;
      logic [31:0] stream_crc;
      memory_random();
      make_page((n % 2 == 0) ? 6 : 4, PAGE_64K);
      length = compress_page(PAGE_64K);
      stream_crc = dpi_stream_crc32(length);
      case (n % 3)
        0: begin
          int position;
          position = $urandom_range(length - 1);
          stream[position] = stream[position] ^ (8'h01 << $urandom_range(7));
        end
        1: length = $urandom_range(1, length - 1);
        default: begin
          int cut;
          cut = $urandom_range(1, length - 1);
          for (int i = cut; i < length; i++) stream[i] = byte'($urandom_range(255));
        end
      endcase
      slen = length;
      stream_job($sformatf("64 KB corrupt %0d", n), PAGE_64K, 1'b1, stream_crc);
    end
    begin
      int length;
      memory_random();
      make_page(6, PAGE_64K);
      length = compress_page(PAGE_64K);
      run_job("64 KB stop", length, PAGE_64K, 1'b0, 1'b0, 0, 0, 3000, 1'b0, 1'b0);
    end
    lz4_job("64 KB verify", 6, PAGE_64K, 1'b1, 1'b1, 1'b0);
    lz4_job("4 KB page after 64 KB pages", 4, PAGE_4K, 1'b0, 1'b1, 1'b0);

    // one 64 KB page at the 80-cycle memory of the latency pages
    memory_defaults();
    copy_waits = 0;
    lz4_job("64 KB far-reference page", 6, PAGE_64K, 1'b0, 1'b1, 1'b1);
    $display("64 KB far-reference page: %0d cycles with a far read waiting for copy A", copy_waits);

    // preset dictionaries, after every other job so that those keep their draws
    dictionary_tests();

    // pages of sequences with length extensions, after the dictionaries
    extension_tests();

    // pages of short sequences at the copy rate, last of all
    rate_tests();

    repeat (10) @(posedge clk);
    $display("watchdog: at most %0d cycles not waiting on memory past the bound, limit %0d",
             bound_slack_max, WATCHDOG_MARGIN);
    if (errors != 0 || checks == 0) begin
      $fatal(1, "TEST FAILED tmc_dlane_tb, %0d errors in %0d checks, %0d jobs", errors, checks,
             jobs_run);
    end
    $display("TEST PASSED tmc_dlane_tb, %0d checks, %0d jobs", checks, jobs_run);
    $finish;
  end

  // The copy engine writes 16 bytes a cycle, so a 4 KB page needs 256 cycles
  // of copying. EXT_FILL covers the input beat, the parser, the five copy
  // stages and the eight beats of the last burst.
  localparam longint EXT_FILL = 32;
  localparam longint EXT_LIMIT = PAGE_4K / 16 + EXT_FILL;

  // Page of 48-byte runs, 17 new bytes and then 31 bytes copied from 300
  // back (new while fewer than 300 bytes precede), as byte mode codes it.
  task automatic make_run_page();
    int unsigned op;
    slen = 0;
    put_seq(305, 300, 31);
    op = 336;
    while (op + 48 <= PAGE_4K - 5) begin
      put_seq(17, 300, 31);
      op += 48;
    end
    put_seq(PAGE_4K - op, -1, 0);
  endtask

  // Page of random sequences whose literal or match length takes an
  // extension byte, with literal counts around 15 and 16 and matches of 19
  // to 40 bytes at offsets of 16 or more.
  task automatic make_extension_page(input int unsigned size);
    int unsigned op;
    int unsigned lit_choice[8] = '{15, 16, 17, 31, 32, 33, 0, 0};
    int unsigned first;
    slen  = 0;
    first = $urandom_range(19, 40);
    put_seq(40, $urandom_range(16, 40), first);
    op = 40 + first;
    forever begin
      int unsigned literals;
      int unsigned length;
      int          offset;
      literals = lit_choice[$urandom_range(7)];
      if (literals == 0) begin
        literals = ($urandom_range(1) == 0) ? $urandom_range(0, 14) : $urandom_range(15, 40);
      end
      length = $urandom_range(19, 40);
      if (op + literals > size - 12 || op + literals + length > size - 5) break;
      offset = $urandom_range(16, op + literals);
      put_seq(literals, offset, length);
      op += literals + length;
    end
    put_seq(size - op, -1, 0);
  endtask

  // a hand-made page that must decode, checked against the model
  task automatic page_job(input string name, input int unsigned size);
    int status;
    int cause;
    int page_crc;
    int stream_crc;
    void'(model_run(slen, size, 1'b0, 0, 0, status, cause, page_crc, stream_crc));
    run_job(name, slen, size, 1'b0, 1'b0, 0, page_crc, -1, 1'b1, 1'b0);
  endtask

  task automatic extension_tests();
    longint worst;
    memory_defaults();
    worst = 0;
    make_run_page();
    page_job("page of 17 literals and 31-byte matches", PAGE_4K);
    $display("page of 17 literals and 31-byte matches: %0d input bytes, %0d cycles", slen,
             last_w_cycle - first_data_cycle);
    worst = longint'(last_w_cycle - first_data_cycle);
    for (int n = 0; n < 4; n++) begin
      make_extension_page(PAGE_4K);
      page_job($sformatf("extension page %0d", n), PAGE_4K);
      $display("extension page %0d: %0d input bytes, %0d cycles", n, slen,
               last_w_cycle - first_data_cycle);
      if (longint'(last_w_cycle - first_data_cycle) > worst) begin
        worst = longint'(last_w_cycle - first_data_cycle);
      end
    end
    checks++;
    if (worst > EXT_LIMIT) begin
      errors++;
      $error("extension pages: worst %0d cycles from first read data to last write beat, limit %0d",
             worst, EXT_LIMIT);
    end

    // every check of the steps that take an extension byte with the literals
    // or the offset, at the page end reached by one long first match
    slen = 0;
    put_seq(17, 0, 20);
    expect_cause("offset behind the last chunk is zero", PAGE_4K, CAUSE_ZERO_OFFSET);
    slen = 0;
    put_seq(17, 18, 20);
    expect_cause("offset behind the last chunk past the start", PAGE_4K, CAUSE_OFFSET_BEGIN);
    slen = 0;
    put_seq(8, 1, 4060);
    put_seq(17, 16, 20);
    expect_cause("match behind the last chunk past N - 12", PAGE_4K, CAUSE_END_OF_BLOCK);
    slen = 0;
    put_seq(8, 1, 3988);
    put_seq(17, 16, 84);
    expect_cause("match behind the last chunk one past the end", PAGE_4K, CAUSE_OUT_OVERRUN);
    slen = 0;
    put_seq(17, 16, 20);
    slen--;
    expect_cause("input ends before the extension behind the chunk", PAGE_4K, CAUSE_TRUNCATED);
    slen = 0;
    put_seq(15, 0, 20);
    expect_cause("offset behind 15 literals is zero", PAGE_4K, CAUSE_ZERO_OFFSET);
    slen = 0;
    put_seq(15, 16, 20);
    expect_cause("offset behind 15 literals past the start", PAGE_4K, CAUSE_OFFSET_BEGIN);
    slen = 0;
    put_seq(8, 1, 4062);
    put_seq(15, 16, 20);
    expect_cause("match behind 15 literals past N - 12", PAGE_4K, CAUSE_END_OF_BLOCK);
    slen = 0;
    put_seq(8, 1, 3988);
    put_seq(15, 16, 92);
    expect_cause("match behind 15 literals one past the end", PAGE_4K, CAUSE_OUT_OVERRUN);
    slen = 0;
    put_seq(15, 12, 20);
    slen--;
    expect_cause("input ends before the extension behind 15 literals", PAGE_4K, CAUSE_TRUNCATED);
    slen = 0;
    put_seq(8, 1, 4072);
    put_seq(5, 16, 20);
    expect_cause("long match behind 5 literals past N - 12", PAGE_4K, CAUSE_END_OF_BLOCK);
    slen = 0;
    put_seq(8, 1, 3988);
    put_seq(5, 16, 99);
    expect_cause("long match behind 5 literals one past the end", PAGE_4K, CAUSE_OUT_OVERRUN);
    slen = 0;
    put_seq(5, 4, 20);
    slen--;
    expect_cause("input ends before the extension behind 5 literals", PAGE_4K, CAUSE_TRUNCATED);
    slen = 0;
    put(8'hF4);
    put(2);
    for (int i = 0; i < 10; i++) put($urandom_range(255));
    expect_cause("first literal chunk past the input", PAGE_4K, CAUSE_IN_OVERRUN);
    slen = 0;
    put_seq(17, 16, 300);
    put_seq(15, 16, 19 + 255 + 7);
    put_seq(PAGE_4K - 17 - 300 - 15 - 281, -1, 0);
    expect_cause("extension bytes of 255 behind a chunk and behind 15 literals", PAGE_4K,
                 CAUSE_NONE);

    // the same shapes with input gaps, on 4 KB and 16 KB pages
    for (int n = 0; n < 6; n++) begin
      memory_random();
      make_extension_page((n % 3 == 2) ? PAGE_16K : PAGE_4K);
      page_job($sformatf("extension page %0d, random memory", n),
               (n % 3 == 2) ? PAGE_16K : PAGE_4K);
    end
  endtask

  // the last literals, a zero, and zeros up to the five literals that end
  // the page
  task automatic put_zero_tail(input int unsigned literals, input int unsigned op);
    int unsigned zero_at;
    zero_at = slen + 1 + literals + ((literals + 1 >= 15) ? (literals + 1 - 15) / 255 + 1 : 0);
    put_seq(literals + 1, 1, PAGE_4K - op - literals - 1 - 5);
    stream[zero_at] = 8'h00;
    put(8'h50);
    for (int i = 0; i < 5; i++) put(0);
  endtask

  // 20-byte records of a tag and random bytes, each coded as the random
  // bytes and a match of the next tag from the record before
  task automatic make_tag_page(input int unsigned tag, input int unsigned records);
    int unsigned op;
    slen = 0;
    put_seq(20, 20, tag);
    op = 20 + tag;
    for (int r = 2; r < int'(records); r++) begin
      put_seq(20 - tag, 20, tag);
      op += 20;
    end
    put_zero_tail(20 - tag, op);
  endtask

  // 16 random words, then words drawn from them, each a match from the
  // latest copy of its word, run on while the next words agree
  task automatic make_word_page();
    int unsigned word_id[1024];
    int unsigned words;
    int unsigned literals;
    for (int i = 0; i < 1024; i++) word_id[i] = (i < 16) ? i : $urandom_range(15);
    slen = 0;
    words = 16;
    literals = 64;
    while (slen < 2020) begin
      int unsigned from;
      int unsigned run;
      from = words - 1;
      while (word_id[from] != word_id[words]) from--;
      run = 1;
      while (word_id[from+run] == word_id[words+run]) run++;
      put_seq(literals, 4 * (words - from), 4 * run);
      literals = 0;
      words += run;
    end
    put_zero_tail(0, 4 * words);
  endtask

  // records of a 4-byte tag and 32 random bytes
  task automatic make_run32_page();
    int unsigned op;
    slen = 0;
    put_seq(36, 36, 4);
    op = 40;
    while (slen + 36 + 51 <= 2050) begin
      put_seq(32, 36, 4);
      op += 36;
    end
    put_zero_tail(32, op);
  endtask

  // sequences of 0 and 3 literals in turn, each with a 4-byte match a whole
  // number of words back
  task automatic make_alternating_page();
    int unsigned op;
    slen = 0;
    put_seq(64, 4 * $urandom_range(1, 16), 4);
    op = 68;
    for (int n = 0; slen + 6 + 16 <= 2050; n++) begin
      put_seq(3 * (n % 2), 4 * $urandom_range(1, 16), 4);
      op += 3 * (n % 2) + 4;
    end
    put_zero_tail(0, op);
  endtask

  // records of a few random bytes and a tag, each coded as the random bytes
  // and a match of the tag from the record before, up to a half-size stream
  task automatic make_record_page(input int unsigned record, input int unsigned tag);
    int unsigned op;
    slen = 0;
    put_seq(record, record, tag);
    op = record + tag;
    while (slen + (record - tag) + 3 + 16 <= 2050) begin
      put_seq(record - tag, record, tag);
      op += record;
    end
    put_zero_tail(record - tag, op);
  endtask

  task automatic rate_job(input string name);
    longint cycles;
    page_job(name, PAGE_4K);
    cycles = longint'(last_w_cycle - first_data_cycle);
    $display("%s: %0d input bytes, %0d cycles", name, slen, cycles);
    checks++;
    if (cycles > EXT_LIMIT) begin
      errors++;
      $error("%s: %0d cycles from first read data to last write beat, limit %0d", name, cycles,
             EXT_LIMIT);
    end
  endtask

  // Half-size pages of short sequences, which the parser must decode at the
  // copy engine's rate. Each is held to the limit of the extension pages.
  task automatic rate_tests();
    memory_defaults();
    make_tag_page(4, 101);
    rate_job("page of 16 literals and 4-byte tags");
    make_tag_page(5, 106);
    rate_job("page of 15 literals and 5-byte tags");
    make_word_page();
    rate_job("page of repeated words");
    make_run32_page();
    rate_job("page of 32 literals and 4-byte tags");
  endtask

  // the lz4 library's page of the stream buffer
  byte unsigned library_page[PAGE_64K];

  function automatic int library_decode(input int unsigned size, input int unsigned dsize);
    int produced;
    stream_to_c(slen);
    if (dsize != 0) begin
      produced = dpi_lz4_decompress_dict(int'(slen), int'(size), int'(dsize));
    end else begin
      produced = dpi_lz4_decompress(int'(slen), int'(size));
    end
    for (int i = 0; i < int'(size); i++) library_page[i] = byte'(dpi_lz4_page_get(i));
    return produced;
  endfunction

  task automatic compare_library_page(input string name, input int unsigned size);
    checks++;
    for (int i = 0; i < int'(size); i++) begin
      if (dst_mem[int'(cur_dst-DST_BASE)+i] != library_page[i]) begin
        errors++;
        $error("%s: byte %0d is %h, the lz4 library gives %h", name, i,
               dst_mem[int'(cur_dst-DST_BASE)+i], library_page[i]);
        break;
      end
    end
  endtask

  // a hand-made half-size page, which the lz4 library must take, at the copy rate
  task automatic shape_job(input string name);
    checks++;
    if (library_decode(PAGE_4K, 0) != PAGE_4K) begin
      errors++;
      $error("%s: the lz4 library does not decode the stream to a whole page", name);
    end
    $display("%s: %0d sequences, largest offset %0d", name, sequences, largest_offset(slen));
    rate_job(name);
    compare_library_page(name, PAGE_4K);
  endtask

  // records of one random byte and a 4-byte tag from a pool of eight, each
  // coded as the byte and a match of the tag from its latest record
  task automatic make_tag_pool_page();
    int unsigned latest [8];
    int unsigned record;
    slen = 0;
    sequences = 0;
    for (int t = 0; t < 8; t++) latest[t] = t;
    for (record = 8; slen + 4 + 16 <= 2050; record++) begin
      int unsigned tag;
      tag = $urandom_range(7);
      put_seq((record == 8) ? 41 : 1, 5 * (record - latest[tag]), 4);
      latest[tag] = record;
    end
    put_zero_tail(0, 5 * record);
  endtask

  // sequences of two literal counts in turn, each with a 4-byte match from
  // 5 to 60 bytes back
  task automatic make_pair_page(input int unsigned first, input int unsigned second);
    int unsigned op;
    slen = 0;
    sequences = 0;
    put_seq(64, $urandom_range(5, 60), 4);
    op = 68;
    for (int n = 0; slen + 6 + 16 <= 2050; n++) begin
      int unsigned literals;
      literals = (n % 2 == 0) ? first : second;
      put_seq(literals, $urandom_range(5, 60), 4);
      op += literals + 4;
    end
    put_zero_tail(0, op);
  endtask

  // sequences of 0 to 3 literals and a 4- to 6-byte match, at offsets of 1
  // to 128 or, far_share times in 100, above 128
  task automatic make_short_mix_page(input int unsigned far_share);
    int unsigned op;
    slen = 0;
    sequences = 0;
    put_seq(256, $urandom_range(1, 128), 4);
    op = 260;
    while (slen + 9 + 16 <= 2050) begin
      int unsigned literals;
      int unsigned length;
      int unsigned offset;
      literals = $urandom_range(0, 3);
      length   = $urandom_range(4, 6);
      if ($urandom_range(99) < far_share) begin
        offset = $urandom_range(129, op + literals);
      end else begin
        offset = $urandom_range(1, 128);
      end
      put_seq(literals, offset, length);
      op += literals + length;
    end
    put_zero_tail(0, op);
  endtask

  // 256 random bytes, then records of a few random bytes and a 4-byte
  // match from first to last records back, all of them far. Where the
  // matches reach past 256 bytes, the random bytes are first repeated up to
  // 1,536, so that the offsets spread up to 4,000 within a half-size stream.
  task automatic make_far_record_page(input int unsigned literals, input int unsigned first,
                                      input int unsigned last);
    int unsigned op;
    int unsigned record;
    record = literals + 4;
    slen = 0;
    sequences = 0;
    put_seq(256, 4 * $urandom_range(33, 50), 4);
    op = 260;
    if (record * last > 256) begin
      put_seq(0, 256, 1280);
      op += 1280;
    end
    while (slen + literals + 3 + 16 <= 2050) begin
      int unsigned reach;
      reach = (op + literals) / record;
      put_seq(literals, record * $urandom_range(first, (last < reach) ? last : reach), 4);
      op += record;
    end
    put_zero_tail(0, op);
  endtask

  // Half-size pages made only of sequences of zero to three literals and a
  // 4- to 6-byte match, at near and far offsets, each held to the limit of
  // the extension pages. They run alone, in a row of their own.
  task automatic short_literal_tests();
    memory_defaults();
    make_alternating_page();
    rate_job("page of 0 and 3 literals in turn with 4-byte matches");
    make_record_page(5, 4);
    rate_job("page of 1 literal and 4-byte tags");
    make_record_page(6, 4);
    rate_job("page of 2 literals and 4-byte tags");

    make_tag_pool_page();
    shape_job("page of 1 literal and tags from a pool of 8");
    make_pair_page(0, 1);
    shape_job("page of 0 and 1 literals in turn");
    make_pair_page(0, 2);
    shape_job("page of 0 and 2 literals in turn");
    make_pair_page(0, 3);
    shape_job("page of 0 and 3 literals in turn, near offsets");
    make_pair_page(1, 2);
    shape_job("page of 1 and 2 literals in turn");
    make_pair_page(3, 3);
    shape_job("page of 3 literals and 4-byte matches");
    make_short_mix_page(0);
    shape_job("page of 0 to 3 literals and 4- to 6-byte matches");
    make_short_mix_page(50);
    shape_job("page of 0 to 3 literals and 4- to 6-byte matches, half far");

    make_far_record_page(0, 33, 50);
    shape_job("page of 4-byte words from 132 to 200 back");
    make_far_record_page(0, 33, 1000);
    shape_job("page of 4-byte words from 132 to 4,000 back");
    make_far_record_page(1, 26, 40);
    shape_job("page of 1 literal and 4-byte matches from 130 to 200 back");
    make_far_record_page(1, 26, 800);
    shape_job("page of 1 literal and 4-byte matches from 130 to 4,000 back");
  endtask

  // where the fuzz stream's sequences lie, for its corrupted copies
  int unsigned  fuzz_offset_at[   $];
  int unsigned  fuzz_match_at [   $];
  bit           fuzz_short    [   $];
  byte unsigned fuzz_stream   [MAXB];
  int unsigned  fuzz_len;
  int unsigned  fuzz_status   [  16];
  int unsigned  fuzz_cause    [   8];
  int unsigned  fuzz_riders;
  int unsigned  fuzz_verify;
  int unsigned  fuzz_dict;

  // Random stream up to the end of a page. Most sequences have 0 to 3
  // literals and a 4- to 18-byte match at a short (1 to 15), near or far
  // offset, among literal runs of 14 to 33, long matches and, with a
  // dictionary of dsize bytes, offsets that reach into it.
  task automatic make_fuzz_stream(input int unsigned size, input int unsigned dsize);
    int unsigned op;
    slen = 0;
    sequences = 0;
    op = 0;
    fuzz_offset_at.delete();
    fuzz_match_at.delete();
    fuzz_short.delete();
    forever begin
      int unsigned literals;
      int unsigned length;
      int unsigned reach;
      int unsigned offset;
      literals = ($urandom_range(7) == 0) ? $urandom_range(14, 33) : $urandom_range(0, 3);
      if ($urandom_range(11) != 0) begin
        length = $urandom_range(4, 18);
      end else begin
        length = ($urandom_range(3) == 0) ? $urandom_range(41, 300) : $urandom_range(19, 40);
      end
      if (op + literals == 0 && dsize == 0) literals = 1;
      if (op + literals > size - 12 || op + literals + 4 > size - 5) break;
      if (op + literals + length > size - 5) length = size - 5 - op - literals;
      reach = op + literals + dsize;
      if (reach > 65535) reach = 65535;
      case ($urandom_range(
          6
      ))
        0, 1: offset = $urandom_range(1, 15);
        2, 3: offset = $urandom_range(16, 128);
        4, 5: offset = $urandom_range(129, (reach > 129) ? reach : 129);
        default: begin
          if (dsize != 0) begin
            offset = op + literals + $urandom_range(1, dsize);
          end else begin
            offset = $urandom_range(1, reach);
          end
        end
      endcase
      if (offset > reach) offset = $urandom_range(1, reach);
      fuzz_short.push_back(literals <= 3 && length <= 18);
      fuzz_match_at.push_back(op + literals);
      fuzz_offset_at.push_back(
          slen + 1 + literals + ((literals >= 15) ? (literals - 15) / 255 + 1 : 0));
      put_seq(literals, offset, length);
      op += literals + length;
    end
    put_seq(size - op, -1, 0);
  endtask

  // a sequence with three short ones either side, now and then among the
  // last twelve, where the rules at the input and page end come into play
  function automatic int unsigned pick_rider();
    int count;
    count = fuzz_short.size();
    for (int tries = 0; tries < 64; tries++) begin
      int j;
      bit among;
      if ($urandom_range(3) == 0) begin
        j = $urandom_range((count > 12) ? count - 12 : 0, count - 1);
      end else begin
        j = $urandom_range(0, count - 1);
      end
      among = 1'b1;
      for (int k = j - 3; k <= j + 3; k++) begin
        if (k >= 0 && k < count && !fuzz_short[k]) among = 1'b0;
      end
      if (among) begin
        fuzz_riders++;
        return j;
      end
    end
    return $urandom_range(0, count - 1);
  endfunction

  // a job of the stream buffer against the model, and of a valid stream
  // also against the lz4 library's page
  task automatic fuzz_job(input string name, input int unsigned size, input int unsigned dsize,
                          input bit load, input bit valid, input bit verify, input bit crc_en,
                          input logic [31:0] exp_stream, input logic [31:0] exp_page);
    run_dict_size = dsize;
    run_dict_load = load;
    run_job(name, slen, size, verify, crc_en, exp_stream, exp_page, -1, valid, 1'b0);
    run_dict_size = 0;
    run_dict_load = 1'b0;
    fuzz_status[last_done.status]++;
    fuzz_verify += verify;
    fuzz_dict += (dsize != 0);
    if (last_done.status == ST_DECODE_ERR) fuzz_cause[last_done.detail[2:0]]++;
    if (valid && !verify) compare_library_page(name, size);
  endtask

  // The model must give the cause that the rules give to an offset made
  // zero or one beyond the first byte before the page.
  task automatic check_injected_cause(input string name, input int unsigned size,
                                      input int unsigned dsize, input cause_e cause);
    int status;
    int model_cause;
    int page_crc;
    int stream_crc;
    run_dict_size = dsize;
    void'(model_run(slen, size, 1'b0, 0, 0, status, model_cause, page_crc, stream_crc));
    run_dict_size = 0;
    checks++;
    if (model_cause != int'(cause)) begin
      errors++;
      $error("%s: rules give cause %0d, model %0d", name, cause, model_cause);
    end
  endtask

  // Fuzz of short sequences on 4 KB, 16 KB and 64 KB pages, with and without
  // dictionaries, random read timing and write stalls. Every valid page is
  // followed by two corrupted copies, and some pages and copies run as
  // verify passes.
  localparam int FUZZ_PAGES = 512;

  task automatic short_fuzz_tests();
    int unsigned     dsize;
    longint unsigned start_cycle;
    dsize = 0;
    start_cycle = cycle;
    foreach (fuzz_status[i]) fuzz_status[i] = 0;
    foreach (fuzz_cause[i]) fuzz_cause[i] = 0;
    fuzz_riders = 0;
    fuzz_verify = 0;
    fuzz_dict   = 0;
    for (int n = 0; n < FUZZ_PAGES; n++) begin
      int unsigned        size;
      int unsigned        page_dict;
      bit                 load;
      logic        [31:0] page_crc;
      logic        [31:0] stream_crc;
      string              label;
      size = (n % 16 == 15) ? PAGE_64K : ((n % 4 == 1) ? PAGE_16K : PAGE_4K);
      page_dict = 0;
      load = 1'b0;
      if (size != PAGE_64K && n % 3 == 0) begin
        if (dsize == 0 || n % 9 == 0) begin
          case ($urandom_range(
              2
          ))
            0: dsize = 64;
            1: dsize = 64 * $urandom_range(1, 256);
            default: dsize = DICT_MAX;
          endcase
          make_dict($urandom_range(2), dsize);
          load = 1'b1;
        end
        page_dict = dsize;
      end
      if (n % 8 == 0) begin
        memory_defaults();
      end else begin
        memory_random();
      end
      make_fuzz_stream(size, page_dict);
      label = $sformatf("fuzz %0d (%0d KB, dictionary %0d)", n, size / 1024, page_dict);

      // the valid page
      checks++;
      if (library_decode(size, page_dict) != int'(size)) begin
        errors++;
        $error("%s: the lz4 library does not decode the stream to a whole page", label);
      end
      for (int i = 0; i < int'(size); i++) page[i] = library_page[i];
      page_to_c(size);
      page_crc = dpi_page_crc32(int'(size));
      stream_crc = dpi_stream_crc32(int'(slen));
      fuzz_stream = stream;
      fuzz_len = slen;
      fuzz_job(label, size, page_dict, load, 1'b1, (n % 5 == 4), n[0], stream_crc, page_crc);

      // two corrupted copies
      for (int c = 0; c < 2; c++) begin
        int unsigned kind;
        string       name;
        stream = fuzz_stream;
        slen   = fuzz_len;
        kind   = (2 * n + c + n / 2) % 4;
        memory_random();
        case (kind)
          0: begin
            int position;
            position = $urandom_range(slen - 1);
            stream[position] = stream[position] ^ (8'h01 << $urandom_range(7));
            name = $sformatf("%s, bit flip at byte %0d", label, position);
          end
          1: begin
            slen = $urandom_range(1, slen - 1);
            name = $sformatf("%s, cut to %0d bytes", label, slen);
          end
          default: begin
            int unsigned j;
            int unsigned offset;
            j = pick_rider();
            offset = (kind == 2) ? 0 : fuzz_match_at[j] + page_dict + 1;
            stream[fuzz_offset_at[j]] = byte'(offset);
            stream[fuzz_offset_at[j]+1] = byte'(offset >> 8);
            name = $sformatf(
                "%s, sequence %0d of %0d at %0d with offset %0d",
                label,
                j,
                fuzz_short.size(),
                fuzz_match_at[j],
                offset
            );
            check_injected_cause(name, size, page_dict,
                                 (kind == 2) ? CAUSE_ZERO_OFFSET : CAUSE_OFFSET_BEGIN);
          end
        endcase
        fuzz_job(name, size, page_dict, 1'b0, 1'b0, (c == 1 && n % 3 == 1), $urandom_range(1),
                 stream_crc, page_crc);
      end
    end
    $display("short fuzz: %0d jobs in %0d cycles, %0d with a dictionary, %0d verify passes",
             3 * FUZZ_PAGES, cycle - start_cycle, fuzz_dict, fuzz_verify);
    $display("short fuzz: %0d offsets made zero or one beyond among short sequences", fuzz_riders);
    $display("watchdog: at most %0d cycles not waiting on memory past the bound, limit %0d",
             bound_slack_max, WATCHDOG_MARGIN);
    $display("short fuzz: %0d SUCCESS, %0d DECODE_ERR, %0d STREAM_CRC_ERR, %0d CRC_ERR",
             fuzz_status[ST_SUCCESS], fuzz_status[ST_DECODE_ERR], fuzz_status[ST_STREAM_CRC_ERR],
             fuzz_status[ST_CRC_ERR]);
    $display("short fuzz: causes 1 to 6 seen %0d %0d %0d %0d %0d %0d", fuzz_cause[1],
             fuzz_cause[2], fuzz_cause[3], fuzz_cause[4], fuzz_cause[5], fuzz_cause[6]);
  endtask

  // largest offset of a well-formed stream in the stream buffer
  function automatic int unsigned largest_offset(input int unsigned length);
    int unsigned ip;
    int unsigned largest;
    ip = 0;
    largest = 0;
    while (ip < length) begin
      int unsigned token;
      int unsigned literals;
      token = stream[ip];
      ip++;
      literals = token >> 4;
      if (literals == 15) begin
        while (ip < length && stream[ip] == 255) begin
          literals += 255;
          ip++;
        end
        literals += stream[ip];
        ip++;
      end
      ip += literals;
      if (ip + 2 > length) break;
      if ((stream[ip] | (int'(stream[ip+1]) << 8)) > largest) begin
        largest = stream[ip] | (int'(stream[ip+1]) << 8);
      end
      ip += 2;
      if ((token & 15) == 15) begin
        while (ip < length && stream[ip] == 255) ip++;
        ip++;
      end
    end
    return largest;
  endfunction

  // the 64 KB edges of every bound check and of the length fields
  task automatic page_64k_edges();
    slen = 0;
    put_seq(65000, 0, 4);
    expect_cause("64 KB zero offset at 65,000", PAGE_64K, CAUSE_ZERO_OFFSET);
    slen = 0;
    put_seq(65000, 65001, 4);
    expect_cause("64 KB offset past start by one", PAGE_64K, CAUSE_OFFSET_BEGIN);
    slen = 0;
    put_seq(65534, 65535, 4);
    expect_cause("64 KB offset 65,535 at 65,534", PAGE_64K, CAUSE_OFFSET_BEGIN);
    slen = 0;
    put_seq(65535, 65535, 4);
    expect_cause("64 KB offset 65,535 at 65,535", PAGE_64K, CAUSE_END_OF_BLOCK);
    slen = 0;
    put_seq(12, 12, PAGE_64K - 12 - 12 - 8);
    put_seq(8, 65535, 4);
    put_seq(5, -1, 0);
    expect_cause("64 KB offset 65,535 at 65,524", PAGE_64K, CAUSE_OFFSET_BEGIN);
    slen = 0;
    put_seq(12, 12, PAGE_64K - 12 - 12);
    put_seq(0, 65524, 7);
    put_seq(5, -1, 0);
    expect_cause("64 KB offset 65,524 at 65,524", PAGE_64K, CAUSE_NONE);
    slen = 0;
    put(8'hF0);
    put_len(PAGE_64K + 1 - 15);
    expect_cause("64 KB literals one past the page", PAGE_64K, CAUSE_OUT_OVERRUN);
    slen = 0;
    put_seq(8, 1, PAGE_64K - 5 - 8 + 1);
    put_seq(5, -1, 0);
    expect_cause("64 KB match into the last five bytes", PAGE_64K, CAUSE_OUT_OVERRUN);
    slen = 0;
    put_seq(8, 1, PAGE_64K - 5 - 8);
    put_seq(5, -1, 0);
    expect_cause("64 KB match ending at the last five bytes", PAGE_64K, CAUSE_NONE);
    slen = 0;
    put_seq(PAGE_64K - 100, -1, 0);
    slen -= 40;
    expect_cause("64 KB literals past the input", PAGE_64K, CAUSE_IN_OVERRUN);
    slen = 0;
    put(8'hF0);
    for (int i = 0; i < 256; i++) put(255);
    expect_cause("64 KB input ends after 256 extension bytes", PAGE_64K, CAUSE_TRUNCATED);
    slen = 0;
    put_seq(65000, 1, 4);
    slen--;
    expect_cause("64 KB input ends inside the offset", PAGE_64K, CAUSE_TRUNCATED);
    slen = 0;
    put_seq(8, 1, PAGE_64K - 12 - 8 + 1);
    put_seq(0, 1, 4);
    put_seq(5, -1, 0);
    expect_cause("64 KB match starting past the limit", PAGE_64K, CAUSE_END_OF_BLOCK);
    slen = 0;
    put_seq(PAGE_64K - 1, -1, 0);
    expect_cause("64 KB output short by one", PAGE_64K, CAUSE_END_OF_BLOCK);
    slen = 0;
    put_seq(PAGE_64K, -1, 0);
    expect_cause("64 KB one literal run", PAGE_64K, CAUSE_NONE);

    // literal fields of 65,294 and 65,295 and match length fields of 65,298
    // and 65,299, where the extension takes 255 and 256 bytes of 255
    slen = 0;
    put_seq(65294, 1, PAGE_64K - 5 - 65294);
    put_seq(5, -1, 0);
    expect_cause("64 KB literal field 65,294", PAGE_64K, CAUSE_NONE);
    slen = 0;
    put_seq(65295, 1, PAGE_64K - 5 - 65295);
    put_seq(5, -1, 0);
    expect_cause("64 KB literal field 65,295", PAGE_64K, CAUSE_NONE);
    slen = 0;
    put_seq(8, 3, 65298 + 4);
    put_seq(PAGE_64K - 8 - 65302, -1, 0);
    expect_cause("64 KB match field 65,298", PAGE_64K, CAUSE_NONE);
    slen = 0;
    put_seq(8, 3, 65299 + 4);
    put_seq(PAGE_64K - 8 - 65303, -1, 0);
    expect_cause("64 KB match field 65,299", PAGE_64K, CAUSE_NONE);
  endtask

  task automatic lz4_job_expect_fail(input string name);
    int length;
    make_page(4, PAGE_4K);
    length = compress_page(PAGE_4K);
    run_job(name, length, PAGE_4K, 1'b0, 1'b0, 0, 0, -1, 1'b0, 1'b0);
    checks++;
    if (done.status != ST_RD_ERR) begin
      errors++;
      $error("%s: ended as %s", name, done.status.name());
    end
  endtask

  // Bits are flipped in copy A's macros, one flipper each, because a task
  // cannot pick a generate block by a variable.
  localparam int unsigned MACRO_W = 64;
  localparam int unsigned MACRO_D = 64;
  localparam int unsigned MACRO_COLUMNS = (tmc_dlane_pkg::BANK_W + MACRO_W - 1) / MACRO_W;
  localparam int unsigned MACRO_ROWS = tmc_dlane_pkg::BANK_DEPTH / MACRO_D;

  int unsigned flip_bank;
  int unsigned flip_row;
  int unsigned flip_bit;
  event        flip_now;

  for (genvar bank = 0; bank < 2; bank++) begin : g_flip_bank
    for (genvar row = 0; row < MACRO_ROWS; row++) begin : g_flip_row
      for (genvar column = 0; column < MACRO_COLUMNS; column++) begin : g_flip_column
        always @(flip_now) begin
          if (flip_bank == bank && flip_row / MACRO_D == row && flip_bit / MACRO_W == column) begin
            u_dut.u_dobuf.g_bank_a[bank].g_row[row].u_ram.g_macro.g_row[0].g_column[column].g_rf64x64.u_macro.mem_r[flip_row%MACRO_D][flip_bit%MACRO_W] ^= 1'b1;
          end
        end
      end
    end
  end

  // two bits of the first word of a line of copy A
  task automatic flip_copy_a(input int unsigned line);
    for (int f = 0; f < 2; f++) begin
      flip_bank = line % 2;
      flip_row  = line / 2;
      flip_bit  = 3 + 17 * f;
      ->flip_now;
      #0;
    end
  endtask

  // Dictionary of the given kind in memory and in the library: random bytes,
  // words, or words ending in a short period that a page can run on with.
  // The dictionary starts at any 64-byte boundary of a block.
  task automatic make_dict(input int unsigned kind, input int unsigned dsize);
    string letters = "dictionary lane queue page ";
    int unsigned period;
    cur_dict = DICT_BASE + 48'(64 * $urandom_range(3));
    period   = $urandom_range(1, 40);
    for (int i = 0; i < int'(dsize); i++) begin
      case (kind)
        0: dict_mem[i] = byte'($urandom_range(255));
        1: dict_mem[i] = byte'(letters[$urandom_range(letters.len()-1)]);
        default: begin
          if (i < int'(dsize) - 200 || i < int'(period)) begin
            dict_mem[i] = byte'($urandom_range(255));
          end else begin
            dict_mem[i] = dict_mem[i-int'(period)];
          end
        end
      endcase
    end
    for (int i = 0; i < int'(dsize); i++) dpi_dict_set(i, int'(dict_mem[i]));
  endtask

  // A page of runs copied from the dictionary, from its own past and of
  // random bytes. It starts by running on with the dictionary's last bytes,
  // so that the library's matches cross from the dictionary into the page.
  task automatic make_dict_page(input int unsigned dsize, input int unsigned size);
    int i;
    int lead;
    lead = $urandom_range(0, 150);
    for (i = 0; i < lead && i < int'(size); i++) begin
      page[i] = (int'(dsize) - 40 + i >= 0) ? dict_mem[int'(dsize)-40+i] :
          byte'($urandom_range(255));
    end
    while (i < int'(size)) begin
      int run;
      int from;
      run = $urandom_range(4, 48);
      case ($urandom_range(
          3
      ))
        0, 1: begin
          from = $urandom_range(0, int'(dsize) - 1);
          for (int k = 0; k < run && i < int'(size); k++, i++) begin
            page[i] = (from + k < int'(dsize)) ? dict_mem[from+k] : page[from+k-int'(dsize)];
          end
        end
        2: begin
          if (i > 8) begin
            from = $urandom_range(0, i - 1);
            for (int k = 0; k < run && i < int'(size); k++, i++) page[i] = page[from+k];
          end
        end
        default: begin
          for (int k = 0; k < run && i < int'(size); k++, i++) page[i] = byte'($urandom_range(255));
        end
      endcase
    end
  endtask

  // Run the stream buffer as a job with the dictionary flag (or without it,
  // on a lane that holds one). The library's dictionary decoder gives the
  // page, and a failing job must end with the status and cause given.
  task automatic dict_run(input string name, input int unsigned size, input int unsigned dsize,
                          input bit flag, input bit load_req, input bit verify,
                          input bit expect_load, input bit expect_drop, input status_e exp_status,
                          input cause_e exp_cause, input int stop_after);
    int                     produced;
    int unsigned            align;
    logic            [31:0] page_crc;
    logic            [31:0] stream_crc;
    longint unsigned        start_cycle;
    longint unsigned        start_waits;
    longint                 limit;
    lane_done_t             result;
    int unsigned            drops_before;
    int                     slack;

    // the library's page through the dictionary
    stream_to_c(slen);
    produced = dpi_lz4_decompress_dict(int'(slen), int'(size), int'(dsize));
    checks++;
    if ((produced == int'(size)) != (exp_status inside {ST_SUCCESS, ST_RD_ERR, ST_ECC_ERR,
                                                         ST_ABORTED})) begin
      errors++;
      $error("%s: the lz4 library decodes %0d bytes, expected %s", name, produced,
             exp_status.name());
    end
    for (int i = 0; i < int'(size); i++) model_page[i] = byte'(dpi_lz4_page_get(i));
    for (int i = 0; i < int'(size); i++) page[i] = model_page[i];
    page_to_c(size);
    page_crc = dpi_page_crc32(int'(size));
    stream_crc = dpi_stream_crc32(int'(slen));

    align = $urandom_range(31) + 32 * $urandom_range(3);
    cur_src = SRC_BASE + 48'(align);
    cur_len = slen;
    cur_page = size;
    cur_dst = DST_BASE + 48'(size * $urandom_range(1));
    cur_dict_len = dsize;
    for (int i = 0; i < int'(slen); i++) src_mem[align+i] = stream[i];
    for (int i = 0; i < DST_SPAN_SMALL; i++) dst_mem[i] = 8'hA5;
    beats_seen = 0;
    bursts_seen = 0;
    dict_bursts = 0;
    fault_seen = 1'b0;
    fault_addr = '0;
    cur_pasid = next_pasid(cur_pasid);
    err_pulses = 0;
    drops_before = dict_drops;

    @(negedge clk);
    job_valid = 1'b1;
    job = '0;
    job.dict = flag;
    job.dict_load = load_req;
    job.dict_cfg.base = DICT_BASE_W'(cur_dict >> 6);
    job.dict_cfg.size = DICT_SIZE_W'(dsize / 64);
    job.job = job_id_t'(jobs_run);
    job.pasid = cur_pasid;
    job.verify = verify;
    job.page = (size == PAGE_16K) ? PG_16K : PG_4K;
    job.stream_crc_en = 1'b1;
    job.src_addr = cur_src;
    job.src_len = LEN_W'(slen);
    job.dst_addr = cur_dst;
    job.page_crc = page_crc;
    job.stream_crc = stream_crc;
    wait_ready(name);
    @(negedge clk);
    job_valid = 1'b0;
    start_cycle = cycle;
    start_waits = memory_waits;
    limit = job_bound(slen, size, flag, dsize) + WATCHDOG_MARGIN;
    while (!done_valid) begin
      stop_valid = (stop_after >= 0 && cycle - start_cycle == longint'(stop_after));
      stop_job   = job_id_t'(jobs_run);
      @(negedge clk);
      if (working_cycles(start_cycle, start_waits) > limit) begin
        $fatal(
            1,
            "TEST FAILED tmc_dlane_tb, %s: no completion within %0d cycles not waiting on memory",
            name, limit);
      end
    end
    result = done;
    note_slack(working_cycles(start_cycle, start_waits) - job_bound(slen, size, flag, dsize));
    slack = int'(u_dut.progress_r) - int'(slen) - int'(size) - int'(flag ? dsize / 32 : 0);
    stop_valid = 1'b0;
    repeat (2) @(negedge clk);
    jobs_run++;
    cur_dict_len = 0;
    job.dict = 1'b0;
    job.dict_load = 1'b0;
    job.dict_cfg = '0;
    if (slack > dict_slack_max && exp_status == ST_SUCCESS) begin
      dict_slack_max = slack;
    end

    checks++;
    if (result.status != exp_status) begin
      errors++;
      $error("%s: status %s, expected %s", name, result.status.name(), exp_status.name());
    end else if (exp_status == ST_DECODE_ERR) begin
      if (result.detail != 4'(exp_cause) || err_pulses != 1 || result.result != '0) begin
        errors++;
        $error("%s: cause %0d, expected %0d", name, result.detail, exp_cause);
      end
    end else if (exp_status == ST_RD_ERR) begin
      if (!fault_seen || result.result != 64'(fault_addr) || result.detail != 4'(err_resp)) begin
        errors++;
        $error("%s: RD_ERR at %h, fault at %h", name, result.result, fault_addr);
      end
    end else if (exp_status == ST_SUCCESS) begin
      if (result.out_size != SIZE_W'(size) || result.result != {stream_crc, page_crc}
          || err_pulses != 0) begin
        errors++;
        $error("%s: size %0d crcs %h, expected %h %h", name, result.out_size, result.result,
               stream_crc, page_crc);
      end
      for (int i = 0; i < int'(size) && !verify; i++) begin
        if (dst_mem[int'(cur_dst-DST_BASE)+i] != model_page[i]) begin
          errors++;
          $error("%s: byte %0d is %h, the lz4 library gives %h", name, i,
                 dst_mem[int'(cur_dst-DST_BASE)+i], model_page[i]);
          break;
        end
      end
    end
    if (verify) begin
      for (int i = 0; i < DST_SPAN_SMALL; i++) begin
        if (dst_mem[i] != 8'hA5) begin
          errors++;
          $error("%s: verify job wrote byte %0d", name, i);
          break;
        end
      end
    end

    // loads and drops
    checks++;
    if ((dict_bursts != 0) != expect_load
        || (expect_load && !(exp_status inside {ST_RD_ERR, ST_ABORTED})
            && dict_bursts != (int'(cur_dict[7:0]) + dsize + 255) / 256)) begin
      errors++;
      $error("%s: %0d dictionary bursts, a load was %0sexpected", name, dict_bursts,
             expect_load ? "" : "not ");
    end
    if ((dict_drops - drops_before) != (expect_drop ? 1 : 0)) begin
      errors++;
      $error("%s: %0d dictionary drops, expected %0d", name, dict_drops - drops_before,
             expect_drop);
    end
  endtask

  // a page compressed by the lz4 library with a dictionary, and its job
  task automatic dict_lz4_job(input string name, input int unsigned kind, input int unsigned dsize,
                              input int unsigned size, input bit load_req, input bit verify,
                              input bit expect_load);
    make_dict_page(dsize, size);
    page_to_c(size);
    slen = dpi_lz4_compress_dict(int'(dsize), int'(size));
    stream_from_c(slen);
    dict_run(name, size, dsize, 1'b1, load_req, verify, expect_load, 1'b0, ST_SUCCESS, CAUSE_NONE,
             -1);
    checks++;
    for (int i = 0; i < int'(size) && !verify; i++) begin
      if (dst_mem[int'(cur_dst-DST_BASE)+i] != page[i]) begin
        errors++;
        $error("%s: byte %0d differs from the original page", name, i);
        break;
      end
    end
  endtask

  // A copy from the dictionary into the page: literals up to position at,
  // then a match of the given offset that runs past position 0 of the page.
  task automatic crossing_stream(input int unsigned at, input int unsigned offset,
                                 input int unsigned size);
    int unsigned length;
    length = offset - at + 1 + $urandom_range(0, 40);
    if (length < 4) length = 4;
    slen = 0;
    put_seq(at, offset, length);
    put_seq(size - at - length, -1, 0);
  endtask

  task automatic dictionary_tests();
    int unsigned offsets[26] = '{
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
        31,
        64,
        127,
        128,
        129,
        130,
        200,
        1000,
        4000
    };
    memory_random();
    dict_slack_max = -1000000;
    load_extra_max = -1000000;

    // library pages with 64-byte and 16 KB dictionaries, loaded and cached
    make_dict(1, 64);
    dict_lz4_job("64-byte dictionary, loaded", 1, 64, PAGE_4K, 1'b1, 1'b0, 1'b1);
    dict_lz4_job("64-byte dictionary, cached", 1, 64, PAGE_4K, 1'b0, 1'b0, 1'b0);
    make_dict(2, DICT_MAX);
    dict_lz4_job("16 KB dictionary, asked to load", 2, DICT_MAX, PAGE_4K, 1'b1, 1'b0, 1'b1);
    for (int n = 0; n < 8; n++) begin
      memory_random();
      dict_lz4_job($sformatf("16 KB dictionary, cached %0d", n), 2, DICT_MAX,
                   (n % 4 == 3) ? PAGE_16K : PAGE_4K, 1'b0, (n % 3 == 2), 1'b0);
    end
    dict_lz4_job("16 KB page with a 16 KB dictionary", 2, DICT_MAX, PAGE_16K, 1'b1, 1'b0, 1'b1);
    for (int n = 0; n < 6; n++) begin
      int unsigned dsize;
      memory_random();
      dsize = 64 * $urandom_range(1, 256);
      make_dict(n % 3, dsize);
      dict_lz4_job($sformatf("dictionary of %0d bytes", dsize), n % 3, dsize,
                   (n % 2 == 1) ? PAGE_16K : PAGE_4K, 1'b1, (n == 4), 1'b1);
    end

    // offsets that reach the dictionary's first byte, and one beyond
    memory_random();
    make_dict(0, DICT_MAX);
    slen = 0;
    put_seq(100, 100 + DICT_MAX, 8);
    put_seq(PAGE_4K - 108, -1, 0);
    dict_run("offset to the dictionary's first byte", PAGE_4K, DICT_MAX, 1'b1, 1'b1, 1'b0, 1'b1,
             1'b0, ST_SUCCESS, CAUSE_NONE, -1);
    slen = 0;
    put_seq(100, 101 + DICT_MAX, 8);
    put_seq(PAGE_4K - 108, -1, 0);
    dict_run("offset one before the dictionary", PAGE_4K, DICT_MAX, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0,
             ST_DECODE_ERR, CAUSE_OFFSET_BEGIN, -1);
    slen = 0;
    put_seq(0, DICT_MAX, 20);
    put_seq(PAGE_4K - 20, -1, 0);
    dict_run("first match from the dictionary's first byte", PAGE_4K, DICT_MAX, 1'b1, 1'b0, 1'b0,
             1'b0, 1'b0, ST_SUCCESS, CAUSE_NONE, -1);

    // the review's case: ten literals, then offset 14 for 20 bytes
    slen = 0;
    put_seq(10, 14, 20);
    put_seq(PAGE_4K - 30, -1, 0);
    dict_run("offset 14 at position 10 into page line 0", PAGE_4K, DICT_MAX, 1'b1, 1'b0, 1'b0, 1'b0,
             1'b0, ST_SUCCESS, CAUSE_NONE, -1);

    // copies from the dictionary into the page from every position below 16
    memory_defaults();
    rd_latency = 8;
    for (int at = 0; at < 16; at++) begin
      foreach (offsets[o]) begin
        if (offsets[o] > at) begin
          crossing_stream(at, offsets[o], PAGE_4K);
          dict_run($sformatf("crossing at %0d, offset %0d", at, offsets[o]), PAGE_4K, DICT_MAX,
                   1'b1, 1'b0, 1'b0, 1'b0, 1'b0, ST_SUCCESS, CAUSE_NONE, -1);
        end
      end
    end

    // a job without the flag on the lane that holds the dictionary: its
    // offsets before the page are errors, and a good page stays its own
    memory_random();
    slen = 0;
    put_seq(10, 14, 20);
    put_seq(PAGE_4K - 30, -1, 0);
    expect_cause("no flag, offset 14 at position 10", PAGE_4K, CAUSE_OFFSET_BEGIN);
    lz4_job("no flag after dictionary jobs", 4, PAGE_4K, 1'b0, 1'b1, 1'b0);
    slen = 0;
    put_seq(10, 14, 20);
    put_seq(PAGE_4K - 30, -1, 0);
    dict_run("dictionary kept past jobs without the flag", PAGE_4K, DICT_MAX, 1'b1, 1'b0, 1'b0,
             1'b0, 1'b0, ST_SUCCESS, CAUSE_NONE, -1);

    // a 64-byte dictionary after the 16 KB one: nothing of the old one is used
    make_dict(1, 64);
    dict_lz4_job("64-byte dictionary after a 16 KB one", 1, 64, PAGE_4K, 1'b1, 1'b0, 1'b1);
    slen = 0;
    put_seq(10, 75, 20);
    put_seq(PAGE_4K - 30, -1, 0);
    dict_run("64-byte dictionary, offset one before it", PAGE_4K, 64, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0,
             ST_DECODE_ERR, CAUSE_OFFSET_BEGIN, -1);
    slen = 0;
    put_seq(10, 74, 70);
    put_seq(PAGE_4K - 80, -1, 0);
    dict_run("64-byte dictionary, offset to its first byte", PAGE_4K, 64, 1'b1, 1'b0, 1'b0, 1'b0,
             1'b0, ST_SUCCESS, CAUSE_NONE, -1);

    // a 64 KB job drops the dictionary, so the next one loads unasked
    dict_drops = 0;
    lz4_job("64 KB page on a lane with a dictionary", 4, PAGE_64K, 1'b0, 1'b1, 1'b0);
    checks++;
    if (dict_drops != 1) begin
      errors++;
      $error("64 KB job: %0d dictionary drops", dict_drops);
    end
    make_dict(0, 64);
    dict_lz4_job("64-byte dictionary after a 64 KB job", 0, 64, PAGE_4K, 1'b0, 1'b0, 1'b1);

    // a read error on the dictionary's last beat
    make_dict(2, DICT_MAX);
    make_dict_page(DICT_MAX, PAGE_4K);
    page_to_c(PAGE_4K);
    slen = dpi_lz4_compress_dict(DICT_MAX, PAGE_4K);
    stream_from_c(slen);
    err_beat = DICT_MAX / 32 - 1;
    err_resp = RESP_SLVERR;
    dict_run("read error on the dictionary's last beat", PAGE_4K, DICT_MAX, 1'b1, 1'b1, 1'b0, 1'b1,
             1'b1, ST_RD_ERR, CAUSE_NONE, -1);
    checks++;
    if (fault_addr != {(cur_dict + DICT_MAX - 1) >> 8, 8'h00}) begin
      errors++;
      $error("dictionary read error at %h, last burst at %h", fault_addr, {
             (cur_dict + DICT_MAX - 1) >> 8, 8'h00});
    end
    err_beat = -1;
    dict_run("reload after a read error", PAGE_4K, DICT_MAX, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0,
             ST_SUCCESS, CAUSE_NONE, -1);

    // a stop during the load
    memory_defaults();
    dict_run("stop during the load", PAGE_4K, DICT_MAX, 1'b1, 1'b1, 1'b0, 1'b1, 1'b1, ST_ABORTED,
             CAUSE_NONE, 120);
    dict_run("reload after a stop", PAGE_4K, DICT_MAX, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0, ST_SUCCESS,
             CAUSE_NONE, -1);

    // a double-bit error in the dictionary's last line, which the window
    // load reads, then a reload
    flip_copy_a(1023);
    dict_run("double-bit error in dictionary data", PAGE_4K, DICT_MAX, 1'b1, 1'b0, 1'b0, 1'b0, 1'b1,
             ST_ECC_ERR, CAUSE_NONE, -1);
    dict_run("reload after a double-bit error", PAGE_4K, DICT_MAX, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0,
             ST_SUCCESS, CAUSE_NONE, -1);

    // and one far down in the dictionary, which a far read meets
    slen = 0;
    put_seq(200, 200 + DICT_MAX - 64 * 10, 30);
    put_seq(PAGE_4K - 230, -1, 0);
    flip_copy_a(1024 - DICT_MAX / 64 + 10);
    dict_run("double-bit error met by a far read", PAGE_4K, DICT_MAX, 1'b1, 1'b0, 1'b0, 1'b0, 1'b1,
             ST_ECC_ERR, CAUSE_NONE, -1);

    $display("dictionary jobs: at most %0d counted cycles past L + N + D / 32", dict_slack_max);
    $display("dictionary loads: at most %0d counted cycles beyond their beats", load_extra_max);
    checks++;
    if (load_extra_max < 0 || load_extra_max > DICT_DEPTH_TB) begin
      errors++;
      $error("a load counted %0d cycles beyond its beats", load_extra_max);
    end
  endtask

endmodule
