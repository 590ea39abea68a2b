typedef struct {
  longint unsigned frame;
  bit              readable;
  bit              writable;
} tb_pte_t;

// System IOMMU in front of one instance. Space -1 is the untagged table, the
// stream's default context; any other space is a PASID. Bursts never cross
// 4 KB, so one translation serves a whole burst.
class tb_iommu;
  localparam int PAGE_SHIFT = 12;
  localparam longint unsigned PAGE_BYTES = 64'd4096;

  int instance_id;
  tb_memory mem;

  tb_pte_t tables[int][longint unsigned];
  bit holes[longint unsigned];
  bit pass_through = 1;
  int walk_latency;
  int fault_resp = 2;

  // translation cache: the cycle at which each entry's walk completes
  longint unsigned cached[int][longint unsigned];

  // statistics
  longint unsigned walks;
  longint unsigned hits;
  longint unsigned faults;

  function new(int instance_id, tb_memory mem);
    this.instance_id = instance_id;
    this.mem = mem;
  endfunction

  function string tag();
    return $sformatf("iommu%0d", instance_id);
  endfunction

  static function int space_of(bit valid, int pasid);
    return valid ? pasid : -1;
  endfunction

  function void check_aligned(longint unsigned addr, string what);
    if (addr[11:0] != 0) begin
      tb_report::error($sformatf("%s %s address 0x%0h is not 4 KB aligned", tag(), what, addr));
    end
  endfunction

  // tables
  function void map(int pasid, longint unsigned iova, longint unsigned phys, int pages = 1,
                    bit readable = 1, bit writable = 1);
    tb_pte_t entry;
    longint unsigned page;
    check_aligned(iova, "I/O");
    check_aligned(phys, "physical");
    for (int i = 0; i < pages; i++) begin
      page = (iova >> PAGE_SHIFT) + 64'(i);
      entry.frame = (phys >> PAGE_SHIFT) + 64'(i);
      entry.readable = readable;
      entry.writable = writable;
      tables[pasid][page] = entry;
      if (pasid < 0) begin
        holes.delete(page);
      end
      invalidate(pasid, page);
    end
  endfunction

  function void unmap(int pasid, longint unsigned iova, int pages = 1);
    longint unsigned page;
    check_aligned(iova, "I/O");
    for (int i = 0; i < pages; i++) begin
      page = (iova >> PAGE_SHIFT) + 64'(i);
      if (tables.exists(pasid)) begin
        tables[pasid].delete(page);
      end
      if (pasid < 0) begin
        holes[page] = 1;
      end
      invalidate(pasid, page);
    end
  endfunction

  function void invalidate(int pasid, longint unsigned page);
    if (cached.exists(pasid)) begin
      cached[pasid].delete(page);
    end
  endfunction

  function void set_fault_resp(int resp);
    if (resp != 0 && resp != 2 && resp != 3) begin
      tb_report::error($sformatf("%s fault response %0d is not 0, 2 or 3", tag(), resp));
    end
    fault_resp = resp;
  endfunction

  function void set_walk_latency(int cycles);
    walk_latency = cycles;
  endfunction

  function void flush();
    cached.delete();
  endfunction

  function void set_pass_through(bit on);
    pass_through = on;
  endfunction

  // without latency: 1 when the page is mapped for the access, or at all for
  // the host, which ignores the access rights
  function bit lookup(int space, longint unsigned addr, bit writing, output longint unsigned phys,
                      input bit host = 0);
    longint unsigned page;
    tb_pte_t entry;
    page = addr >> PAGE_SHIFT;
    phys = addr;
    if (tables.exists(space) && tables[space].exists(page)) begin
      entry = tables[space][page];
      phys = (entry.frame << PAGE_SHIFT) | 64'(addr[11:0]);
      return host || (writing ? entry.writable : entry.readable);
    end
    return space < 0 && pass_through && !holes.exists(page);
  endfunction

  function bit mapped(int space, longint unsigned addr, bit writing);
    longint unsigned phys;
    return lookup(space, addr, writing, phys);
  endfunction

  // First page of [first, first + length) not mapped for the access; returns
  // -1 (all ones) when every page is mapped.
  function longint unsigned first_hole(int space, longint unsigned first, longint unsigned length,
                                       bit writing);
    longint unsigned page;
    if (length == 0) begin
      return '1;
    end
    for (page = first >> PAGE_SHIFT; page <= (first + length - 1) >> PAGE_SHIFT; page++) begin
      if (!mapped(space, page << PAGE_SHIFT, writing)) begin
        return page << PAGE_SHIFT;
      end
    end
    return '1;
  endfunction

  // Translation of one burst at cycle now: the walk's delay and the physical
  // address, or the fault response. A miss walks, and a request that meets a
  // walk in progress for its page waits for it. Faults are not cached.
  function int translate(int space, longint unsigned addr, bit writing, longint unsigned now,
                         output longint unsigned phys, output int delay);
    longint unsigned page;
    bit ok;
    page = addr >> PAGE_SHIFT;
    ok = lookup(space, addr, writing, phys);
    if (cached.exists(space) && cached[space].exists(page)) begin
      delay = cached[space][page] > now ? int'(cached[space][page] - now) : 0;
      hits++;
    end else begin
      delay = walk_latency;
      walks++;
      if (ok) begin
        cached[space][page] = now + 64'(walk_latency);
      end
    end
    if (!ok) begin
      faults++;
      return fault_resp != 0 ? fault_resp : int'($urandom_range(3, 2));
    end
    return 0;
  endfunction

  // host accessors in one space; an unmapped page reads as zero, and a write
  // to one is a fault of the test
  function void read_bytes(int space, longint unsigned addr, int length,
                           ref byte unsigned data[]);
    longint unsigned phys;
    bit ok;
    data = new[length];
    foreach (data[i]) begin
      if (i == 0 || (addr + 64'(i)) % PAGE_BYTES == 0) begin
        ok = lookup(space, addr + 64'(i), 0, phys, 1);
      end
      data[i] = ok ? mem.read_byte(phys) : 8'h00;
      phys++;
    end
  endfunction

  function byte unsigned read_byte(int space, longint unsigned addr);
    longint unsigned phys;
    return lookup(space, addr, 0, phys, 1) ? mem.read_byte(phys) : 8'h00;
  endfunction

  function void write_byte(int space, longint unsigned addr, byte unsigned value);
    longint unsigned phys;
    if (!lookup(space, addr, 1, phys, 1)) begin
      tb_report::error($sformatf("%s host write to unmapped 0x%0h in space %0d", tag(), addr,
                                 space));
      return;
    end
    mem.write_byte(phys, value);
  endfunction

  function void write_bytes(int space, longint unsigned addr, const ref byte unsigned data[]);
    longint unsigned phys;
    bit ok;
    foreach (data[i]) begin
      if (i == 0 || (addr + 64'(i)) % PAGE_BYTES == 0) begin
        ok = lookup(space, addr + 64'(i), 1, phys, 1);
        if (!ok) begin
          tb_report::error($sformatf("%s host write to unmapped 0x%0h in space %0d", tag(),
                                     addr + 64'(i), space));
        end
      end
      if (ok) begin
        mem.write_byte(phys, data[i]);
      end
      phys++;
    end
  endfunction

  function void fill(int space, longint unsigned addr, int length, byte unsigned value);
    byte unsigned data[];
    data = new[length];
    foreach (data[i]) begin
      data[i] = value;
    end
    write_bytes(space, addr, data);
  endfunction
endclass
