class tb_axi_slave;
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint due;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0] resp;
  } read_t;

  tb_random rng;
  read_t waiting[$];
  bit busy[NUM_WALKERS];
  int outstanding;

  // settings
  int ar_ready_percent;
  int r_valid_percent;
  int latency_min;
  int latency_max;
  int stall_max;

  // values driven this cycle
  logic ar_ready;
  logic r_valid;
  axi_r_t r;

  int ar_low_run;
  int r_hold_run;
  int r_ready_low_run;

  // counters
  longint reads;
  longint id_reads[NUM_WALKERS];
  longint error_replies;

  function new(tb_random source);
    rng = source;
    ar_ready_percent = 100;
    r_valid_percent = 100;
    latency_min = 1;
    latency_max = 1;
    stall_max = 4;
    reads = 0;
    error_replies = 0;
    foreach (id_reads[i]) id_reads[i] = 0;
    flush();
  endfunction

  // memory shares the reset and drops its reads
  function void flush();
    waiting.delete();
    foreach (busy[i]) busy[i] = 1'b0;
    outstanding = 0;
    ar_ready = 1'b0;
    r_valid = 1'b0;
    r = '0;
    ar_low_run = 0;
    r_hold_run = 0;
    r_ready_low_run = 0;
  endfunction

  // longest time from a read's address to its data
  function int response_bound();
    return stall_max + latency_max + NUM_WALKERS * (stall_max + 1);
  endfunction

  function void drive(longint cycle, logic in_reset);
    if (in_reset) begin
      ar_ready = 1'b0;
      r_valid  = 1'b0;
      return;
    end
    ar_ready   = ar_low_run >= stall_max ? 1'b1 : rng.percent(ar_ready_percent);
    ar_low_run = ar_ready ? 0 : ar_low_run + 1;

    if (!r_valid) begin
      int due[$];
      foreach (waiting[i]) if (waiting[i].due <= cycle) due.push_back(i);
      if (due.size() > 0) begin
        if (r_hold_run >= stall_max || rng.percent(r_valid_percent)) begin
          int pick = due[rng.below(due.size())];
          r = '0;
          r.id = waiting[pick].id;
          r.data = waiting[pick].data;
          r.resp = waiting[pick].resp;
          r.last = 1'b1;
          r_valid = 1'b1;
          waiting.delete(pick);
          r_hold_run = 0;
        end else begin
          r_hold_run++;
        end
      end
    end
  endfunction

  function void sample (longint cycle, logic ar_valid, axi_ar_t ar, logic r_ready);
    if (outstanding > 0 && !r_ready) begin
      r_ready_low_run++;
      if (r_ready_low_run == 5)
        tb_log::error($sformatf(
                      "axi_r_ready_o low for 5 cycles with %0d reads outstanding", outstanding));
    end else begin
      r_ready_low_run = 0;
    end

    if (r_valid && r_ready) begin
      busy[r.id] = 1'b0;
      outstanding--;
      r_valid = 1'b0;
    end

    if (ar_valid && ar_ready) begin
      longint data;
      int resp;
      read_t read;
      if (ar.len != 8'd0 || ar.size != 3'd3 || ar.burst != 2'b01 || ar.prot != 3'b001 ||
          ar.cache != 4'b0011 || ar.addr[2:0] != 3'd0)
        tb_log::error($sformatf(
                      "ar id %0d addr %h len %0d size %0d burst %0d prot %b cache %b is not a single aligned 8-byte read",
                      ar.id,
                      ar.addr,
                      ar.len,
                      ar.size,
                      ar.burst,
                      ar.prot,
                      ar.cache
                      ));
      if (busy[ar.id])
        tb_log::error($sformatf("ar id %0d issued while a read with that id is outstanding", ar.id
                      ));
      resp = dkt_dpi_read(longint'(ar.addr), data);
      read.id = ar.id;
      read.due = cycle + longint'(rng.range(latency_min, latency_max));
      read.data = data;
      read.resp = resp[1:0];

      // exokay also delivers the entry, and error data must be ignored
      if (resp == 0 && rng.percent(10)) read.resp = AXI_RESP_EXOKAY;
      if (resp != 0) read.data = rng.next();
      waiting.push_back(read);
      busy[ar.id] = 1'b1;
      outstanding++;
      reads++;
      id_reads[ar.id]++;
      if (resp != 0) error_replies++;
    end
  endfunction
endclass
