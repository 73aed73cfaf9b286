package tb_pkg;
  import dkt_pkg::*;

  // drive just after the rising edge, sample just before the next one
  localparam int DRIVE_DELAY = 1;
  localparam int SAMPLE_DELAY = 8;

  // leaf sizes as the model numbers them
  localparam int PAGE_4K = 0;
  localparam int PAGE_64K = 1;
  localparam int PAGE_2M = 2;
  localparam int PAGE_1G = 3;
  localparam int PAGE_512G = 4;

  // model page-table spaces
  localparam int SPACE_HOST = 0;
  localparam int SPACE_G = 1;
  localparam int SPACE_VS = 2;

  // pte bits
  localparam longint unsigned PTE_VALID = 64'h1;
  localparam longint unsigned PTE_READ = 64'h2;
  localparam longint unsigned PTE_WRITE = 64'h4;
  localparam longint unsigned PTE_EXEC = 64'h8;
  localparam longint unsigned PTE_USER = 64'h10;
  localparam longint unsigned PTE_ACCESSED = 64'h40;
  localparam longint unsigned PTE_DIRTY = 64'h80;
  localparam longint unsigned PTE_NAPOT = 64'h8000_0000_0000_0000;
  localparam int PTE_PBMT_LSB = 61;
  localparam int PTE_PPN_LSB = 10;
  localparam longint unsigned VS_RWX = PTE_READ | PTE_WRITE | PTE_EXEC | PTE_ACCESSED | PTE_DIRTY;
  localparam longint unsigned G_RWX = PTE_READ | PTE_WRITE | PTE_EXEC | PTE_USER | PTE_ACCESSED | PTE_DIRTY;
  localparam longint unsigned NO_ADDRESS = 64'hffff_ffff_ffff_ffff;

  // request and response layouts shared with the model
  typedef bit [255:0] request_bits_t;
  typedef bit [191:0] response_bits_t;

  import "DPI-C" function void dkt_dpi_init(
    input longint seed,
    input real malformed,
    input real axi_error
  );
  import "DPI-C" function void dkt_dpi_seal();
  import "DPI-C" function int dkt_dpi_version();
  import "DPI-C" function int dkt_dpi_space(
    input int kind,
    input int mode,
    input int g_space,
    input int id
  );
  import "DPI-C" function void dkt_dpi_set_pool(
    input int space,
    input int size
  );
  import "DPI-C" function void dkt_dpi_context(
    input int space,
    output request_bits_t bits
  );
  import "DPI-C" function int dkt_dpi_map(
    input int space,
    input longint va,
    input longint pa,
    input int size,
    input longint attr
  );
  import "DPI-C" function longint dkt_dpi_map_random(
    input int space,
    input int size,
    input longint attr
  );
  import "DPI-C" function int dkt_dpi_cover(
    input int space,
    input longint gva,
    input int size,
    input longint attr
  );
  import "DPI-C" function longint dkt_dpi_pte_addr(
    input int space,
    input longint va,
    input int level
  );
  import "DPI-C" function longint dkt_dpi_table_gpa(
    input int space,
    input longint va,
    input int level
  );
  import "DPI-C" function int dkt_dpi_leaf_level(
    input int space,
    input longint va
  );
  import "DPI-C" function longint dkt_dpi_peek(input longint addr);
  import "DPI-C" function void dkt_dpi_poke(
    input longint addr,
    input longint value
  );
  import "DPI-C" function void dkt_dpi_set_error(
    input longint addr,
    input int resp
  );
  import "DPI-C" function int dkt_dpi_read(
    input  longint addr,
    output longint data
  );
  import "DPI-C" function void dkt_dpi_translate(
    input request_bits_t request,
    input int version,
    output response_bits_t response
  );
  import "DPI-C" function int dkt_dpi_walk_read(
    input request_bits_t request,
    input int version,
    input int index,
    output longint addr
  );
  import "DPI-C" function void dkt_dpi_explain(
    input request_bits_t request,
    input int version
  );
  import "DPI-C" function int dkt_dpi_fence(input request_bits_t request);
  import "DPI-C" function int dkt_dpi_fence_issue(
    input int instance_index,
    input request_bits_t request,
    input longint cycle
  );
  import "DPI-C" function int dkt_dpi_covers(
    input request_bits_t request,
    input longint addr,
    input longint value
  );
  import "DPI-C" function void dkt_dpi_fence_answer(
    input int fence,
    input longint cycle
  );
  import "DPI-C" function int dkt_dpi_fence_count();
  import "DPI-C" function int tb_arrays_errors();
  import "DPI-C" function void tb_arrays_report();
  import "DPI-C" function void tb_arrays_limit(input int shown);
  import "DPI-C" function int dkt_dpi_target(
    input int index,
    output int space,
    output int g_space,
    output longint va
  );
  import "DPI-C" function int dkt_dpi_target_count();
  import "DPI-C" function int dkt_dpi_uncovered();
  import "DPI-C" function int dkt_dpi_covering_fence(input int version);
  import "DPI-C" function int dkt_dpi_check(
    input int instance_index,
    input request_bits_t request,
    input longint accept,
    input longint answer,
    input response_bits_t seen,
    output response_bits_t expected,
    output int version
  );
  import "DPI-C" function int dkt_model_self_test();
  import "DPI-C" function int dkt_dpi_build_world(
    input int vms,
    input int maps_per_space,
    input int pages_per_map
  );
  import "DPI-C" function int dkt_dpi_corrupt_tables(output int entries);
  import "DPI-C" function void dkt_dpi_random_request(
    input int core,
    output request_bits_t bits
  );

  `include "tb_support.svh"
  `include "tb_core_agent.svh"
  `include "tb_axi_slave.svh"
  `include "tb_scoreboard.svh"
  `include "tb_env.svh"
  `include "tb_test.svh"
  `include "tb_directed_tests.svh"
  `include "tb_traffic_tests.svh"
  `include "tb_measure_tests.svh"
  `include "tb_fence_tests.svh"
  `include "tb_l1_tests.svh"
  `include "tb_walk_end_tests.svh"
  `include "tb_fence_region_tests.svh"
  `include "tb_fence_inner_tests.svh"
  `include "tb_storm_tests.svh"
  `include "tb_meet_tests.svh"
  `include "tb_floor_tests.svh"
  `include "tb_evict_stream_tests.svh"
  `include "tb_fence_stall_tests.svh"
  `include "tb_fence_held_tests.svh"
  `include "tb_walk_fill_tests.svh"
  `include "tb_asid_fence_tests.svh"
  `include "tb_global_path_tests.svh"
  `include "tb_rules_tests.svh"
  `include "tb_walk_fault_tests.svh"
  `include "tb_walk_cache_tests.svh"
  `include "tb_perm_mix_tests.svh"
  `include "tb_restart_hold_tests.svh"
  `include "tb_walk_again_tests.svh"

  function automatic tb_test create_test(string name, tb_env env);
    case (name)
      "model": begin
        tb_model_test test = new(env);
        return test;
      end
      "smoke": begin
        tb_smoke_test test = new(env);
        return test;
      end
      "modes": begin
        tb_modes_test test = new(env);
        return test;
      end
      "corners": begin
        tb_corners_test test = new(env);
        return test;
      end
      "merge": begin
        tb_merge_test test = new(env);
        return test;
      end
      "random": begin
        tb_random_test test = new(env);
        return test;
      end
      "reset": begin
        tb_reset_test test = new(env);
        return test;
      end
      "reset_walks": begin
        tb_reset_walks_test test = new(env);
        return test;
      end
      "same_page": begin
        tb_same_page_test test = new(env);
        return test;
      end
      "asid_zero": begin
        tb_asid_zero_test test = new(env);
        return test;
      end
      "epoch_wrap": begin
        tb_epoch_wrap_test test = new(env);
        return test;
      end
      "l1_hit_rate": begin
        tb_l1_hit_rate_test test = new(env);
        return test;
      end
      "l2_hit_latency": begin
        tb_l2_hit_latency_test test = new(env);
        return test;
      end
      "walk_reads": begin
        tb_walk_reads_test test = new(env);
        return test;
      end
      "fence_take_effect": begin
        tb_fence_take_effect_test test = new(env);
        return test;
      end
      "fence_sweep": begin
        tb_fence_sweep_test test = new(env);
        return test;
      end
      "fence_burst": begin
        tb_fence_burst_test test = new(env);
        return test;
      end
      "fence_all_cores": begin
        tb_fence_all_cores_test test = new(env);
        return test;
      end
      "fence_split": begin
        tb_fence_split_test test = new(env);
        return test;
      end
      "fence_poison": begin
        tb_fence_poison_test test = new(env);
        return test;
      end
      "fence_corners": begin
        tb_fence_corners_test test = new(env);
        return test;
      end
      "fence_stream": begin
        tb_fence_stream_test test = new(env);
        return test;
      end
      "fence_random": begin
        tb_fence_random_test test = new(env);
        return test;
      end
      "fence_fill_race": begin
        tb_fence_fill_race_test test = new(env);
        return test;
      end
      "fence_fill_size": begin
        tb_fence_fill_size_test test = new(env);
        return test;
      end
      "fence_walk_cache": begin
        tb_fence_walk_cache_test test = new(env);
        return test;
      end
      "fence_x0_all_cores": begin
        tb_fence_x0_all_cores_test test = new(env);
        return test;
      end
      "fence_reset": begin
        tb_fence_reset_test test = new(env);
        return test;
      end
      "l1_hit_global": begin
        tb_l1_hit_global_test test = new(env);
        return test;
      end
      "l1_replace_virt": begin
        tb_l1_replace_virt_test test = new(env);
        return test;
      end
      "fence_region": begin
        tb_fence_region_test test = new(env);
        return test;
      end
      "fence_walk_end": begin
        tb_fence_walk_end_test test = new(env);
        return test;
      end
      "fence_inner_page": begin
        tb_fence_inner_page_test test = new(env);
        return test;
      end
      "fence_fill_wait": begin
        tb_fence_fill_wait_test test = new(env);
        return test;
      end
      "fence_probe_guard": begin
        tb_fence_probe_guard_test test = new(env);
        return test;
      end
      "bank_storm": begin
        tb_bank_storm_test test = new(env);
        return test;
      end
      "global_bare": begin
        tb_global_bare_test test = new(env);
        return test;
      end
      "meet_core_order": begin
        tb_meet_core_order_test test = new(env);
        return test;
      end
      "meet_id_reuse": begin
        tb_meet_id_reuse_test test = new(env);
        return test;
      end
      "meet_address_answer": begin
        tb_meet_address_answer_test test = new(env);
        return test;
      end
      "meet_error_restart": begin
        tb_meet_error_restart_test test = new(env);
        return test;
      end
      "meet_reset_empty": begin
        tb_meet_reset_empty_test test = new(env);
        return test;
      end
      "meet_gvma_vs": begin
        tb_meet_gvma_vs_test test = new(env);
        return test;
      end
      "meet_vmid_roots": begin
        tb_meet_vmid_roots_test test = new(env);
        return test;
      end
      "meet_context_evict": begin
        tb_meet_context_evict_test test = new(env);
        return test;
      end
      "floor_park": begin
        tb_floor_park_test test = new(env);
        return test;
      end
      "floor_note_park": begin
        tb_floor_note_park_test test = new(env);
        return test;
      end
      "context_evict_stream": begin
        tb_context_evict_stream_test test = new(env);
        return test;
      end
      "fence_stall": begin
        tb_fence_stall_test test = new(env);
        return test;
      end
      "fence_stall_random": begin
        tb_fence_stall_random_test test = new(env);
        return test;
      end
      "fence_held": begin
        tb_fence_held_test test = new(env);
        return test;
      end
      "walk_fault_reads": begin
        tb_walk_fault_reads_test test = new(env);
        return test;
      end
      "walk_fault_order": begin
        tb_walk_fault_order_test test = new(env);
        return test;
      end
      "walk_fault_merge": begin
        tb_walk_fault_merge_test test = new(env);
        return test;
      end
      "walk_fill_kept": begin
        tb_walk_fill_kept_test test = new(env);
        return test;
      end
      "asid_fence_scope": begin
        tb_asid_fence_scope_test test = new(env);
        return test;
      end
      "global_path": begin
        tb_global_path_test test = new(env);
        return test;
      end
      "perm_mix": begin
        tb_perm_mix_test test = new(env);
        return test;
      end
      "hold_one_fence": begin
        tb_hold_one_fence_test test = new(env);
        return test;
      end
      "hold_fences": begin
        tb_hold_fences_test test = new(env);
        return test;
      end
      "walk_again_repeat": begin
        tb_walk_again_repeat_test test = new(env);
        return test;
      end
      "walk_again_replay": begin
        tb_walk_again_replay_test test = new(env);
        return test;
      end
      default: return create_rules_test(name, env);
    endcase
  endfunction

  function automatic void finish_run(bit completed, string name, longint unsigned seed);
    tb_arrays_report();
    tb_log::errors += tb_arrays_errors();
    if (tb_log::errors != 0 || !completed) begin
      $fatal(1, "TEST FAILED with %0d errors (test %s seed %0d)", tb_log::errors, name, seed);
    end
    $display("TEST PASSED");
    $finish;
  endfunction

endpackage
