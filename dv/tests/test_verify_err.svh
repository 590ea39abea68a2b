// Changes one byte of a verified job's output in memory once every byte of
// the output has had its write response, which is before the verify pass may
// read it back.
class verify_err_flipper extends tb_b_listener;
  tb_iommu iommu;
  int owner;
  int space;
  longint unsigned first;
  byte unsigned stream[];
  int position;
  byte unsigned mask;
  bit written[];
  int remaining;
  bit armed;
  bit flipped;

  function new(tb_iommu iommu);
    this.iommu = iommu;
  endfunction

  function void arm(tb_job job, const ref byte unsigned stream[], input int position,
                    byte unsigned mask);
    owner = job.serial;
    space = job.space;
    first = 64'(job.desc.dst_addr);
    this.stream = stream;
    this.position = position;
    this.mask = mask;
    written = new[stream.size()];
    remaining = stream.size();
    armed = 1;
    flipped = 0;
  endfunction

  function void flip();
    byte unsigned seen[];
    iommu.read_bytes(space, first, stream.size(), seen);
    if (seen != stream) begin
      tb_report::error("verify_err: the output differs from the model's stream before the change");
    end
    iommu.write_byte(space, first + 64'(position), seen[position] ^ mask);
    flipped = 1;
  endfunction

  virtual function void burst_answered(int instance_id, tb_burst_t burst,
                                       longint unsigned cycle);
    longint unsigned addr;
    longint unsigned offset;
    if (!armed || instance_id != 0 || burst.owner != owner || burst.resp != 0) begin
      return;
    end
    for (int beat = 0; beat <= burst.len; beat++) begin
      for (int lane = 0; lane < BEAT_BYTES; lane++) begin
        addr = burst.addr + 64'(BEAT_BYTES * beat + lane);
        if (!burst.strb[beat][lane] || addr < first) begin
          continue;
        end
        offset = addr - first;
        if (offset >= 64'(stream.size())) begin
          continue;
        end
        if (flipped && int'(offset) == position) begin
          tb_report::error($sformatf("verify_err: output byte %0d written again after its change",
                                     position));
        end
        if (!written[offset]) begin
          written[offset] = 1;
          remaining--;
        end
      end
    end
    if (remaining == 0 && !flipped) begin
      flip();
    end
  endfunction

  virtual function void read_issued(int instance_id, tb_burst_t burst, longint unsigned cycle);
    longint unsigned last;
    last = burst.addr + 64'(BEAT_BYTES * (burst.len + 1));
    if (armed && instance_id == 0 && burst.owner == owner && !flipped
        && burst.addr < first + 64'(stream.size()) && last > first) begin
      tb_report::error($sformatf("verify_err: output read at 0x%0h before its last write response",
                                 burst.addr));
    end
  endfunction
endclass

class test_verify_err extends tb_test;
  verify_err_flipper flipper;
  int next_index;
  int outcomes[16];
  int cases;

  function new(tb_env env);
    super.new(env, "verify_err");
  endfunction

  // byte positions of the tokens, literals and offsets of a well-formed stream
  static function void locate(const ref byte unsigned stream[], ref int tokens[$],
                              ref int literals[$], ref int offsets[$]);
    int position;
    int length;
    int token;
    tokens.delete();
    literals.delete();
    offsets.delete();
    position = 0;
    while (position < stream.size()) begin
      tokens.push_back(position);
      token = int'(stream[position]);
      position++;
      length = token >> 4;
      if (length == 15) begin
        while (position < stream.size() && stream[position] == 255) begin
          length += 255;
          position++;
        end
        length += int'(stream[position]);
        position++;
      end
      for (int i = 0; i < length; i++) begin
        literals.push_back(position + i);
      end
      position += length;
      if (position >= stream.size()) begin
        break;
      end
      offsets.push_back(position);
      position += 2;
      if ((token & 15) == 15) begin
        while (position < stream.size() && stream[position] == 255) begin
          position++;
        end
        position++;
      end
    end
  endfunction

  // outcome of the verify decompression, as the model decodes the changed
  // stream against the job's own page CRC and stream CRC
  function status_e verify_outcome(const ref byte unsigned corrupted[], input int page_size,
                                   int unsigned page_crc, int unsigned stream_crc);
    desc_t desc;
    cpl_t record;
    byte unsigned data[];
    desc = tb_job::make_decompress(0, corrupted.size(), 0, page_size == PAGE_16K, page_crc, 1,
                                   stream_crc, 0);
    if (!tb_ref::predict(desc, corrupted, record, data)) begin
      tb_report::error("verify_err: the model refused the changed stream");
    end
    if (!(record.status inside {ST_DECODE_ERR, ST_STREAM_CRC_ERR, ST_CRC_ERR})) begin
      tb_report::error($sformatf("verify_err: the model decodes the changed stream to status %0d",
                                 record.status));
    end
    return status_e'(record.status);
  endfunction

  // part: which byte of the stream is changed; with read_error the verify
  // pass's last burst also gets an error response
  task run_case(string part, int word_mode, int page_size, bit read_error = 0);
    byte unsigned page[];
    byte unsigned stream[];
    byte unsigned corrupted[];
    int tokens[$];
    int literals[$];
    int offsets[$];
    int status;
    int position;
    byte unsigned mask;
    status_e outcome;
    tb_job job;
    longint unsigned last_beat;
    int response;

    // a page whose stream has literals and matches
    forever begin
      void'(corpus_page(next_index, page_size, page));
      next_index++;
      status = tb_ref::compress(page, word_mode, page_size, stream);
      if (status != int'(ST_SUCCESS)) begin
        continue;
      end
      locate(stream, tokens, literals, offsets);
      if (offsets.size() >= 4 && literals.size() >= 16
          && (!read_error || (stream.size() >= 1024 && stream.size() <= 2048))) begin
        break;
      end
    end

    mask = 8'(1 << $urandom_range(7, 0));
    case (part)
      "literal": position = literals[$urandom_range(literals.size() - 6, 0)];
      "token": position = tokens[$urandom_range(tokens.size() - 1, 0)];
      "offset": position = offsets[$urandom_range(offsets.size() - 1, 0)] + $urandom_range(1, 0);
      "last": position = stream.size() - 1 - $urandom_range(4, 0);
      "first offset": begin
        // the first match then points before the page start
        position = offsets[0] + 1;
        mask = 8'h80;
      end
      default: tb_report::error($sformatf("verify_err: no part %s", part));
    endcase
    corrupted = stream;
    corrupted[position] ^= mask;
    outcome = verify_outcome(corrupted, page_size, tb_ref::crc32(page), tb_ref::crc32(stream));
    if (part == "first offset" && outcome != ST_DECODE_ERR) begin
      tb_report::error($sformatf("verify_err: the model gives status %0d for an offset before the page start",
                                 outcome));
    end

    job = new_compress(0, page, word_mode, -1, 1);
    job.override_status = 1;
    job.forced_status = ST_VERIFY_ERR;
    job.forced_detail = int'(outcome);
    flipper.arm(job, stream, position, mask);

    // The changed offset stops the verify decompression at the first match,
    // in the first burst. The error goes on the last burst, which returns at
    // least 24 beats later on the same read ID.
    if (read_error) begin
      response = $urandom_range(3, 2);
      last_beat = (64'(job.desc.dst_addr) + 64'(stream.size()) - 1) & ~64'h1F;
      void'(env.mem.add_error(0, 0, last_beat, last_beat + 64'(BEAT_BYTES), response));
    end

    env.host[0].submit(0, job);
    env.host[0].wait_done(400_000);
    env.mem.clear_errors();

    if (!flipper.flipped) begin
      tb_report::error($sformatf("verify_err: %s case, the output never had all its write responses",
                                 part));
    end
    if (read_error && job.rd_fail_serial == 0) begin
      tb_report::error("verify_err: the verify pass never read its last burst, so its error response was not given");
    end
    flipper.armed = 0;
    outcomes[int'(outcome)]++;
    cases++;
    $display("verify_err: %s mode %s %0d KB, stream byte %0d of %0d xor 0x%02h, model %0d%s",
             word_mode ? "word" : "byte", part, page_size / 1024, position, stream.size(), mask,
             outcome, read_error ? ", read error on the last burst" : "");
  endtask

  virtual task run();
    string parts[4] = '{"literal", "token", "offset", "last"};

    bring_up();
    env.set_latency(40, 120);
    env.set_backpressure(80, 80);
    env.host[0].setup_queue(0, 4, 4);
    flipper = new(env.iommu[0]);
    env.port[0].listeners.push_back(flipper);
    next_index = 500;

    for (int word_mode = 0; word_mode < 2; word_mode++) begin
      foreach (parts[i]) begin
        run_case(parts[i], word_mode, PAGE_4K);
      end
    end
    run_case("token", 0, PAGE_16K);
    run_case("literal", 1, PAGE_16K);

    run_case("first offset", 0, PAGE_4K);
    run_case("first offset", 1, PAGE_4K, 1);

    if (outcomes[ST_DECODE_ERR] == 0 || outcomes[ST_STREAM_CRC_ERR] == 0) begin
      tb_report::error("verify_err: the cases did not reach both DECODE_ERR and STREAM_CRC_ERR");
    end
    figure($sformatf("%0d changed streams, verify decompression DECODE_ERR %0d, STREAM_CRC_ERR %0d, CRC_ERR %0d",
                     cases, outcomes[ST_DECODE_ERR], outcomes[ST_STREAM_CRC_ERR],
                     outcomes[ST_CRC_ERR]));
  endtask
endclass
