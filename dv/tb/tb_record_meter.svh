// checks record bursts against the CQ layout and counts records per queue
class tb_record_meter extends tb_b_listener;
  int instance_id;
  tb_host host;

  int written[NUM_QUEUES];
  int published[NUM_QUEUES];
  int bursts[NUM_QUEUES];
  int failed_bursts[NUM_QUEUES];
  int next_slot[NUM_QUEUES];
  bit phase[NUM_QUEUES];
  longint unsigned last_written[NUM_QUEUES];
  int largest_burst;

  function new(int instance_id, tb_host host);
    this.instance_id = instance_id;
    this.host = host;
    foreach (next_slot[q]) begin
      restart(q);
    end
  endfunction

  // enable starts the CQ at slot 0 with phase 1
  function void restart(int q);
    next_slot[q] = 0;
    phase[q] = 1;
  endfunction

  function string tag();
    return $sformatf("records%0d", instance_id);
  endfunction

  // offset of the first strobed byte and the number of whole records
  // strobed from there; -1 when the strobes are not a run of whole records
  static function int records_of(tb_burst_t burst, output int first);
    int last;
    int strobed;
    first = -1;
    last = -1;
    strobed = 0;
    for (int beat = 0; beat <= burst.len && beat < MAX_BURST_BEATS; beat++) begin
      for (int i = 0; i < STRB_W; i++) begin
        if (burst.strb[beat][i]) begin
          if (first < 0) begin
            first = BEAT_BYTES * beat + i;
          end
          last = BEAT_BYTES * beat + i;
          strobed++;
        end
      end
    end
    if (first < 0 || first % 16 != 0 || (last + 1) % 16 != 0 || strobed != last - first + 1) begin
      return -1;
    end
    return strobed / 16;
  endfunction

  static function cpl_t record_at(tb_burst_t burst, int offset);
    return burst.data[offset/BEAT_BYTES][8*(offset%BEAT_BYTES)+:128];
  endfunction

  function int queue_of(longint unsigned addr);
    foreach (host.cq_base[q]) begin
      if (host.cq_entries[q] > 0 && addr >= host.cq_base[q]
          && addr < host.cq_base[q] + 64'(16 * host.cq_entries[q])) begin
        return q;
      end
    end
    return -1;
  endfunction

  virtual function void burst_written(int instance_id, tb_burst_t burst, longint unsigned cycle);
    int q;
    int first;
    int count;
    int slot;
    cpl_t record;
    if (instance_id != this.instance_id || burst.id != 0) begin
      return;
    end
    count = records_of(burst, first);
    if (count < 0) begin
      tb_report::error(
          $sformatf("%s: record burst at 0x%0h strobes no run of whole records", tag(), burst.addr
          ));
      return;
    end
    q = queue_of(burst.addr + 64'(first));
    if (q < 0) begin
      tb_report::error($sformatf(
                       "%s: write ID 0 at 0x%0h outside every CQ", tag(), burst.addr + 64'(first)));
      return;
    end
    slot = int'((burst.addr + 64'(first) - host.cq_base[q]) / 16);
    // at most eight records, inside one 128-byte block and the ring
    if (count > 8 || slot + count > host.cq_entries[q] || slot / 8 != (slot + count - 1) / 8) begin
      tb_report::error($sformatf(
                       "%s: q %0d burst of %0d records from slot %0d of %0d",
                       tag(),
                       q,
                       count,
                       slot,
                       host.cq_entries[q]
                       ));
    end
    if (slot != next_slot[q]) begin
      tb_report::error(
          $sformatf("%s: q %0d burst starts at slot %0d, expected %0d", tag(), q, slot, next_slot[q]
          ));
    end

    // phase of the pass each slot falls in
    for (int i = 0; i < count; i++) begin
      record = record_at(burst, first + 16 * i);
      if (record.phase != phase[q]) begin
        tb_report::error($sformatf(
                         "%s: q %0d slot %0d written with phase %0d, expected %0d",
                         tag(),
                         q,
                         slot + i,
                         record.phase,
                         phase[q]
                         ));
      end
      if (slot + i == host.cq_entries[q] - 1) begin
        phase[q] = !phase[q];
      end
    end
    next_slot[q] = (slot + count) % host.cq_entries[q];
    written[q] += count;
    bursts[q]++;
    last_written[q] = cycle;
    if (count > largest_burst) begin
      largest_burst = count;
    end
  endfunction

  virtual function void burst_answered(int instance_id, tb_burst_t burst, longint unsigned cycle);
    int q;
    int first;
    int count;
    if (instance_id != this.instance_id || burst.id != 0) begin
      return;
    end
    count = records_of(burst, first);
    q = queue_of(burst.addr + 64'(first));
    if (count < 0 || q < 0) begin
      return;
    end
    if (burst.resp == 0) begin
      published[q] += count;
    end else begin
      failed_bursts[q]++;
    end
  endfunction

  function int total_written();
    int total;
    total = 0;
    foreach (written[q]) begin
      total += written[q];
    end
    return total;
  endfunction
endclass
