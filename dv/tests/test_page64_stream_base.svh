class page64_stream_base extends tb_test;
  tb_job jobs[$];

  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  // decompression of a page of any size
  function tb_job decompress_job(int inst, const ref byte unsigned stream[],
                                 const ref byte unsigned page[], input int page_size,
                                 bit stream_crc_valid = 1);
    return new_decompress(inst, stream, page, page_size == PAGE_16K, stream_crc_valid, -1, 0, 0,
                          0, -1, '1, '1, page_size == PAGE_64K);
  endfunction

  // literal lengths, offsets and match lengths of a well-formed stream
  static function void sequences(const ref byte unsigned stream[], ref int literal_lengths[$],
                                 ref int offsets[$], ref int match_lengths[$]);
    int position;
    int length;
    int token;
    literal_lengths.delete();
    offsets.delete();
    match_lengths.delete();
    position = 0;
    while (position < stream.size()) begin
      token = int'(stream[position]);
      position++;
      length = token >> 4;
      if (length == 15) begin
        while (position < stream.size()) begin
          length += int'(stream[position]);
          position++;
          if (stream[position-1] != 255) begin
            break;
          end
        end
      end
      literal_lengths.push_back(length);
      position += length;
      if (position + 2 > stream.size()) begin
        break;
      end
      offsets.push_back(int'(stream[position]) | int'(stream[position+1]) << 8);
      position += 2;
      length = (token & 15) + 4;
      if ((token & 15) == 15) begin
        while (position < stream.size()) begin
          length += int'(stream[position]);
          position++;
          if (stream[position-1] != 255) begin
            break;
          end
        end
      end
      match_lengths.push_back(length);
    end
  endfunction

  static function int largest(const ref int values[$]);
    int best;
    best = 0;
    foreach (values[i]) begin
      if (values[i] > best) begin
        best = values[i];
      end
    end
    return best;
  endfunction

  // decode cause the model gives a stream, 0 when it decodes to a whole page
  static function int model_cause(const ref byte unsigned stream[], input int page_size);
    int status;
    int cause;
    int page_crc;
    int stream_crc;
    tb_ref::load(stream);
    status = tmc_model_pkg::tmc_dpi_decompress(tb_ref::in_buf, stream.size(), page_size,
                                               tb_ref::out_buf, cause, page_crc, stream_crc);
    return status < 0 ? -1 : status == int'(ST_SUCCESS) ? 0 : cause;
  endfunction

  // A hand-built stream joins the run only when the lz4 library decodes it
  // to a whole page, which is then the original, and the model agrees.
  function void add_stream(const ref byte unsigned out[$], input int page_size, string label,
                           bit stream_crc_valid = 1);
    byte unsigned stream[];
    byte unsigned page[];
    tb_job job;
    int produced;
    to_array(out, stream);
    produced = tb_ref::lz4_decompress(stream, page_size, page);
    if (produced != page_size) begin
      tb_report::error($sformatf("%s: hand-built stream of %0d bytes decodes to %0d bytes in the lz4 library",
                                 label, stream.size(), produced));
      return;
    end
    if (model_cause(stream, page_size) != 0) begin
      tb_report::error($sformatf("%s: the model gives cause %0d for a good stream", label,
                                 model_cause(stream, page_size)));
    end
    job = decompress_job(0, stream, page, page_size, stream_crc_valid);
    job.label = {name, " ", label};
    jobs.push_back(job);
  endfunction

  // A stream that breaks one decoder rule. The lz4 library must not decode
  // it to a page, and the model must give the cause that the rule names.
  function void add_broken(const ref byte unsigned out[$], input int page_size, int cause,
                           string label);
    byte unsigned stream[];
    byte unsigned decoded[];
    byte unsigned none[];
    tb_job job;
    to_array(out, stream);
    if (tb_ref::lz4_decompress(stream, page_size, decoded) == page_size) begin
      tb_report::error($sformatf("%s: the lz4 library decodes a stream meant to break a rule",
                                 label));
    end
    if (model_cause(stream, page_size) != cause) begin
      tb_report::error($sformatf("%s: the model gives cause %0d, the rules give cause %0d", label,
                                 model_cause(stream, page_size), cause));
    end
    job = decompress_job(0, stream, none, page_size);
    job.label = {name, " ", label};
    jobs.push_back(job);
  endfunction

  // every job must have ended as the model predicts, checked by the scoreboard
  function void check_done();
    foreach (jobs[i]) begin
      if (!jobs[i].done) begin
        tb_report::error($sformatf("%s: no record", jobs[i].describe()));
      end
    end
  endfunction

  // page made of a random head and a copy of the bytes period before it, so
  // that the stream is one literal run of head bytes and one match of offset
  // period to match_end; random bytes follow to the page end
  function void periodic_page(int page_size, int head, int period, int match_end,
                              ref byte unsigned page[]);
    random_page(page_size, page);

    // no match may reach back over the head or on past its end
    if (head > period && page[head - 1] == page[head - 1 - period]) begin
      page[head - 1] ^= 8'h5A;
    end
    for (int i = head; i < match_end; i++) begin
      page[i] = page[i - period];
    end
    if (match_end < page_size && page[match_end] == page[match_end - period]) begin
      page[match_end] ^= 8'hA5;
    end
  endfunction
endclass
