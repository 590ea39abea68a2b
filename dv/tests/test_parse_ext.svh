class test_parse_ext extends test_dict_base;
  // field kinds of good streams, for the lane checks
  localparam int KINDS = 6;
  localparam int K_TOKEN = 0;
  localparam int K_LITERAL_EXT = 1;
  localparam int K_LAST_LITERAL = 2;
  localparam int K_OFFSET_LOW = 3;
  localparam int K_OFFSET_HIGH = 4;
  localparam int K_MATCH_EXT = 5;

  // where a job was changed, and what came of it
  localparam int FIELDS = 15;
  localparam int F_TOKEN = 0;
  localparam int F_LITERAL_EXT = 1;
  localparam int F_OFFSET_LOW = 2;
  localparam int F_OFFSET_HIGH = 3;
  localparam int F_MATCH_EXT = 4;
  localparam int F_LAST_TOKEN = 5;
  localparam int F_LAST_EXT = 6;
  localparam int F_CUT_LENGTH = 7;
  localparam int F_CUT_LITERALS = 8;
  localparam int F_CUT_OFFSET = 9;
  localparam int F_CUT_MATCH = 10;
  localparam int F_CUT_BETWEEN = 11;
  localparam int F_PAGE_END = 12;
  localparam int F_DICT_REACH = 13;
  localparam int F_GOOD = 14;

  // outcome 0 is a good page, 1 to 6 a decode cause and 7 CRC_ERR
  localparam int OUTCOMES = 8;
  localparam int O_CRC = 7;

  string kind_names[KINDS] = '{"token", "literal extension", "last literal", "offset low",
                               "offset high", "match extension"};
  int kind_first[KINDS] = '{0, 1, 16, 17, 18, 19};
  string field_names[FIELDS] = '{"token", "literal extension", "offset low", "offset high",
                                 "match extension", "last token", "last literal extension",
                                 "cut in a length", "cut in literals", "cut in the offset",
                                 "cut in a match extension", "cut between fields", "page end",
                                 "dictionary reach", "good page"};

  // Outcomes that the test must reach at each field. A changed offset keeps
  // the stream's shape, so it can give only causes 1 and 2 or a wrong page.
  // A cut can end a stream only by causes 4, 5 and 6.
  bit planned[FIELDS][OUTCOMES];

  int lengths_long[7] = '{269, 270, 271, 272, 524, 525, 526};
  int last_lengths[12] = '{15, 16, 17, 20, 31, 32, 33, 50, 270, 271, 525, 526};

  // good-stream lanes met by each kind, in the stream's first beat and later
  bit lanes_first[KINDS][32];
  bit lanes_later[KINDS][32];

  tb_job plain[$];
  tb_job dict_jobs[2][$];
  tb_job all_jobs[$];
  int rules[$];
  int fields[$];
  int reached[FIELDS][OUTCOMES];
  int cause_total[OUTCOMES];

  // the page being written
  byte unsigned out[$];
  byte unsigned decoded[$];
  byte unsigned dict[];
  int dict_queue;
  int page_size;
  int start_lane;
  int kinds_at[$];
  int places_at[$];

  // fields of the last sequence written
  int at_token;
  int at_literal_ext[$];
  int at_literals;
  int literal_count;
  int at_offset;
  int at_match_ext[$];
  int at_end;
  int op_at_match;
  int offset_used;

  // literal bytes that the next sequence takes, by index
  byte unsigned planted[int];

  // sweep of literal runs against match lengths
  int sweep_literals[$];
  int sweep_index;

  byte unsigned short_dict[];
  byte unsigned long_dict[];

  function new(tb_env env);
    super.new(env, "parse_ext");
    for (int length = 15; length <= 50; length++) begin
      sweep_literals.push_back(length);
    end
    foreach (lengths_long[i]) begin
      sweep_literals.push_back(lengths_long[i]);
    end
    for (int f = 0; f < FIELDS; f++) begin
      for (int o = 0; o < OUTCOMES; o++) begin
        planned[f][o] = 0;
      end
    end
    for (int f = F_TOKEN; f <= F_LAST_EXT; f++) begin
      for (int o = 1; o <= 6; o++) begin
        planned[f][o] = f != F_OFFSET_LOW && f != F_OFFSET_HIGH;
      end
    end

    // The last run ends on the page's last byte and the input's last byte
    // together, and a match adds output without input, so behind a changed
    // last token or extension the output room never exceeds the input left.
    planned[F_LAST_TOKEN][4] = 0;
    planned[F_LAST_EXT][4] = 0;
    planned[F_OFFSET_LOW][1] = 1;
    planned[F_OFFSET_LOW][2] = 1;
    planned[F_OFFSET_LOW][O_CRC] = 1;
    planned[F_OFFSET_HIGH][1] = 1;
    planned[F_OFFSET_HIGH][2] = 1;
    planned[F_OFFSET_HIGH][O_CRC] = 1;
    planned[F_CUT_LENGTH][5] = 1;
    planned[F_CUT_LITERALS][4] = 1;
    planned[F_CUT_OFFSET][5] = 1;
    planned[F_CUT_MATCH][5] = 1;
    planned[F_CUT_BETWEEN][6] = 1;
    planned[F_PAGE_END][0] = 1;
    planned[F_PAGE_END][3] = 1;
    planned[F_PAGE_END][6] = 1;
    planned[F_DICT_REACH][0] = 1;
    planned[F_DICT_REACH][2] = 1;
    planned[F_GOOD][0] = 1;
  endfunction

  // page writer
  function void begin_page(int size, int lane, int queue = -1);
    out.delete();
    decoded.delete();
    kinds_at.delete();
    places_at.delete();
    page_size = size;
    start_lane = lane;
    dict_queue = queue;
    dict.delete();
    if (queue == 2) begin
      dict = short_dict;
    end else if (queue == 3) begin
      dict = long_dict;
    end
  endfunction

  function void note(int kind, int place);
    kinds_at.push_back(kind);
    places_at.push_back(place);
  endfunction

  function void put_extension(int extra, ref int places[$], input int kind);
    forever begin
      places.push_back(out.size());
      note(kind, out.size());
      if (extra < 255) begin
        out.push_back(8'(extra));
        break;
      end
      out.push_back(8'd255);
      extra -= 255;
    end
  endfunction

  // one sequence, or the literal-only last one
  function void put_ext(int literal_length, int match_length, int offset, bit last = 0);
    int literal_nibble;
    int match_nibble;
    byte unsigned value;
    literal_nibble = literal_length < 15 ? literal_length : 15;
    match_nibble = last ? 0 : match_length - 4 < 15 ? match_length - 4 : 15;
    at_token = out.size();
    note(K_TOKEN, at_token);
    out.push_back(8'((literal_nibble << 4) | match_nibble));
    at_literal_ext.delete();
    if (literal_nibble == 15) begin
      put_extension(literal_length - 15, at_literal_ext, K_LITERAL_EXT);
    end
    at_literals = out.size();
    literal_count = literal_length;
    for (int i = 0; i < literal_length; i++) begin
      value = planted.exists(i) ? planted[i] : 8'($urandom);
      out.push_back(value);
      decoded.push_back(value);
    end
    planted.delete();
    if (literal_length > 0) begin
      note(K_LAST_LITERAL, out.size() - 1);
    end
    at_match_ext.delete();
    op_at_match = decoded.size();
    if (last) begin
      at_offset = -1;
      at_end = out.size();
      return;
    end
    at_offset = out.size();
    offset_used = offset;
    note(K_OFFSET_LOW, at_offset);
    note(K_OFFSET_HIGH, at_offset + 1);
    out.push_back(8'(offset));
    out.push_back(8'(offset >> 8));
    if (match_nibble == 15) begin
      put_extension(match_length - 19, at_match_ext, K_MATCH_EXT);
    end
    at_end = out.size();

    // byte by byte, so an overlapping copy repeats the history
    for (int i = 0; i < match_length; i++) begin
      int from;
      from = op_at_match + i - offset;
      decoded.push_back(from < 0 ? dict[dict.size()+from] : decoded[from]);
    end
  endfunction

  // offsets of 1 to 15, 16 to 128 and above 128, as far as the history goes
  function int pick_offset(int kind, int literal_length);
    int history;
    int low;
    int high;
    history = decoded.size() + literal_length + dict.size();
    if (history > 65535) begin
      history = 65535;
    end
    case (kind % 3)
      0: begin
        low = 1;
        high = 15;
      end
      1: begin
        low = 16;
        high = 128;
      end
      default: begin
        low = 129;
        high = 65535;
      end
    endcase
    if (history < low) begin
      return $urandom_range(history, 1);
    end
    return $urandom_range(history < high ? history : high, low);
  endfunction

  // A sequence fits when a closing match of 4 bytes or more that starts at
  // or before N - 12 still has room, or when it ends exactly where the last
  // literals begin.
  function bit fits(int literal_length, int match_length, int last);
    int after;
    after = decoded.size() + literal_length + match_length;
    if (decoded.size() + literal_length > page_size - 12 || after > page_size - last) begin
      return 0;
    end
    return after == page_size - last || (after + 4 <= page_size - last && after <= page_size - 12);
  endfunction

  function void end_page(int last, int plant = 0);
    int room;
    room = page_size - last - decoded.size();
    if (room > 0) begin
      put_ext(0, room, pick_offset($urandom_range(2, 0), 0));
    end

    // A shorter last run reads its offset from planted zeros, or a match
    // extension of 0xFF bytes that runs to the input's end.
    if (plant == 1) begin
      planted[3] = 0;
      planted[4] = 0;
      planted[last-2] = 0;
      planted[last-1] = 0;
    end else if (plant == 2) begin
      for (int i = 7; i < last; i++) begin
        planted[i] = 8'hFF;
      end
    end
    put_ext(last, 0, 0, 1);
  endfunction

  // Zero and far offsets where a shorter literal run of the target would
  // read its offset: a token with 4 or 10 literals, or an extension of 5.
  function void plant_target();
    planted[3] = 0;
    planted[4] = 0;
    planted[9] = 8'hFF;
    planted[10] = 8'hFF;
    planted[20] = 0;
    planted[21] = 0;
  endfunction

  // The sequence behind the target starts its literals with zeros, so a
  // match extension of the target turned into 0xFF takes its token as a
  // length byte and then reads a zero offset.
  function void plant_follower();
    for (int i = 0; i < 3; i++) begin
      planted[i] = 0;
    end
    put_ext(8, 8, pick_offset(1, 8));
  endfunction

  // the next pair of the sweep, every literal run against every match length
  // from 4 to 60 (44 is prime to 57, so each run meets each length once)
  function void sweep_pair(int index, output int literal_length, output int match_length);
    int count;
    count = sweep_literals.size();
    literal_length = sweep_literals[index%count];
    match_length = 4 + (44 * ((index / count) % 57) + index % count) % 57;
  endfunction

  function void fill_sweep(int last, int limit = -1);
    int literal_length;
    int match_length;
    while (limit != 0) begin
      sweep_pair(sweep_index, literal_length, match_length);
      if (!fits(literal_length, match_length, last)) begin
        break;
      end
      put_ext(literal_length, match_length, pick_offset(sweep_index, literal_length));
      sweep_index++;
      limit--;
    end
  endfunction

  // short runs and matches, to bring the output near a mark
  function void fill_short(int mark);
    int literal_length;
    int match_length;
    forever begin
      literal_length = $urandom_range(40, decoded.size() == 0 ? 1 : 0);
      match_length = $urandom_range(40, 4);
      if (decoded.size() + literal_length + match_length > mark) begin
        break;
      end
      put_ext(literal_length, match_length, pick_offset($urandom_range(2, 0), literal_length));
    end
  endfunction

  // jobs
  function tb_job make_job(const ref byte unsigned stream[], const ref byte unsigned page[]);
    tb_job job;
    int queue;
    queue = dict_queue < 0 ? 0 : dict_queue;
    job = new_decompress(0, stream, page, page_size == PAGE_16K, 1,
                         start_lane + 32 * $urandom_range(1, 0), 0, 0, 0,
                         env.host[0].queue_space[queue], '1, '1, page_size == PAGE_64K);
    job.desc.dict = dict_queue >= 0;
    if (dict_queue < 0) begin
      plain.push_back(job);
    end else begin
      dict_jobs[dict_queue-2].push_back(job);
    end
    all_jobs.push_back(job);
    return job;
  endfunction

  function int library_decode(const ref byte unsigned stream[], ref byte unsigned page[]);
    if (dict.size() > 0) begin
      tb_ref::set_dict(dict);
      return tb_ref::lz4_decompress_dict(stream, page_size, page);
    end
    return tb_ref::lz4_decompress(stream, page_size, page);
  endfunction

  // the outcome the model gives a stream of this page
  function int outcome(const ref byte unsigned stream[], const ref byte unsigned good[]);
    byte unsigned page[];
    byte unsigned none[];
    int cause;
    if (dict.size() > 0) begin
      cause = model_decode(dict, stream, page_size, page);
    end else begin
      cause = model_decode(none, stream, page_size, page);
    end
    if (cause < 0) begin
      tb_report::error("the model refused a stream");
      return -1;
    end
    return cause != 0 ? cause : page == good ? 0 : O_CRC;
  endfunction

  // a good page, which the lz4 library decodes to what the writer meant
  function bit add_good(string label, int field = F_GOOD);
    byte unsigned stream[];
    byte unsigned page[];
    byte unsigned library_page[];
    tb_job job;
    int produced;
    to_array(out, stream);
    to_array(decoded, page);
    produced = library_decode(stream, library_page);
    if (page.size() != page_size || produced != page_size || library_page != page) begin
      tb_report::error($sformatf("%s: writer made %0d bytes, the lz4 library decodes %0d%s",
                                 label, page.size(), produced,
                                 produced == page_size ? " that differ" : ""));
      return 0;
    end
    foreach (kinds_at[i]) begin
      int place;
      place = start_lane + places_at[i];
      if (place < 32) begin
        lanes_first[kinds_at[i]][place] = 1;
      end else begin
        lanes_later[kinds_at[i]][place%32] = 1;
      end
    end
    job = make_job(stream, page);
    job.label = {name, " ", label};
    rules.push_back(0);
    fields.push_back(field);
    return 1;
  endfunction

  // A changed stream, with the outcome that the rules or the model give it.
  // The lz4 library must not decode it to a page, unless the page is wrong or
  // the offset is zero, which the library copies without a check.
  function void add_changed(const ref byte unsigned stream[], const ref byte unsigned good[],
                            input int rule, int field, string label);
    byte unsigned library_page[];
    byte unsigned none[];
    tb_job job;
    if (rule > 1 && rule != O_CRC && library_decode(stream, library_page) == page_size) begin
      tb_report::error($sformatf("%s: the lz4 library decodes a broken stream", label));
    end
    job = make_job(stream, none);
    job.label = {name, " ", label};
    rules.push_back(rule);
    fields.push_back(field);
  endfunction

  // Lane sweep: each good page begins with an extension-bearing sequence
  // placed in the stream's first beat. Even pages put the offset's low byte
  // on lanes 17 to 34 from several starts, odd pages start on every lane.
  function void sweep_pages(int count, int size);
    int target;
    int literal_length;
    int match_length;
    int last;
    for (int page = 0; page < count; page++) begin
      if (page % 2 == 0) begin
        target = 17 + (page / 2) % 18;
        begin_page(size, (page * 7) % (target - 16));
        literal_length = target - start_lane - 2;
      end else begin
        begin_page(size, (page / 2) % 32);
        literal_length = 15 + (page / 2) % 36;
      end
      match_length = 4 + (page * 5) % 57;
      put_ext(literal_length, match_length, $urandom_range(literal_length, 1));
      last = 5 + page % 30;
      fill_sweep(last);
      end_page(last);
      void'(add_good($sformatf("sweep page %0d of %0d bytes, lane %0d", page, size, start_lane)));
    end
  endfunction

  // every byte of the target sequence as the end of the stream
  function void cut_sequence(const ref byte unsigned good[], input string where);
    byte unsigned stream[];
    int stop;
    int rule;
    int field;
    int last_ext;
    int match_end;
    last_ext = at_literal_ext.size() > 0 ? at_literal_ext[$] : at_token;
    match_end = at_end;
    for (int cut = at_token > 0 ? at_token : 1; cut <= match_end; cut++) begin
      if (cut > at_literals + 2 && cut < at_offset - 2 && literal_count > 50
          && (cut - at_literals) % 31 != 0) begin
        continue;
      end
      if (cut == at_token || cut == at_offset || cut == match_end) begin
        rule = 6;
        field = F_CUT_BETWEEN;
      end else if (cut <= last_ext) begin
        rule = 5;
        field = F_CUT_LENGTH;
      end else if (cut < at_offset) begin
        rule = 4;
        field = F_CUT_LITERALS;
      end else if (cut < at_offset + 2) begin
        rule = 5;
        field = F_CUT_OFFSET;
      end else begin
        rule = 5;
        field = F_CUT_MATCH;
      end
      stream = new[cut];
      foreach (stream[i]) begin
        stream[i] = out[i];
      end
      add_changed(stream, good, rule, field, $sformatf("%s, cut at %0d of %0d..%0d", where, cut,
                                                       at_token, match_end));
    end
  endfunction

  // One byte changed to each value of a list. Every outcome not yet seen at
  // this place becomes a job, and so does every value in force.
  function void change_byte(const ref byte unsigned good[], input int place, int field,
                            string where, const ref int values[$], input int forced = 0,
                            int length = -1);
    byte unsigned stream[];
    bit seen[OUTCOMES];
    int result;
    stream = new[length < 0 ? out.size() : length];
    foreach (stream[i]) begin
      stream[i] = out[i];
    end
    foreach (values[i]) begin
      if (values[i] < 0 || values[i] > 255 || 8'(values[i]) == out[place]) begin
        continue;
      end
      stream[place] = 8'(values[i]);
      result = outcome(stream, good);
      if (result > 0 && (!seen[result] || i < forced)) begin
        seen[result] = 1;
        add_changed(stream, good, result, field,
                    $sformatf("%s, %s at %0d from %02h to %02h", where, field_names[field],
                              place, out[place], values[i]));
      end
    end
  endfunction

  function void token_values(int place, ref int values[$]);
    int nibble;
    values.delete();
    nibble = int'(out[place]) & 15;
    values.push_back(int'(out[place]) | 15);
    values.push_back(int'(out[place]) & 8'hF0);
    values.push_back(nibble | 8'hE0);
    for (int value = 0; value < 256; value++) begin
      values.push_back(value);
    end
  endfunction

  // 0xFF or from 0xFF first, then near values and a spread
  function void length_values(int place, ref int values[$]);
    int value;
    values.delete();
    value = int'(out[place]);
    values.push_back(value == 255 ? 0 : 255);
    values.push_back(value == 255 ? 254 : value + 1);
    for (int planted = 4; planted <= 7; planted++) begin
      values.push_back(planted);
    end
    for (int step = 1; step < 8; step++) begin
      values.push_back(value + step);
      values.push_back(value - step);
    end
    for (int spread = 0; spread < 256; spread += 9) begin
      values.push_back(spread);
    end
  endfunction

  // zero, one before the page or dictionary, the first byte of the history,
  // then a spread
  function int offset_values(int place, bit high, ref int values[$]);
    int beyond;
    int other;
    int forced;
    values.delete();
    beyond = op_at_match + dict.size() + 1;
    other = high ? int'(out[place-1]) : int'(out[place+1]) << 8;
    if (other == 0) begin
      values.push_back(0);
    end
    for (int delta = 1; delta >= 0; delta--) begin
      if (high && (beyond - delta) % 256 == other) begin
        values.push_back((beyond - delta) / 256);
      end
      if (!high && (beyond - delta) / 256 == other >> 8) begin
        values.push_back((beyond - delta) % 256);
      end
    end
    forced = values.size();
    for (int spread = 0; spread < 256; spread += 17) begin
      values.push_back(spread);
    end
    return forced;
  endfunction

  // A target sequence in a page of its own, with every fault at each of its
  // fields. The offset is drawn so that a one-byte change can reach zero or
  // one before the history: low byte alone, high byte alone or a multiple of
  // 256.
  function void fault_page(int size, int literal_length, int match_length, int where,
                           int offset_kind, int queue = -1);
    byte unsigned good[];
    byte unsigned stream[];
    int values[$];
    int last;
    int mark;
    int history;
    int offset;
    string label;
    int target_token;
    int target_ext[$];
    int target_offset;
    int target_match_ext[$];
    int target_op;
    int last_token;
    int last_ext[$];
    int forced;

    begin_page(size, $urandom_range(31, 0), queue);
    last = literal_length > 50 ? 15 + $urandom_range(35, 0) : last_lengths[$urandom_range(11, 0)];
    if (where == 1) begin
      mark = size > PAGE_4K ? $urandom_range(size / 2, size / 4)
                            : $urandom_range(1500, 512);
      fill_short(mark);
    end else if (where == 2) begin
      fill_short(size - last - literal_length - 64 - 80);
      match_length = size - last - decoded.size() - literal_length;
    end

    // plant zero and far offsets where a shorter literal run would read them
    history = decoded.size() + literal_length + dict.size();
    case (offset_kind)
      0: offset = $urandom_range(history < 255 ? history : 255, 1);
      1: offset = history + 1 - $urandom_range((history + 1) % 256 > 0 ? (history + 1) % 256 : 1, 1);
      2: offset = history + 1 - 256 * $urandom_range((history + 1) / 256, 1);
      default: offset = 256 * $urandom_range(history / 256, 1);
    endcase
    if (offset < 1 || offset > history) begin
      offset = history;
    end
    plant_target();
    put_ext(literal_length, match_length, offset);
    target_token = at_token;
    target_ext = at_literal_ext;
    target_offset = at_offset;
    target_match_ext = at_match_ext;
    target_op = op_at_match;
    label = $sformatf("%0d KB %s run %0d match %0d offset %0d at %0d%s", size / 1024,
                      where == 0 ? "first" : where == 1 ? "mid" : "end", literal_length,
                      match_length, offset, op_at_match,
                      queue < 0 ? "" : $sformatf(" dict %0d", dict.size()));

    // the page cut at each byte of the target
    to_array(decoded, good);
    cut_sequence(good, label);

    if (where != 2) begin
      plant_follower();
      fill_sweep(last);
      fill_short(size - last - 16);
    end
    end_page(last, 1 + literal_length % 2);
    last_token = at_token;
    last_ext = at_literal_ext;
    if (!add_good(label)) begin
      return;
    end
    to_array(decoded, good);

    token_values(target_token, values);
    change_byte(good, target_token, F_TOKEN, label, values, 3);
    foreach (target_ext[i]) begin
      length_values(target_ext[i], values);
      change_byte(good, target_ext[i], F_LITERAL_EXT, label, values, 2);
    end
    op_at_match = target_op;
    forced = offset_values(target_offset, 0, values);
    change_byte(good, target_offset, F_OFFSET_LOW, label, values, forced);
    forced = offset_values(target_offset + 1, 1, values);
    change_byte(good, target_offset + 1, F_OFFSET_HIGH, label, values, forced);
    foreach (target_match_ext[i]) begin
      length_values(target_match_ext[i], values);
      change_byte(good, target_match_ext[i], F_MATCH_EXT, label, values, 2);
    end
    if (where == 2) begin
      token_values(last_token, values);
      change_byte(good, last_token, F_LAST_TOKEN, label, values, 3);
      foreach (last_ext[i]) begin
        length_values(last_ext[i], values);
        change_byte(good, last_ext[i], F_LAST_EXT, label, values, 2);
      end
    end
  endfunction

  // Streams that end just behind the target (end of block), where a changed
  // field makes the parser run into the input's end: right after the
  // target, and after a follower of 3 literals whose first is a token of 5.
  function void tail_faults(int literal_length, int match_length);
    byte unsigned none[];
    int values[$];
    int length;
    int target_token;
    int target_ext[$];
    int target_offset;
    int target_match_ext[$];
    string label;
    for (int tail = 0; tail < 2; tail++) begin
      begin_page(PAGE_4K, $urandom_range(31, 0));
      fill_short($urandom_range(400, 200));
      plant_target();
      put_ext(literal_length, match_length, pick_offset(tail + 1, literal_length));
      target_token = at_token;
      target_ext = at_literal_ext;
      target_offset = at_offset;
      target_match_ext = at_match_ext;
      if (tail == 1) begin
        planted[0] = 8'h50;
        put_ext(3, 8, 1);
        length = at_offset;
      end else begin
        length = at_end;
      end
      label = $sformatf("4 KB stream ending %s run %0d match %0d at %0d",
                        tail == 0 ? "on" : "3 literals behind", literal_length, match_length,
                        op_at_match);
      token_values(target_token, values);
      change_byte(none, target_token, F_TOKEN, label, values, 3, length);
      foreach (target_ext[i]) begin
        length_values(target_ext[i], values);
        change_byte(none, target_ext[i], F_LITERAL_EXT, label, values, 2, length);
      end
      foreach (target_match_ext[i]) begin
        length_values(target_match_ext[i], values);
        change_byte(none, target_match_ext[i], F_MATCH_EXT, label, values, 2, length);
      end
    end
  endfunction

  // The last sequence carries a literal extension and ends on the page's
  // last byte, one short (cause 6) or one over (cause 3).
  function void page_end(int size, int last);
    byte unsigned stream[];
    byte unsigned none[];
    for (int delta = -1; delta <= 1; delta++) begin
      begin_page(size, $urandom_range(31, 0));
      fill_sweep(last, size > PAGE_4K ? -1 : $urandom_range(12, 2));
      fill_short(size - last - 16);
      end_page(last);
      if (delta == 0) begin
        void'(add_good($sformatf("%0d KB last run %0d on the page end", size / 1024, last),
                       F_PAGE_END));
        continue;
      end
      if (delta < 0) begin
        put_back_last(last - 1);
      end else begin
        put_back_last(last + 1);
      end
      to_array(out, stream);
      add_changed(stream, none, delta < 0 ? 6 : 3, F_PAGE_END,
                  $sformatf("%0d KB last run %0d, %s", size / 1024, last + delta,
                            delta < 0 ? "one short of the page end" : "one over the page end"));
    end
  endfunction

  // rewrites the last sequence with another literal count
  function void put_back_last(int count);
    while (out.size() > at_token) begin
      void'(out.pop_back());
    end
    repeat (literal_count) begin
      void'(decoded.pop_back());
    end
    put_ext(count, 0, 0, 1);
  endfunction

  // A closing match one byte past N - 5 behind an extension-bearing run.
  function void closing_over(int size, int literal_length);
    byte unsigned stream[];
    byte unsigned none[];
    begin_page(size, $urandom_range(31, 0));
    fill_short(size - literal_length - 100);
    put_ext(literal_length, size - 4 - decoded.size() - literal_length,
            pick_offset(2, literal_length));
    put_ext(4, 0, 0, 1);
    to_array(out, stream);
    add_changed(stream, none, 3, F_PAGE_END,
                $sformatf("%0d KB run %0d, closing match ends at N - 4", size / 1024,
                          literal_length));
  endfunction

  // first match of the page reaches exactly the dictionary's first byte,
  // and one beyond
  function void dict_reach(int queue, int literal_length, int match_length, int lead);
    byte unsigned stream[];
    byte unsigned none[];
    for (int beyond = 0; beyond < 2; beyond++) begin
      begin_page(PAGE_4K, $urandom_range(31, 0), queue);
      if (lead > 0) begin
        fill_short(lead);
      end
      put_ext(literal_length, match_length, decoded.size() + literal_length + dict.size() + beyond);
      fill_sweep(8);
      fill_short(PAGE_4K - 8 - 16);
      end_page(8);
      if (beyond == 0) begin
        void'(add_good($sformatf("run %0d match %0d from the first byte of the %0d-byte dictionary",
                                 literal_length, match_length, dict.size()), F_DICT_REACH));
      end else begin
        to_array(out, stream);
        add_changed(stream, none, 2, F_DICT_REACH,
                    $sformatf("run %0d match %0d one beyond the %0d-byte dictionary",
                              literal_length, match_length, dict.size()));
      end
    end
  endfunction

  function void build_all();
    int runs[10] = '{15, 16, 20, 31, 33, 50, 269, 270, 525, 526};
    int match_choices[6] = '{19, 4, 23, 60, 18, 34};
    int setting;

    // good pages: 4 KB lane sweep, then 16 KB and 64 KB pages
    sweep_index = 0;
    sweep_pages(140, PAGE_4K);
    sweep_pages(4, PAGE_16K);
    sweep_pages(2, PAGE_64K);

    // faults at each field, in every place of the page
    setting = 0;
    foreach (runs[i]) begin
      for (int where = 0; where < 3; where++) begin
        if (where == 0 && runs[i] > 50) begin
          continue;
        end
        fault_page(PAGE_4K, runs[i], match_choices[setting%6], where, setting % 4);
        setting++;
      end
    end
    fault_page(PAGE_16K, 270, 60, 1, 1);
    fault_page(PAGE_16K, 33, 23, 2, 2);
    fault_page(PAGE_64K, 525, 40, 1, 2);
    fault_page(PAGE_64K, 20, 19, 2, 3);
    for (int queue = 2; queue < 4; queue++) begin
      fault_page(PAGE_4K, 20, 24, 0, 1, queue);
      fault_page(PAGE_4K, 270, 19, 1, 2, queue);
    end

    foreach (runs[i]) begin
      tail_faults(runs[i], i % 2 == 0 ? 23 : 12);
    end

    // last runs on the page end, one short and one over
    foreach (last_lengths[i]) begin
      page_end(PAGE_4K, last_lengths[i]);
    end
    page_end(PAGE_16K, 20);
    page_end(PAGE_16K, 271);
    page_end(PAGE_64K, 33);
    page_end(PAGE_64K, 526);
    closing_over(PAGE_4K, 20);
    closing_over(PAGE_4K, 270);
    closing_over(PAGE_64K, 33);

    // dictionary reach from an extension-bearing first sequence
    for (int queue = 2; queue < 4; queue++) begin
      dict_reach(queue, 15, 19, 0);
      dict_reach(queue, 33, 60, 0);
      dict_reach(queue, 270, 23, 0);
      dict_reach(queue, 20, 4, 300);
    end
  endfunction

  // the model must read the rules as the test does, and the record must have
  // matched it for an outcome to count
  function void tally();
    int want;
    int got;
    foreach (all_jobs[i]) begin
      if (!all_jobs[i].done) begin
        tb_report::error($sformatf("%s: no record", all_jobs[i].describe()));
        continue;
      end
      want = outcome_of(all_jobs[i].expected);
      got = outcome_of(all_jobs[i].record);
      if (want < 0) begin
        tb_report::error($sformatf("%s: the model predicts status %0d detail %0d",
                                   all_jobs[i].describe(), all_jobs[i].expected.status,
                                   all_jobs[i].expected.detail));
        continue;
      end
      if (rules[i] >= 0 && want != rules[i]) begin
        tb_report::error($sformatf("%s: the model predicts outcome %0d, the rules give %0d",
                                   all_jobs[i].describe(), want, rules[i]));
      end
      if (got == want) begin
        reached[fields[i]][want]++;
        cause_total[want]++;
      end
    end
  endfunction

  static function int outcome_of(cpl_t record);
    case (record.status)
      ST_SUCCESS: return 0;
      ST_DECODE_ERR: return record.detail >= 1 && record.detail <= 6 ? int'(record.detail) : -1;
      ST_CRC_ERR: return O_CRC;
      default: return -1;
    endcase
  endfunction

  function void check_lanes();
    for (int k = 0; k < KINDS; k++) begin
      for (int lane = 0; lane < 32; lane++) begin
        if (!lanes_later[k][lane]) begin
          tb_report::error($sformatf("no good stream has its %s on lane %0d of a later beat",
                                     kind_names[k], lane));
        end
        if (lane >= kind_first[k] && !lanes_first[k][lane]) begin
          tb_report::error($sformatf("no good stream has its %s on lane %0d of its first beat",
                                     kind_names[k], lane));
        end
      end
    end
  endfunction

  function string field_line(int f);
    string text;
    text = "";
    for (int o = 0; o < OUTCOMES; o++) begin
      if (reached[f][o] > 0) begin
        text = {text, $sformatf(" %0d:%0d", o, reached[f][o])};
      end
    end
    return text;
  endfunction

  virtual task run();
    longint unsigned start;
    int changed;
    bring_up();
    make_dict(DICT_UNIT, short_dict);
    make_dict(DICT_MAX, long_dict);
    for (int q = 0; q < 2; q++) begin
      env.host[0].setup_queue(q, 4, 4);
    end
    setup_dict_queue(0, 2, short_dict, 4);
    setup_dict_queue(0, 3, long_dict, 4);
    start = env.host[0].cycle();

    // Every page is built again for a second pass. The first pass has a slow
    // memory with backpressure, which starves the parser between beats, and
    // the second one a memory that keeps it fed.
    for (int pass = 0; pass < 2; pass++) begin
      plain.delete();
      dict_jobs[0].delete();
      dict_jobs[1].delete();
      build_all();
      if (pass == 0) begin
        env.set_latency(20, 120);
        env.set_backpressure(75, 75);
      end else begin
        env.set_latency(1, 4);
        env.set_backpressure(100, 100);
      end
      run_jobs(0, plain, 2, 20_000_000);
      run_on(0, 2, dict_jobs[0], 2_000_000);
      run_on(0, 3, dict_jobs[1], 2_000_000);
    end

    tally();
    check_lanes();
    for (int f = 0; f < FIELDS; f++) begin
      for (int o = 0; o < OUTCOMES; o++) begin
        if (planned[f][o] && reached[f][o] == 0) begin
          tb_report::error($sformatf("outcome %0d planned at %s was not reached", o,
                                     field_names[f]));
        end
      end
    end
    for (int f = 0; f < FIELDS; f++) begin
      figure($sformatf("%s:%s", field_names[f], field_line(f)));
    end
    changed = all_jobs.size() - reached[F_GOOD][0];
    figure($sformatf("%0d jobs in two passes (%0d plain, %0d and %0d with dictionaries in the last), %0d cycles; outcomes good %0d, zero offset %0d, before start %0d, output overrun %0d, input overrun %0d, truncated %0d, end of block %0d, CRC_ERR %0d",
                     all_jobs.size(), plain.size(), dict_jobs[0].size(), dict_jobs[1].size(),
                     env.host[0].cycle() - start, cause_total[0], cause_total[1], cause_total[2],
                     cause_total[3], cause_total[4], cause_total[5], cause_total[6],
                     cause_total[O_CRC]));
  endtask
endclass
