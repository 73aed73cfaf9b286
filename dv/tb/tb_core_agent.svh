class tb_core_agent;
  int index;
  tb_random rng;
  tb_item queue[$];
  tb_item outstanding[NUM_REQ_IDS];
  tb_item current;
  int valid_percent;
  int ready_percent;

  // cycles in which this core held back a valid response
  longint port_stalls;

  // values driven this cycle
  logic req_valid;
  core_req_t req;
  logic resp_ready;

  function new(int core, tb_random source);
    index = core;
    rng = source;
    valid_percent = 100;
    ready_percent = 100;
    req_valid = 1'b0;
    req = '0;
    resp_ready = 1'b0;
    port_stalls = 0;
  endfunction

  function int in_flight();
    int count = 0;
    foreach (outstanding[i]) if (outstanding[i] != null) count++;
    return count;
  endfunction

  function bit idle();
    return queue.size() == 0 && current == null && in_flight() == 0;
  endfunction

  // requests in flight at reset are dropped unchecked
  function void drop_in_flight();
    foreach (outstanding[i]) outstanding[i] = null;
  endfunction

  function void drive();
    if (current == null && queue.size() > 0 && rng.percent(valid_percent)) begin
      int free_ids[$];
      foreach (outstanding[i]) if (outstanding[i] == null) free_ids.push_back(i);
      if (free_ids.size() > 0) begin
        current = queue.pop_front();
        current.req.id = REQ_ID_W'(free_ids[rng.below(free_ids.size())]);
        current.core = index;
      end
    end
    req_valid = current != null;
    req = current != null ? current.req : '0;
    resp_ready = rng.percent(ready_percent);
  endfunction
endclass
