class test_latency_shapes extends test_latency;
  localparam int SHAPES = 8;
  localparam int DRAWS_PER_SHAPE_PAGE = 10;

  function new(tb_env env);
    super.new(env, "latency_shapes");
  endfunction

  // literals and match length that each shape is built for
  function string shape_key(int shape);
    case (shape)
      0: return "1+4";
      1: return "2+4";
      2: return "1+5";
      3: return "0+5";
      4: return "0+6";
      5: return "0+4 far";
      6: return "15+4 and 0+4";
      default: return "32+4";
    endcase
  endfunction

  function string shape_text(int shape);
    case (shape)
      0: return "records of a 4-byte tag and 1 random byte";
      1: return "records of a 4-byte tag and 2 random bytes";
      2: return "records of a 5-byte tag and 1 random byte";
      3: return "5-byte words drawn from 16";
      4: return "6-byte words drawn from 32";
      5: return "4-byte words drawn from 64";
      6: return "records of 15 random bytes and a 4-byte tag, each followed by a word drawn from 16";
      default: return "records of a 4-byte tag and 32 random bytes";
    endcase
  endfunction

  function string unit_name(int shape);
    return shape >= 3 && shape <= 5 ? "words" : "records";
  endfunction

  function int unit_length(int shape);
    case (shape)
      0: return 5;
      1: return 6;
      2: return 6;
      3: return 5;
      4: return 6;
      5: return 4;
      6: return 23;
      default: return 36;
    endcase
  endfunction

  // random bytes ahead of the first record or copied word
  function int prefix_length(int shape);
    case (shape)
      3: return 5 * 16;
      4: return 6 * 32;
      5: return 4 * 64;
      6: return 4 * E_WORDS;
      default: return 0;
    endcase
  endfunction

  // 16 random words and a random tag, then records of 15 random bytes, the
  // tag and one of the words
  function void build_alternating(page_random random, int records, ref byte unsigned page[]);
    byte unsigned tag[4];
    int position;
    int word;
    foreach (tag[i]) begin
      tag[i] = 8'(random.next());
    end
    page = new[PAGE_4K];
    for (position = 0; position < 4 * E_WORDS; position++) begin
      page[position] = 8'(random.next());
    end
    for (int record = 0; record < records && position + 23 <= PAGE_4K; record++) begin
      for (int i = 0; i < 15; i++) begin
        page[position] = 8'(random.next());
        position++;
      end
      for (int i = 0; i < 4; i++) begin
        page[position] = tag[i];
        position++;
      end
      word = int'(random.range(0, E_WORDS - 1));
      for (int i = 0; i < 4; i++) begin
        page[position] = page[4 * word + i];
        position++;
      end
    end
  endfunction

  // count records or copied words, then zeros
  function void build_shape(int shape, int draw, int count, ref byte unsigned page[]);
    page_random random;
    random = new(page_seed(16 + shape, draw));
    case (shape)
      0: build_records(random, 4, 1, count, page);
      1: build_records(random, 4, 2, count, page);
      2: build_records(random, 5, 1, count, page);
      3: build_words(random, 5, 16, 5 * (16 + count), page);
      4: build_words(random, 6, 32, 6 * (32 + count), page);
      5: build_words(random, 4, 64, 4 * (64 + count), page);
      6: build_alternating(random, count, page);
      default: build_records(random, 4, 32, count, page);
    endcase
  endfunction

  virtual task run();
    byte unsigned page[];
    byte unsigned stream[];
    int pages;
    int low;
    int high;
    int middle;
    int found;
    int draw;
    int latency;
    int worst;
    int worst_all;
    int measured;
    int tagged_worst;

    if (!$value$plusargs("PAGES=%d", pages)) begin
      pages = 2;
    end

    prepare();

    // smallest region whose stream reaches half size, on each draw
    for (int shape = 0; shape < SHAPES; shape++) begin
      found = 0;
      worst = 0;
      for (draw = 0; draw < DRAWS_PER_SHAPE_PAGE * pages && found < pages; draw++) begin
        low = 1;
        high = (PAGE_4K - prefix_length(shape)) / unit_length(shape);
        while (low < high) begin
          middle = (low + high) / 2;
          build_shape(shape, draw, middle, page);
          void'(tb_ref::compress(page, 0, PAGE_4K, stream));
          if (stream.size() >= HALF_LOW) begin
            high = middle;
          end else begin
            low = middle + 1;
          end
        end
        build_shape(shape, draw, low, page);
        void'(tb_ref::compress(page, 0, PAGE_4K, stream));
        if (stream.size() < HALF_LOW || stream.size() > HALF_HIGH) begin
          continue;
        end

        time_job(stream, page, latency);
        found++;
        measured++;
        if (latency > worst) begin
          worst = latency;
        end
        figure($sformatf("shape %s, %s, draw %0d, %0d %s, %0d bytes compressed: %0d cycles",
                         shape_key(shape), shape_text(shape), draw, low, unit_name(shape),
                         stream.size(), latency));
        figure($sformatf("shape %s, draw %0d: %s", shape_key(shape), draw,
                         stream_shape(stream)));
      end
      if (found < pages) begin
        tb_report::error($sformatf("only %0d of %0d pages of shape %s found in %0d draws", found,
                                   pages, shape_key(shape), draw));
      end
      figure($sformatf("worst of %0d pages of shape %s: %0d cycles", found, shape_key(shape),
                       worst));
      if (worst > worst_all) begin
        worst_all = worst;
      end
    end

    // the pages F to H2 of latency, on seeds of their own
    time_tagged(48, pages, tagged_worst, measured);
    if (tagged_worst > worst_all) begin
      worst_all = tagged_worst;
    end

    figure($sformatf("worst of all %0d pages: %0d cycles (target at most 700)", measured,
                     worst_all));
    if (worst_all > 700) begin
      tb_report::error($sformatf("decompression latency %0d cycles exceeds 700", worst_all));
    end
  endtask
endclass
