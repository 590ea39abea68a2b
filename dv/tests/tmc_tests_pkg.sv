package tmc_tests_pkg;
  import tmc_pkg::*;
  import tb_pkg::*;

  // corpus kinds, as the generator numbers them
  localparam int CORPUS_ZERO = 0;
  localparam int CORPUS_SAME_FILLED = 1;
  localparam int CORPUS_RANDOM = 2;
  localparam int CORPUS_POINTER_ASCENDING = 3;
  localparam int CORPUS_POINTER_SCATTERED = 4;
  localparam int CORPUS_SMALL_INTEGER = 5;
  localparam int CORPUS_STRUCTURE = 6;
  localparam int CORPUS_STRING = 7;
  localparam int CORPUS_STACK = 8;
  localparam int CORPUS_SPARSE = 9;
  localparam int CORPUS_HEAP_MIX = 10;
  localparam int CORPUS_KINDS = 11;

  `include "tb_test.svh"
  `include "test_smoke.svh"
  `include "test_regs.svh"
  `include "test_corpus.svh"
  `include "test_lz4_decomp.svh"
  `include "test_corners.svh"
  `include "test_desc_err.svh"
  `include "test_axi_err.svh"
  `include "test_abort.svh"
  `include "test_drain.svh"
  `include "test_watchdog.svh"
  `include "test_verify.svh"
  `include "test_verify_err.svh"
  `include "test_wrr.svh"
  `include "test_irq.svh"
  `include "test_reset.svh"
  `include "test_rand_init.svh"
  `include "test_dual.svh"
  `include "test_lanes.svh"
  `include "test_throughput.svh"
  `include "test_ratio.svh"
  `include "test_latency.svh"
  `include "test_latency_shapes.svh"
  `include "test_detect.svh"
  `include "test_ras_base.svh"
  `include "test_ras_parity.svh"
  `include "test_ras_pbuf.svh"
  `include "test_ras_dobuf.svh"
  `include "test_crc_check.svh"
  `include "test_decode_causes.svh"
  `include "test_irq_pending.svh"
  `include "test_write_depth.svh"
  `include "test_abort_decomp.svh"
  `include "test_random.svh"
  `include "test_cpl_rate.svh"
  `include "test_cpl_err.svh"
  `include "test_fill_base.svh"
  `include "test_fill_mix.svh"
  `include "test_fill_stop.svh"
  `include "test_fill_reset.svh"
  `include "test_fill_read.svh"
  `include "test_parse_pairs.svh"
  `include "test_parse_bounds.svh"
  `include "test_lane_base.svh"
  `include "test_lane_mix.svh"
  `include "test_lane_stops.svh"
  `include "test_pasid_spaces.svh"
  `include "test_pasid_random.svh"
  `include "test_pasid_regs.svh"
  `include "test_axi_idle.svh"
  `include "test_pasid_faults.svh"
  `include "test_pasid_rings.svh"
  `include "test_pasid_share.svh"
  `include "test_pasid_walk.svh"

  // 64 KB page faults, reset, reservation and watchdog
  `include "test_page64_base.svh"
  `include "test_page64_faults.svh"
  `include "test_page64_ecc.svh"
  `include "test_page64_reset.svh"
  `include "test_page64_reserve.svh"
  `include "test_page64_wdog.svh"

  // 64 KB page mode: streams, edges and measurements
  `include "test_page64_stream_base.svh"
  `include "test_page64_mix.svh"
  `include "test_page64_far.svh"
  `include "test_page64_lengths.svh"
  `include "test_page64_edges.svh"
  `include "test_page64_desc.svh"
  `include "test_page64_throughput.svh"
  `include "test_page64_latency.svh"
  `include "test_page64_ratio.svh"

  // per-queue preset dictionaries
  `include "test_dict_base.svh"
  `include "test_dict_basic.svh"
  `include "test_dict_regs.svh"
  `include "test_dict_desc.svh"
  `include "test_dict_edges.svh"
  `include "test_dict_noflag.svh"
  `include "test_dict_switch.svh"
  `include "test_dict_slots.svh"
  `include "test_dict_queues.svh"
  `include "test_dict_change.svh"
  `include "test_dict_verify.svh"
  `include "test_dict_random.svh"
  `include "test_dict_throughput.svh"
  `include "test_dict_ratio.svh"
  `include "test_dict_latency.svh"

  // faults during and after dictionary loads
  `include "test_dict_fault_base.svh"
  `include "test_dict_fault_read.svh"
  `include "test_dict_fault_stop.svh"
  `include "test_dict_fault_reset.svh"
  `include "test_dict_fault_ecc.svh"
  `include "test_dict_fault_parity.svh"
  `include "test_dict_outcomes.svh"
  `include "test_dict_pattern.svh"
  `include "test_parse_ext.svh"

  function automatic tb_test make_test(string name, tb_env env);
    case (name)
      "smoke": begin
        test_smoke test = new(env);
        return test;
      end
      "regs": begin
        test_regs test = new(env);
        return test;
      end
      "corpus": begin
        test_corpus test = new(env);
        return test;
      end
      "lz4_decomp": begin
        test_lz4_decomp test = new(env);
        return test;
      end
      "corners": begin
        test_corners test = new(env);
        return test;
      end
      "desc_err": begin
        test_desc_err test = new(env);
        return test;
      end
      "axi_err": begin
        test_axi_err test = new(env);
        return test;
      end
      "abort": begin
        test_abort test = new(env);
        return test;
      end
      "drain": begin
        test_drain test = new(env);
        return test;
      end
      "watchdog": begin
        test_watchdog test = new(env);
        return test;
      end
      "verify": begin
        test_verify test = new(env);
        return test;
      end
      "verify_err": begin
        test_verify_err test = new(env);
        return test;
      end
      "wrr": begin
        test_wrr test = new(env);
        return test;
      end
      "irq": begin
        test_irq test = new(env);
        return test;
      end
      "reset": begin
        test_reset test = new(env);
        return test;
      end
      "rand_init": begin
        test_rand_init test = new(env);
        return test;
      end
      "dual": begin
        test_dual test = new(env);
        return test;
      end
      "lanes": begin
        test_lanes test = new(env);
        return test;
      end
      "throughput": begin
        test_throughput test = new(env);
        return test;
      end
      "ratio": begin
        test_ratio test = new(env);
        return test;
      end
      "latency": begin
        test_latency test = new(env);
        return test;
      end
      "latency_shapes": begin
        test_latency_shapes test = new(env);
        return test;
      end
      "detect": begin
        test_detect test = new(env);
        return test;
      end
      "ras_parity": begin
        test_ras_parity test = new(env);
        return test;
      end
      "ras_pbuf": begin
        test_ras_pbuf test = new(env);
        return test;
      end
      "ras_dobuf": begin
        test_ras_dobuf test = new(env);
        return test;
      end
      "crc_check": begin
        test_crc_check test = new(env);
        return test;
      end
      "decode_causes": begin
        test_decode_causes test = new(env);
        return test;
      end
      "irq_pending": begin
        test_irq_pending test = new(env);
        return test;
      end
      "write_depth": begin
        test_write_depth test = new(env);
        return test;
      end
      "abort_decomp": begin
        test_abort_decomp test = new(env);
        return test;
      end
      "random": begin
        test_random test = new(env);
        return test;
      end
      "cpl_rate": begin
        test_cpl_rate test = new(env);
        return test;
      end
      "cpl_err": begin
        test_cpl_err test = new(env);
        return test;
      end
      "fill_mix": begin
        test_fill_mix test = new(env);
        return test;
      end
      "fill_stop": begin
        test_fill_stop test = new(env);
        return test;
      end
      "fill_reset": begin
        test_fill_reset test = new(env);
        return test;
      end
      "fill_read": begin
        test_fill_read test = new(env);
        return test;
      end
      "parse_pairs": begin
        test_parse_pairs test = new(env);
        return test;
      end
      "parse_bounds": begin
        test_parse_bounds test = new(env);
        return test;
      end
      "parse_ext": begin
        test_parse_ext test = new(env);
        return test;
      end
      "lane_mix": begin
        test_lane_mix test = new(env);
        return test;
      end
      "lane_stops": begin
        test_lane_stops test = new(env);
        return test;
      end
      "pasid_spaces": begin
        test_pasid_spaces test = new(env);
        return test;
      end
      "pasid_random": begin
        test_pasid_random test = new(env);
        return test;
      end
      "pasid_throughput": begin
        test_pasid_throughput test = new(env);
        return test;
      end
      "pasid_latency": begin
        test_pasid_latency test = new(env);
        return test;
      end
      "pasid_regs": begin
        test_pasid_regs test = new(env);
        return test;
      end
      "axi_idle": begin
        test_axi_idle test = new(env);
        return test;
      end
      "pasid_faults": begin
        test_pasid_faults test = new(env);
        return test;
      end
      "pasid_rings": begin
        test_pasid_rings test = new(env);
        return test;
      end
      "pasid_share": begin
        test_pasid_share test = new(env);
        return test;
      end
      "pasid_walk": begin
        test_pasid_walk test = new(env);
        return test;
      end
      "page64_faults": begin
        test_page64_faults test = new(env);
        return test;
      end
      "page64_ecc": begin
        test_page64_ecc test = new(env);
        return test;
      end
      "page64_reset": begin
        test_page64_reset test = new(env);
        return test;
      end
      "page64_reserve": begin
        test_page64_reserve test = new(env);
        return test;
      end
      "page64_wdog": begin
        test_page64_wdog test = new(env);
        return test;
      end
      "page64_mix": begin
        test_page64_mix test = new(env);
        return test;
      end
      "page64_far": begin
        test_page64_far test = new(env);
        return test;
      end
      "page64_lengths": begin
        test_page64_lengths test = new(env);
        return test;
      end
      "page64_edges": begin
        test_page64_edges test = new(env);
        return test;
      end
      "page64_desc": begin
        test_page64_desc test = new(env);
        return test;
      end
      "page64_throughput": begin
        test_page64_throughput test = new(env);
        return test;
      end
      "page64_latency": begin
        test_page64_latency test = new(env);
        return test;
      end
      "page64_ratio": begin
        test_page64_ratio test = new(env);
        return test;
      end
      "dict_basic": begin
        test_dict_basic test = new(env);
        return test;
      end
      "dict_regs": begin
        test_dict_regs test = new(env);
        return test;
      end
      "dict_desc": begin
        test_dict_desc test = new(env);
        return test;
      end
      "dict_edges": begin
        test_dict_edges test = new(env);
        return test;
      end
      "dict_noflag": begin
        test_dict_noflag test = new(env);
        return test;
      end
      "dict_switch": begin
        test_dict_switch test = new(env);
        return test;
      end
      "dict_slots": begin
        test_dict_slots test = new(env);
        return test;
      end
      "dict_queues": begin
        test_dict_queues test = new(env);
        return test;
      end
      "dict_change": begin
        test_dict_change test = new(env);
        return test;
      end
      "dict_verify": begin
        test_dict_verify test = new(env);
        return test;
      end
      "dict_random": begin
        test_dict_random test = new(env);
        return test;
      end
      "dict_fault_read": begin
        test_dict_fault_read test = new(env);
        return test;
      end
      "dict_fault_stop": begin
        test_dict_fault_stop test = new(env);
        return test;
      end
      "dict_fault_reset": begin
        test_dict_fault_reset test = new(env);
        return test;
      end
      "dict_fault_ecc": begin
        test_dict_fault_ecc test = new(env);
        return test;
      end
      "dict_fault_parity": begin
        test_dict_fault_parity test = new(env);
        return test;
      end
      "dict_throughput": begin
        test_dict_throughput test = new(env);
        return test;
      end
      "dict_ratio": begin
        test_dict_ratio test = new(env);
        return test;
      end
      "dict_latency": begin
        test_dict_latency test = new(env);
        return test;
      end
      "dict_outcomes": begin
        test_dict_outcomes test = new(env);
        return test;
      end
      "dict_pattern": begin
        test_dict_pattern test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction
endpackage
