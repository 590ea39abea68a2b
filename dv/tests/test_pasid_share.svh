// first and last port activity of each address space on compression lane 0
// (read ID 1, write ID 1)
class pasid_share_monitor extends tb_b_listener;
  longint unsigned first_seen[int];
  longint unsigned last_seen[int];
  int read_spaces[$];

  function void clear();
    first_seen.delete();
    last_seen.delete();
  endfunction

  function void touch(int space, longint unsigned cycle);
    if (!first_seen.exists(space)) begin
      first_seen[space] = cycle;
    end
    last_seen[space] = cycle;
  endfunction

  virtual function void read_issued(int instance_id, tb_burst_t burst, longint unsigned cycle);
    if (instance_id == 0 && burst.id == 1) begin
      read_spaces.push_back(burst.space);
      touch(burst.space, cycle);
    end
  endfunction

  virtual function void read_beat(int instance_id, int id, longint unsigned addr, int resp,
                                  bit last, longint unsigned cycle);
    if (instance_id == 0 && id == 1 && last && read_spaces.size() > 0) begin
      touch(read_spaces.pop_front(), cycle);
    end
  endfunction

  virtual function void burst_written(int instance_id, tb_burst_t burst, longint unsigned cycle);
    if (instance_id == 0 && burst.id == 1) begin
      touch(burst.space, cycle);
    end
  endfunction

  // cycles in which the lane served both spaces
  function int overlap(int first, int second);
    longint unsigned start;
    longint unsigned finish;
    if (!first_seen.exists(first) || !first_seen.exists(second)) begin
      return 0;
    end
    start = first_seen[first] > first_seen[second] ? first_seen[first] : first_seen[second];
    finish = last_seen[first] < last_seen[second] ? last_seen[first] : last_seen[second];
    return finish > start ? int'(finish - start) : 0;
  endfunction
endclass

class test_pasid_share extends tb_test;
  localparam int PASID_A = 'h0AAAA;
  localparam int PASID_B = 'h0BBBB;
  localparam int WALK = 300;
  localparam int WATCHDOG = 40_000;

  tb_host host;
  pasid_share_monitor monitor;

  function new(tb_env env);
    super.new(env, "pasid_share");
  endfunction

  // Two 4 KB pages of different PASIDs on compression lane 0 at once; one of
  // them meets a hole in its tables, the other must end SUCCESS.
  task round(int index, bit faulting_first, bit on_write, bit word_mode);
    byte unsigned page[];
    byte unsigned stream[];
    tb_job jobs[2];
    int corpus_index;
    int spaces[2];
    int faulting;
    longint unsigned hole;
    status_e status;
    spaces = '{PASID_A, PASID_B};
    faulting = faulting_first ? 0 : 1;
    corpus_index = 400 + 40 * index;
    for (int i = 0; i < 2; i++) begin
      do begin
        void'(corpus_page(corpus_index++, PAGE_4K, page));
      end while (tb_ref::compress(page, word_mode, PAGE_4K, stream) != int'(ST_SUCCESS));
      jobs[i] = new_compress(0, page, word_mode, -1, 0, -1, spaces[i]);
    end
    hole = on_write ? 64'(jobs[faulting].desc.dst_addr) & ~64'hFFF
                    : 64'(jobs[faulting].desc.src_addr);
    host.unmap_at(spaces[faulting], hole);
    env.iommu[0].set_fault_resp(2 + index % 2);
    env.iommu[0].flush();
    monitor.clear();
    host.post(0, jobs[0]);
    host.post(1, jobs[1]);
    host.ring(0);
    host.ring(1);
    host.wait_done(200_000);

    status = on_write ? ST_WR_ERR : ST_RD_ERR;
    if (jobs[faulting].record.status != status) begin
      tb_report::error($sformatf("round %0d: the faulting job ended %0d, expected %0d", index,
                                 jobs[faulting].record.status, status));
    end
    if (jobs[1 - faulting].record.status != ST_SUCCESS) begin
      tb_report::error($sformatf("round %0d: the job beside the fault ended %0d, expected SUCCESS",
                                 index, jobs[1 - faulting].record.status));
    end
    if (monitor.overlap(PASID_A, PASID_B) == 0) begin
      tb_report::error($sformatf("round %0d: lane 0 never served both PASIDs at once", index));
    end
    figure($sformatf("round %0d: %s of the %s job faulted (%s mode), lane 0 served both PASIDs for %0d cycles",
                     index, on_write ? "write" : "read", faulting_first ? "first" : "second",
                     word_mode ? "word" : "byte", monitor.overlap(PASID_A, PASID_B)));
    host.remap_at(spaces[faulting], hole);
  endtask

  virtual task run();
    host = env.host[0];
    bring_up();
    monitor = new();
    env.port[0].listeners.push_back(monitor);
    env.set_latency(60, 140);
    env.iommu[0].set_walk_latency(WALK);

    // compression lane 0 alone, and a watchdog that a starved job would meet
    host.write_reg(REG_LANE_CTRL, 32'h0E);
    host.write_reg(REG_WDOG_LIMIT, WATCHDOG);
    host.setup_queue_pasid(0, PASID_A, 0);
    host.setup_queue_pasid(1, PASID_B, 1);
    host.setup_queue(0, 4, 4);
    host.setup_queue(1, 4, 4);
    for (int index = 0; index < 8; index++) begin
      round(index, index % 2 == 0, index % 4 >= 2, index >= 4);
    end
  endtask
endclass
