package tb_tree_pkg;
  import dkt_pkg::*;
  import tb_pkg::*;

  // root 0 with children 1 and 2, instance 3 below 1
  localparam int NUM_INSTANCES = 4;
  localparam int NUM_LINKS = 3;
  localparam int ROOT_INSTANCE = 0;
  localparam int LINK_PARENT[NUM_LINKS] = '{0, 0, 1};
  localparam int LINK_PORT[NUM_LINKS] = '{0, 1, 0};
  localparam int LINK_CHILD[NUM_LINKS] = '{1, 2, 3};
  localparam logic [NUM_CHILDREN-1:0] CHILD_PRESENT[NUM_INSTANCES] = '{2'b11, 2'b01, 2'b00, 2'b00};

  // credit pulse bits of the two message classes
  localparam int CLASS_REQUEST = int'(SDN_CLASS_REQUEST);
  localparam int CLASS_RESPONSE = int'(SDN_CLASS_RESPONSE);

  // longest credit or flit delay of a link
  localparam int LINK_MAX_DELAY = 64;

  // A flit may wait for the flits of both classes that are due before it, at most SDN_CREDITS
  // of each, so a line that delivers it later has lost it.
  localparam int LINK_MAX_TRANSIT = LINK_MAX_DELAY + 2 * int'(SDN_CREDITS);

  `include "tb_tree_protocol.svh"
  `include "tb_tree_held_check.svh"
  `include "tb_tree_env.svh"
  `include "tb_tree_test.svh"
  `include "tb_tree_fence_tests.svh"
  `include "tb_tree_race_tests.svh"
  `include "tb_tree_stress_tests.svh"
  `include "tb_tree_meet_tests.svh"
  `include "tb_tree_stall_tests.svh"
  `include "tb_tree_link_tests.svh"
  `include "tb_tree_held_tests.svh"
  `include "tb_tree_hold_tests.svh"

  function automatic tb_tree_test create_tree_test(string name, tb_tree_env env);
    case (name)
      "tree_smoke": begin
        tb_tree_smoke_test test = new(env);
        return test;
      end
      "bcast_forms": begin
        tb_bcast_forms_test test = new(env);
        return test;
      end
      "bcast_random": begin
        tb_bcast_random_test test = new(env);
        return test;
      end
      "bcast_backpressure": begin
        tb_bcast_backpressure_test test = new(env);
        return test;
      end
      "bcast_walkers_busy": begin
        tb_bcast_walkers_busy_test test = new(env);
        return test;
      end
      "bcast_local_effect": begin
        tb_bcast_local_effect_test test = new(env);
        return test;
      end
      "bcast_fill_race": begin
        tb_bcast_fill_race_test test = new(env);
        return test;
      end
      "bcast_covered_response": begin
        tb_bcast_covered_response_test test = new(env);
        return test;
      end
      "restart_limit": begin
        tb_restart_limit_test test = new(env);
        return test;
      end
      "tree_reset": begin
        tb_tree_reset_test test = new(env);
        return test;
      end
      "bcast_flood": begin
        tb_bcast_flood_test test = new(env);
        return test;
      end
      "bcast_walk_mix": begin
        tb_bcast_walk_mix_test test = new(env);
        return test;
      end
      "bcast_apply_room": begin
        tb_bcast_apply_room_test test = new(env);
        return test;
      end
      "tree_meet_apply_local": begin
        tb_tree_meet_apply_local_test test = new(env);
        return test;
      end
      "bcast_stall": begin
        tb_bcast_stall_test test = new(env);
        return test;
      end
      "bcast_flit_delay": begin
        tb_bcast_flit_delay_test test = new(env);
        return test;
      end
      "bcast_flit_time": begin
        tb_bcast_flit_time_test test = new(env);
        return test;
      end
      "bcast_held": begin
        tb_bcast_held_test test = new(env);
        return test;
      end
      "hold_forced_walk": begin
        tb_hold_forced_walk_test test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
