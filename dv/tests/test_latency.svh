class record_clock extends tb_b_listener;
  longint unsigned last_record_b;

  virtual function void write_done(int instance_id, int id, longint unsigned addr, int resp,
                                   longint unsigned cycle);
    if (instance_id == 0 && id == 0) begin
      last_record_b = cycle;
    end
  endfunction
endclass

// xorshift32 with its own state, so that the built pages are the same in
// every simulator
class page_random;
  int unsigned state;

  function new(int unsigned seed);
    state = seed;
    state ^= state >> 16;
    state *= 32'h85eb_ca6b;
    state ^= state >> 13;
    state *= 32'hc2b2_ae35;
    state ^= state >> 16;
    if (state == 0) begin
      state = 1;
    end
  endfunction

  function int unsigned next();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    return low + next() % (high - low + 1);
  endfunction
endclass

class test_latency extends tb_test;
  // the queue bound to a PASID, translation without walks
  bit pasid_queues;

  // half size, as the built pages must compress
  localparam int HALF_LOW = 2028;
  localparam int HALF_HIGH = 2068;
  localparam int A_PAGES = 2;
  localparam int A_NEW = 17;
  localparam int A_COPY = 31;
  localparam int A_DISTANCE = 300;
  localparam int DRAWS_PER_PAGE = 40;
  localparam int D_RECORD = 20;
  localparam int E_WORDS = 16;
  localparam int TAGGED_KINDS = 6;
  localparam int TAG_POOL = 8;
  localparam int TAG_TRIES = 64;
  // stream bytes of the zero run and the last literals
  localparam int TAGGED_TAIL = 18;
  localparam int TAGGED_TARGET = 2048;

  record_clock clock;

  function new(tb_env env, string name = "latency");
    super.new(env, name);
  endfunction

  // The two rows draw different pages, because their corpus pages are the same.
  function int unsigned page_seed(int group, int number);
    return 32'(seed) * 32'h9e37_79b9 + 32'(pasid_queues) * 32'h0100_0000
           + 32'(group) * 32'h0001_0000 + 32'(number);
  endfunction

  // 17 new bytes, then 31 bytes that repeat the page 300 bytes back
  function void build_page_a(int number, ref byte unsigned page[]);
    page_random random;
    int position;
    random = new(page_seed(0, number));
    page = new[PAGE_4K];
    position = 0;
    while (position < PAGE_4K) begin
      for (int i = 0; i < A_NEW && position < PAGE_4K; i++) begin
        page[position] = 8'(random.next());
        position++;
      end
      for (int i = 0; i < A_COPY && position < PAGE_4K; i++) begin
        page[position] = position >= A_DISTANCE ? page[position - A_DISTANCE] : 8'(random.next());
        position++;
      end
    end
  endfunction

  // Runs of new bytes or of a copy from a random earlier position, byte by
  // byte, so a copy may overlap itself. The copy shares bring the mean stream
  // size near 2 KB for each run length range.
  function void build_page_b(int shape, int draw, ref byte unsigned page[]);
    page_random random;
    int position;
    int length;
    int source;
    int low;
    int high;
    int copy_percent;
    random = new(page_seed(1 + shape, draw));
    low = shape == 0 ? 8 : 6;
    high = shape == 0 ? 40 : 24;
    copy_percent = shape == 0 ? 68 : 83;
    page = new[PAGE_4K];
    position = 0;
    while (position < PAGE_4K) begin
      length = int'(random.range(low, high));
      if (position > 0 && random.range(0, 99) < copy_percent) begin
        source = int'(random.range(0, position - 1));
        for (int i = 0; i < length && position < PAGE_4K; i++) begin
          page[position] = page[source + i];
          position++;
        end
      end else begin
        for (int i = 0; i < length && position < PAGE_4K; i++) begin
          page[position] = 8'(random.next());
          position++;
        end
      end
    end
  endfunction

  // records of one random tag and random bytes from the page start, zeros
  // after the last record
  function void build_records(page_random random, int tag_length, int random_length, int records,
                              ref byte unsigned page[]);
    byte unsigned tag[];
    int position;
    tag = new[tag_length];
    foreach (tag[i]) begin
      tag[i] = 8'(random.next());
    end
    page = new[PAGE_4K];
    position = 0;
    for (int record = 0; record < records; record++) begin
      for (int i = 0; i < tag_length && position < PAGE_4K; i++) begin
        page[position] = tag[i];
        position++;
      end
      for (int i = 0; i < random_length && position < PAGE_4K; i++) begin
        page[position] = 8'(random.next());
        position++;
      end
    end
  endfunction

  // random words, then copies of words drawn from them up to length bytes,
  // zeros after
  function void build_words(page_random random, int word_length, int words, int length,
                            ref byte unsigned page[]);
    int position;
    int word;
    page = new[PAGE_4K];
    for (position = 0; position < word_length * words; position++) begin
      page[position] = 8'(random.next());
    end
    while (position < length && position < PAGE_4K) begin
      word = int'(random.range(0, words - 1));
      for (int i = 0; i < word_length && position < length && position < PAGE_4K; i++) begin
        page[position] = page[word_length * word + i];
        position++;
      end
    end
  endfunction

  // D pages of 20-byte records with a 4-byte tag (kind 0) or a 5-byte tag
  // (kind 1), E pages of 4-byte words (kind 2)
  function string build_page_de(int kind, int draw, ref byte unsigned page[]);
    page_random random;
    int records;
    int length;
    random = new(page_seed(3 + kind, draw));
    if (kind < 2) begin
      records = kind == 0 ? 101 : int'(random.range(106, 107));
      build_records(random, 4 + kind, D_RECORD - 4 - kind, records, page);
      return $sformatf("page D tag %0d, draw %0d, %0d records", 4 + kind, draw, records);
    end
    length = 4 * int'(random.range(700, 715));
    build_words(random, 4, E_WORDS, length, page);
    return $sformatf("page E, draw %0d, %0d bytes of words", draw, length);
  endfunction

  // pages F to H2 of records of random bytes and a tag from a pool
  function string tagged_name(int kind);
    case (kind)
      0: return "F";
      1: return "G 0/1";
      2: return "G 0/2";
      3: return "G 0/3";
      4: return "H";
      default: return "H2";
    endcase
  endfunction

  function string tagged_text(int kind);
    case (kind)
      0: return "1 random byte and a tag of 8";
      1: return "0 or 1 random byte in turn and a tag of 8";
      2: return "0 or 2 random bytes in turn and a tag of 8";
      3: return "0 or 3 random bytes in turn and a tag of 8";
      4: return "words of 48, none of the last 40 used";
      default: return "words of 128, none of the last 100 used";
    endcase
  endfunction

  function int tagged_randoms(int kind, int record);
    case (kind)
      0: return 1;
      1, 2, 3: return record % 2 == 0 ? 0 : kind;
      default: return 0;
    endcase
  endfunction

  function int tagged_pool(int kind);
    case (kind)
      4: return 48;
      5: return 128;
      default: return TAG_POOL;
    endcase
  endfunction

  function int tagged_window(int kind);
    case (kind)
      4: return 40;
      5: return 100;
      default: return 0;
    endcase
  endfunction

  static function int unsigned page_word(const ref byte unsigned page[], input int position);
    return {page[position+3], page[position+2], page[position+1], page[position]};
  endfunction

  static function int unsigned page_hash(int unsigned word);
    return (word & 'hfff) ^ ((word >> 12) & 'hfff) ^ ((word >> 20) & 'hff0);
  endfunction

  // stream bytes of a sequence of these literals and a 4-byte match
  static function int sequence_size(int literals);
    return 3 + literals + (literals >= 15 ? (literals - 15) / 255 + 1 : 0);
  endfunction

  // Whether byte mode turns the record whose tag is at start into its
  // literals and one 4-byte match, with the words before it known. The
  // check is stricter than the hash table needs: no word but a tag may hash
  // to a tag's entry, claimed or not.
  static function bit tagged_fits(const ref byte unsigned page[], input int first, int start,
                                  int previous, int after, int checked, int anchor,
                                  const ref bit seen[int unsigned],
                                  const ref int tag_of_hash[int unsigned]);
    int unsigned word;
    int unsigned bank;

    // the last match ends with its tag
    if (after >= 0 && page[first] == page[after]) begin
      return 0;
    end

    // words from the last tag on
    for (int q = checked; q < start; q++) begin
      word = page_word(page, q);
      if (tag_of_hash.exists(page_hash(word))) begin
        return 0;
      end
      if (q >= anchor && seen.exists(word)) begin
        return 0;
      end
    end

    // the tag claims its bank in its group
    word = page_word(page, start);
    bank = page_hash(word) & 3;
    for (int q = start & ~3; q < start; q++) begin
      if ((page_hash(page_word(page, q)) & 3) == bank) begin
        return 0;
      end
    end

    // a new tag, or a match that cannot grow backwards
    if (previous < 0) begin
      return !seen.exists(word);
    end
    return start == anchor || previous == 0 || page[start-1] != page[previous-1];
  endfunction

  // A tag of the pool for the next record. The word pages use their words
  // once in order, then only those not used among the last window words.
  static function int choose_tag(page_random random, int pool, int window, int records,
                                 const ref int recent[]);
    int allowed[$];
    if (window == 0) begin
      return int'(random.range(0, pool - 1));
    end
    if (records < pool) begin
      return records;
    end
    for (int i = 0; i < pool; i++) begin
      if (recent[i] == 0) begin
        allowed.push_back(i);
      end
    end
    return allowed[random.range(0, allowed.size() - 1)];
  endfunction

  // Records built one by one until the stream they should give reaches the
  // target, zeros after. A record that byte mode would not turn into its
  // literals and one 4-byte match is drawn again, and the page fails when
  // none fits. literals and offsets receive the sequence of each repeated
  // tag.
  function bit build_tagged(int kind, int group, int draw, ref byte unsigned page[],
                            ref int literals[$], ref int offsets[$], output int records);
    page_random random;
    int unsigned tags[];
    int last_use[];
    int recent[];
    int order[$];
    int tag_of_hash[int unsigned];
    bit seen[int unsigned];
    int pool;
    int window;
    int randoms;
    int tag;
    int start;
    int position;
    int checked;
    int anchor;
    int after;
    int predicted;
    int unsigned word;
    bit placed;

    random = new(page_seed(group + kind, draw));
    pool = tagged_pool(kind);
    window = tagged_window(kind);
    tags = new[pool];
    last_use = new[pool];
    recent = new[pool];
    foreach (last_use[i]) begin
      last_use[i] = -1;
    end
    page = new[PAGE_4K];
    literals.delete();
    offsets.delete();
    records = 0;
    position = 0;
    checked = 0;
    anchor = 0;
    after = -1;
    predicted = TAGGED_TAIL;

    while (predicted < TAGGED_TARGET) begin
      randoms = tagged_randoms(kind, records);
      if (position + randoms + 4 > int'(PAGE_4K) - 64) begin
        return 0;
      end

      // draw the record until it fits, a new tag word included
      placed = 0;
      for (int attempt = 0; attempt < TAG_TRIES && !placed; attempt++) begin
        tag = choose_tag(random, pool, window, records, recent);
        word = tags[tag];
        if (last_use[tag] < 0) begin
          do begin
            word = random.next();
          end while (page_hash(word) == page_hash(0) || tag_of_hash.exists(page_hash(word)));
        end
        for (int i = 0; i < randoms; i++) begin
          page[position+i] = 8'(random.next());
        end
        start = position + randoms;
        for (int i = 0; i < 4; i++) begin
          page[start+i] = 8'(word >> (8 * i));
        end
        placed = tagged_fits(page, position, start, last_use[tag], after, checked, anchor, seen,
                             tag_of_hash);
      end
      if (!placed) begin
        return 0;
      end

      // keep the record
      for (int q = checked; q <= start; q++) begin
        seen[page_word(page, q)] = 1;
      end
      checked = start + 1;
      if (last_use[tag] < 0) begin
        tags[tag] = word;
        tag_of_hash[page_hash(word)] = tag;
        after = -1;
      end else begin
        literals.push_back(start - anchor);
        offsets.push_back(start - last_use[tag]);
        predicted += sequence_size(start - anchor);
        after = last_use[tag] + 4;
        anchor = start + 4;
      end
      last_use[tag] = start;
      if (window > 0) begin
        order.push_back(tag);
        recent[tag]++;
        if (order.size() > window) begin
          recent[order.pop_front()]--;
        end
      end
      position = start + 4;
      records++;
    end

    // the zeros end the last match and hash to no tag
    if (after >= 0 && page[after] == 0) begin
      return 0;
    end
    for (int q = checked; q < position; q++) begin
      word = page_word(page, q);
      if (tag_of_hash.exists(page_hash(word)) || (q >= anchor && seen.exists(word))) begin
        return 0;
      end
    end
    return 1;
  endfunction

  static function int extension(const ref byte unsigned stream[], ref int position);
    int sum;
    byte unsigned value;
    sum = 0;
    do begin
      value = stream[position];
      position++;
      sum += int'(value);
    end while (value == 255 && position < stream.size());
    return sum;
  endfunction

  // literals, match length and offset of each sequence, length and offset 0
  // for the last
  static function void stream_sequences(const ref byte unsigned stream[], ref int literals[$],
                                        ref int lengths[$], ref int offsets[$]);
    int position;
    int token;
    int count;
    int length;
    literals.delete();
    lengths.delete();
    offsets.delete();
    position = 0;
    while (position < stream.size()) begin
      token = int'(stream[position]);
      position++;
      count = token >> 4;
      if (count == 15) begin
        count += extension(stream, position);
      end
      literals.push_back(count);
      position += count;
      if (position + 2 > stream.size()) begin
        lengths.push_back(0);
        offsets.push_back(0);
        break;
      end
      offsets.push_back(int'(stream[position]) | int'(stream[position+1]) << 8);
      position += 2;
      length = (token & 15) + 4;
      if ((token & 15) == 15) begin
        length += extension(stream, position);
      end
      lengths.push_back(length);
    end
  endfunction

  // sequences counted by literals and match length, as the stream has them
  static function string stream_shape(const ref byte unsigned stream[]);
    int literals[$];
    int lengths[$];
    int offsets[$];
    int counts[int];
    int key;
    int distant;
    string text;
    stream_sequences(stream, literals, lengths, offsets);
    distant = 0;
    text = "";
    for (int i = 0; i + 1 < literals.size(); i++) begin
      key = literals[i] * 65536 + lengths[i];
      if (!counts.exists(key)) begin
        counts[key] = 0;
      end
      counts[key]++;
      if (offsets[i] > 128) begin
        distant++;
      end
    end
    foreach (counts[k]) begin
      text = {text, $sformatf(" %0d+%0d x%0d", k / 65536, k % 65536, counts[k])};
    end
    return $sformatf("sequences%s, last %0d literals, %0d offsets above 128", text,
                     literals.size() > 0 ? literals[literals.size()-1] : -1, distant);
  endfunction

  // Empty when the model's stream is the built sequences, then one match of
  // the zeros at an offset of 1 to 4, then the last literals. Otherwise the
  // first difference.
  static function string tagged_mismatch(const ref byte unsigned stream[],
                                         const ref int literals[$], const ref int offsets[$]);
    int seen_literals[$];
    int seen_lengths[$];
    int seen_offsets[$];
    int zeros;
    stream_sequences(stream, seen_literals, seen_lengths, seen_offsets);
    if (seen_literals.size() != literals.size() + 2) begin
      return $sformatf("%0d sequences, built for %0d", seen_literals.size(), literals.size() + 2);
    end
    foreach (literals[i]) begin
      if (seen_literals[i] != literals[i] || seen_lengths[i] != 4 ||
          seen_offsets[i] != offsets[i]) begin
        return $sformatf("sequence %0d is %0d+%0d at offset %0d, built as %0d+4 at offset %0d", i,
                         seen_literals[i], seen_lengths[i], seen_offsets[i], literals[i],
                         offsets[i]);
      end
    end
    zeros = literals.size();
    if (seen_offsets[zeros] < 1 || seen_offsets[zeros] > 4 || seen_lengths[zeros+1] != 0) begin
      return $sformatf("the zeros end as %0d+%0d at offset %0d, then %0d+%0d",
                       seen_literals[zeros], seen_lengths[zeros], seen_offsets[zeros],
                       seen_literals[zeros+1], seen_lengths[zeros+1]);
    end
    return "";
  endfunction

  // pages of each tagged kind, each kept when its stream is half size and
  // has the shape it was built for
  task time_tagged(int group, int pages, ref int worst, ref int measured);
    byte unsigned page[];
    byte unsigned stream[];
    int literals[$];
    int offsets[$];
    int records;
    int found;
    int draw;
    int latency;
    int kind_worst;
    int unfit;
    int outside;
    string problem;

    for (int kind = 0; kind < TAGGED_KINDS; kind++) begin
      found = 0;
      unfit = 0;
      outside = 0;
      kind_worst = 0;
      for (draw = 0; draw < DRAWS_PER_PAGE * pages && found < pages; draw++) begin
        if (!build_tagged(kind, group, draw, page, literals, offsets, records)) begin
          unfit++;
          continue;
        end
        void'(tb_ref::compress(page, 0, PAGE_4K, stream));
        if (stream.size() < HALF_LOW || stream.size() > HALF_HIGH) begin
          outside++;
          continue;
        end
        problem = tagged_mismatch(stream, literals, offsets);
        if (problem != "") begin
          figure($sformatf("page %s, draw %0d set aside: %s", tagged_name(kind), draw, problem));
          continue;
        end

        time_job(stream, page, latency);
        found++;
        measured++;
        if (latency > kind_worst) begin
          kind_worst = latency;
        end
        figure($sformatf("page %s, %s, draw %0d, %0d records, %0d bytes compressed: %0d cycles",
                         tagged_name(kind), tagged_text(kind), draw, records, stream.size(),
                         latency));
        figure($sformatf("page %s, draw %0d: %s, offsets %0d to %0d", tagged_name(kind), draw,
                         stream_shape(stream), offsets.min()[0], offsets.max()[0]));
      end
      if (found < pages) begin
        tb_report::error($sformatf("only %0d of %0d %s pages found in %0d draws", found, pages,
                                   tagged_name(kind), draw));
      end
      figure($sformatf("worst of %0d %s pages: %0d cycles, %0d draws unfit, %0d off size",
                       found, tagged_name(kind), kind_worst, unfit, outside));
      if (kind_worst > worst) begin
        worst = kind_worst;
      end
    end
  endtask

  // doorbell to the record's write response
  task time_job(const ref byte unsigned stream[], const ref byte unsigned page[],
                output int latency);
    tb_job job;
    longint unsigned start;
    job = new_decompress(0, stream, page, 0, 1, -1, 0, 0, 0, pasid_queues ? 'h155 : -1);
    env.host[0].post(0, job);
    repeat (20) @(negedge env.ctl[0].clk);
    start = env.host[0].cycle();
    env.host[0].ring(0);
    env.host[0].wait_done(100_000);
    latency = int'(clock.last_record_b - start);
    if (!job.done || job.record.status != ST_SUCCESS) begin
      tb_report::error($sformatf("%s did not end SUCCESS", job.describe()));
    end
  endtask

  task prepare();
    clock = new();
    env.port[0].listeners.push_back(clock);
    bring_up();
    env.set_latency(80, 80);
    if (pasid_queues) begin
      env.host[0].setup_queue_pasid(0, 'h155, 1);
    end
    env.host[0].setup_queue(0, 3, 3);
    env.host[0].poll_interval = 1;
  endtask

  virtual task run();
    byte unsigned page[];
    byte unsigned stream[];
    bit used[CORPUS_KINDS];
    int kind;
    int measured;
    int worst;
    int latency;
    int b_pages;
    int b_found;
    int b_measured;
    int draw;
    int worst_a;
    int worst_b;
    int worst_all;
    int shape_pages;
    int de_pages;
    int found;
    int worst_d;
    int worst_e;
    int d_measured;
    int e_measured;
    int tagged_pages;
    int worst_tagged;
    int tagged_measured;
    string label;

    if (!$value$plusargs("PAGES=%d", b_pages)) begin
      b_pages = 8;
    end
    if (!$value$plusargs("DE_PAGES=%d", de_pages)) begin
      de_pages = 2;
    end
    if (!$value$plusargs("FGH_PAGES=%d", tagged_pages)) begin
      tagged_pages = 2;
    end

    prepare();

    // pages whose byte-mode stream is within 10% of 2 KB, one per kind
    for (int index = 0; index < 3000 && measured < 6; index++) begin
      kind = corpus_page(index, PAGE_4K, page);
      if (kind < 0 || kind >= CORPUS_KINDS || used[kind]) begin
        continue;
      end
      void'(tb_ref::compress(page, 0, PAGE_4K, stream));
      if (stream.size() < 1843 || stream.size() > 2253) begin
        continue;
      end
      used[kind] = 1;
      time_job(stream, page, latency);
      measured++;
      if (latency > worst) begin
        worst = latency;
      end
      figure($sformatf("page %0d kind %0d, %0d bytes compressed: %0d cycles", index, kind,
                       stream.size(), latency));
    end
    figure($sformatf("worst of %0d pages: %0d cycles (target at most 700)", measured, worst));
    if (measured < 3) begin
      tb_report::error($sformatf("only %0d half-size pages found", measured));
    end

    // built pages of long literal and match runs
    for (int number = 0; number < A_PAGES; number++) begin
      build_page_a(number, page);
      void'(tb_ref::compress(page, 0, PAGE_4K, stream));
      if (stream.size() < HALF_LOW || stream.size() > HALF_HIGH) begin
        tb_report::error($sformatf("page A %0d compressed to %0d bytes, outside %0d to %0d",
                                   number, stream.size(), HALF_LOW, HALF_HIGH));
      end
      time_job(stream, page, latency);
      if (latency > worst_a) begin
        worst_a = latency;
      end
      figure($sformatf("page A %0d, %0d bytes compressed: %0d cycles", number, stream.size(),
                       latency));
    end

    // half of the B pages from each run length range, drawn until the stream
    // is half size
    for (int shape = 0; shape < 2; shape++) begin
      shape_pages = shape == 0 ? (b_pages + 1) / 2 : b_pages / 2;
      b_found = 0;
      for (draw = 0; draw < DRAWS_PER_PAGE * shape_pages && b_found < shape_pages; draw++) begin
        build_page_b(shape, draw, page);
        void'(tb_ref::compress(page, 0, PAGE_4K, stream));
        if (stream.size() < HALF_LOW || stream.size() > HALF_HIGH) begin
          continue;
        end
        time_job(stream, page, latency);
        b_found++;
        b_measured++;
        if (latency > worst_b) begin
          worst_b = latency;
        end
        figure($sformatf("page B runs %0d to %0d, draw %0d, %0d bytes compressed: %0d cycles",
                         shape == 0 ? 8 : 6, shape == 0 ? 40 : 24, draw, stream.size(),
                         latency));
      end
      if (b_found < shape_pages) begin
        tb_report::error($sformatf("only %0d of %0d B pages of runs %0d to %0d found in %0d draws",
                                   b_found, shape_pages, shape == 0 ? 8 : 6,
                                   shape == 0 ? 40 : 24, draw));
      end
    end

    // D pages of each tag and E pages, drawn until the stream is half size
    for (int page_kind = 0; page_kind < 3; page_kind++) begin
      found = 0;
      for (draw = 0; draw < DRAWS_PER_PAGE * de_pages && found < de_pages; draw++) begin
        label = build_page_de(page_kind, draw, page);
        void'(tb_ref::compress(page, 0, PAGE_4K, stream));
        if (stream.size() < HALF_LOW || stream.size() > HALF_HIGH) begin
          continue;
        end
        time_job(stream, page, latency);
        found++;
        if (page_kind < 2) begin
          d_measured++;
          if (latency > worst_d) begin
            worst_d = latency;
          end
        end else begin
          e_measured++;
          if (latency > worst_e) begin
            worst_e = latency;
          end
        end
        figure($sformatf("%s, %0d bytes compressed: %0d cycles", label, stream.size(), latency));
      end
      if (found < de_pages) begin
        if (page_kind < 2) begin
          label = $sformatf("D tag %0d", 4 + page_kind);
        end else begin
          label = "E";
        end
        tb_report::error($sformatf("only %0d of %0d %s pages found in %0d draws", found, de_pages,
                                   label, draw));
      end
    end

    time_tagged(32, tagged_pages, worst_tagged, tagged_measured);

    worst_all = worst;
    if (worst_a > worst_all) begin
      worst_all = worst_a;
    end
    if (worst_b > worst_all) begin
      worst_all = worst_b;
    end
    if (worst_d > worst_all) begin
      worst_all = worst_d;
    end
    if (worst_e > worst_all) begin
      worst_all = worst_e;
    end
    if (worst_tagged > worst_all) begin
      worst_all = worst_tagged;
    end
    figure($sformatf("worst of %0d A pages: %0d cycles", A_PAGES, worst_a));
    figure($sformatf("worst of %0d B pages: %0d cycles", b_measured, worst_b));
    figure($sformatf("worst of %0d D pages: %0d cycles", d_measured, worst_d));
    figure($sformatf("worst of %0d E pages: %0d cycles", e_measured, worst_e));
    figure($sformatf("worst of %0d F to H2 pages: %0d cycles", tagged_measured, worst_tagged));
    figure($sformatf("worst of all %0d pages: %0d cycles (target at most 700)",
                     measured + A_PAGES + b_measured + d_measured + e_measured + tagged_measured,
                     worst_all));
    if (worst_all > 700) begin
      tb_report::error($sformatf("decompression latency %0d cycles exceeds 700", worst_all));
    end
  endtask
endclass

class test_pasid_latency extends test_latency;
  function new(tb_env env);
    super.new(env, "pasid_latency");
    pasid_queues = 1;
  endfunction
endclass
