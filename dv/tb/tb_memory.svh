typedef struct {
  int              instance_id;
  longint unsigned base;
  longint unsigned size;
  bit              readable;
  bit              writable;
  string           label;
  int              space;
  bit              priv;
  int              owner;
} tb_region_t;

typedef struct {
  int              instance_id;
  bit              on_write;
  longint unsigned low;
  longint unsigned high;
  int              resp;
  int              skip;
  int              remaining;
} tb_err_rule_t;

class tb_memory;
  bit [DATA_W-1:0] beats[longint unsigned];
  tb_region_t regions[int];
  tb_err_rule_t rules[int];
  int page_regions[longint unsigned][$];
  int next_region;
  int next_rule;
  bit check_regions = 1;

  // host view
  function byte unsigned read_byte(longint unsigned addr);
    longint unsigned index;
    index = addr >> 5;
    if (!beats.exists(index)) begin
      return 8'h00;
    end
    return beats[index][8*addr[4:0]+:8];
  endfunction

  function void write_byte(longint unsigned addr, byte unsigned value);
    longint unsigned index;
    index = addr >> 5;
    if (!beats.exists(index)) begin
      beats[index] = '0;
    end
    beats[index][8*addr[4:0]+:8] = value;
  endfunction

  function void write_bytes(longint unsigned addr, const ref byte unsigned data[]);
    foreach (data[i]) begin
      write_byte(addr + longint'(i), data[i]);
    end
  endfunction

  function void read_bytes(longint unsigned addr, int length, ref byte unsigned data[]);
    data = new[length];
    foreach (data[i]) begin
      data[i] = read_byte(addr + longint'(i));
    end
  endfunction

  function void fill(longint unsigned addr, int length, byte unsigned value);
    for (int i = 0; i < length; i++) begin
      write_byte(addr + longint'(i), value);
    end
  endfunction

  function bit [DATA_W-1:0] read_beat(longint unsigned index);
    return beats.exists(index) ? beats[index] : '0;
  endfunction

  function void write_beat(longint unsigned index, bit [DATA_W-1:0] data, bit [STRB_W-1:0] strb);
    bit [DATA_W-1:0] merged;
    merged = read_beat(index);
    for (int i = 0; i < STRB_W; i++) begin
      if (strb[i]) begin
        merged[8*i+:8] = data[8*i+:8];
      end
    end
    beats[index] = merged;
  endfunction

  // Regions the current jobs and rings may touch, indexed by 4 KB page so that
  // a check looks at a few candidates only. Addresses are those the engine
  // issues, in the address space (PASID, or -1 untagged) and privilege of the
  // owning queue, and owner is the serial of the job or 0 for a ring.
  function longint unsigned page_key(int instance_id, longint unsigned addr);
    return (64'(instance_id) << 48) | (addr >> 12);
  endfunction

  function int add_region(int instance_id, longint unsigned base, longint unsigned size,
                          bit readable, bit writable, string label, int space = -1,
                          bit priv = 0, int owner = 0);
    tb_region_t region;
    region.instance_id = instance_id;
    region.base = base;
    region.size = size;
    region.readable = readable;
    region.writable = writable;
    region.label = label;
    region.space = space;
    region.priv = priv;
    region.owner = owner;
    next_region++;
    regions[next_region] = region;
    for (longint unsigned page = base >> 12; page <= (base + size - 1) >> 12; page++) begin
      page_regions[page_key(instance_id, page << 12)].push_back(next_region);
    end
    return next_region;
  endfunction

  function void remove_region(int handle);
    longint unsigned key;
    if (!regions.exists(handle)) begin
      return;
    end
    for (longint unsigned page = regions[handle].base >> 12;
         page <= (regions[handle].base + regions[handle].size - 1) >> 12; page++) begin
      key = page_key(regions[handle].instance_id, page << 12);
      for (int i = 0; i < page_regions[key].size(); i++) begin
        if (page_regions[key][i] == handle) begin
          page_regions[key].delete(i);
          break;
        end
      end
      if (page_regions[key].size() == 0) begin
        page_regions.delete(key);
      end
    end
    regions.delete(handle);
  endfunction

  function void clear_regions(int instance_id);
    int handles[$];
    foreach (regions[handle]) begin
      if (regions[handle].instance_id == instance_id) begin
        handles.push_back(handle);
      end
    end
    foreach (handles[i]) begin
      remove_region(handles[i]);
    end
  endfunction

  // whole: the range lies inside the region, otherwise it only touches it;
  // first and last must sit in one 4 KB page
  // any_space: a region of any space and privilege will do
  function int find_region(int instance_id, longint unsigned first, longint unsigned last,
                           bit writing, bit whole, int space = -1, bit priv = 0,
                           bit any_space = 0);
    longint unsigned key;
    tb_region_t region;
    key = page_key(instance_id, first);
    if (!page_regions.exists(key)) begin
      return 0;
    end
    for (int i = 0; i < page_regions[key].size(); i++) begin
      region = regions[page_regions[key][i]];
      if ((writing ? region.writable : region.readable)
          && (any_space || (region.space == space && region.priv == priv))
          && (whole ? first >= region.base && last < region.base + region.size
                    : last >= region.base && first < region.base + region.size)) begin
        return page_regions[key][i];
      end
    end
    return 0;
  endfunction

  // owner of the region that a burst's first beat touches in its own space,
  // -1 where there is none
  function int owner_of(int instance_id, longint unsigned beat_addr, bit writing, int space,
                        bit priv);
    int handle;
    handle = find_region(instance_id, beat_addr, beat_addr + 64'(BEAT_BYTES) - 1, writing, 0,
                         space, priv);
    return handle == 0 ? -1 : regions[handle].owner;
  endfunction

  // Space and privilege a request must carry. A region of the request's own
  // space decides, otherwise any region that holds the beat; known is 0 where
  // no region holds it.
  function void space_expected(int instance_id, longint unsigned beat_addr, bit writing,
                               int space, bit priv, output bit known, output pasid_t expected);
    int handle;
    handle = find_region(instance_id, beat_addr, beat_addr + 64'(BEAT_BYTES) - 1, writing, 0,
                         space, priv);
    if (handle == 0) begin
      handle = find_region(instance_id, beat_addr, beat_addr + 64'(BEAT_BYTES) - 1, writing, 0,
                           space, priv, 1);
    end
    known = handle != 0;
    expected = '0;
    if (known) begin
      expected.valid = regions[handle].space >= 0;
      expected.priv = regions[handle].priv;
      expected.pasid = regions[handle].space >= 0 ? PASID_W'(regions[handle].space) : '0;
    end
  endfunction

  // a read beat is allowed when it holds at least one byte of a readable region
  function bit read_allowed(int instance_id, longint unsigned beat_addr, int space = -1,
                            bit priv = 0);
    if (!check_regions) begin
      return 1;
    end
    return find_region(instance_id, beat_addr, beat_addr + 64'(BEAT_BYTES) - 1, 0, 0, space,
                       priv) != 0;
  endfunction

  // every strobed byte must lie in a writable region
  function bit write_allowed(int instance_id, longint unsigned beat_addr, bit [STRB_W-1:0] strb,
                             int space = -1, bit priv = 0);
    int first;
    int last;
    if (!check_regions || strb == '0) begin
      return 1;
    end
    first = -1;
    for (int i = 0; i < STRB_W; i++) begin
      if (strb[i]) begin
        if (first < 0) begin
          first = i;
        end
        last = i;
      end
    end
    if (find_region(instance_id, beat_addr + longint'(first), beat_addr + longint'(last), 1, 1,
                    space, priv) != 0) begin
      return 1;
    end
    for (int i = 0; i < STRB_W; i++) begin
      if (strb[i] && find_region(instance_id, beat_addr + longint'(i), beat_addr + longint'(i), 1,
                                 1, space, priv) == 0) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // error responses: skip the first matches, then answer remaining times (-1 forever)
  function int add_error(int instance_id, bit on_write, longint unsigned low,
                         longint unsigned high, int resp, int skip = 0, int remaining = -1);
    tb_err_rule_t rule;
    rule.instance_id = instance_id;
    rule.on_write = on_write;
    rule.low = low;
    rule.high = high;
    rule.resp = resp;
    rule.skip = skip;
    rule.remaining = remaining;
    next_rule++;
    rules[next_rule] = rule;
    return next_rule;
  endfunction

  function void clear_errors();
    rules.delete();
  endfunction

  function int response(int instance_id, bit on_write, longint unsigned first,
                        longint unsigned last);
    foreach (rules[handle]) begin
      if (rules[handle].instance_id == instance_id && rules[handle].on_write == on_write
          && rules[handle].remaining != 0
          && last >= rules[handle].low && first < rules[handle].high) begin
        if (rules[handle].skip > 0) begin
          rules[handle].skip--;
        end else begin
          if (rules[handle].remaining > 0) begin
            rules[handle].remaining--;
          end
          return rules[handle].resp;
        end
      end
    end
    return 0;
  endfunction
endclass
