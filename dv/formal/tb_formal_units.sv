module tb_formal_units;

  localparam int SCHED_LANES = 4;
  localparam int SCHED_WALKERS = 4;
  localparam int SCHED_SLOTS = 16;
  localparam int ISSUE_WIDTH = 16;
  localparam int EPOCH_ENTRIES = 4;

  logic clk;
  logic rst_n;

  logic [SCHED_LANES-1:0] miss_valid;
  logic [SCHED_LANES-1:0][$clog2(SCHED_SLOTS)-1:0] miss_number;
  logic [SCHED_LANES-1:0] miss_vpn;
  logic [SCHED_LANES-1:0] miss_ctx;
  logic [SCHED_LANES-1:0] miss_force;
  dkt_pkg::vs_need_t [SCHED_SLOTS-1:0] slot_need;
  logic start_ready;
  logic [SCHED_WALKERS-1:0] attach_ok;
  logic [SCHED_WALKERS-1:0] release_walker;
  logic done_valid;
  logic [$clog2(SCHED_WALKERS)-1:0] done_walker;

  logic [ISSUE_WIDTH-1:0] read;
  logic [ISSUE_WIDTH-1:0] poison;
  logic [ISSUE_WIDTH-1:0] restart;
  logic issue_ready;
  logic answer_valid;
  logic [$clog2(ISSUE_WIDTH)-1:0] answer_index;

  logic note_valid;
  logic [$clog2(EPOCH_ENTRIES)-1:0] note_idx;
  logic [2:0] note_epoch;
  logic [EPOCH_ENTRIES-1:0] cand;
  logic apply;
  logic sweep_start;
  logic sweep_done;
  logic [$clog2(EPOCH_ENTRIES)-1:0] watch_idx;
  logic keep;
  logic drop;
  logic visit;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  dkt_wsched_formal #(
    .WALKERS        (SCHED_WALKERS),
    .PENDING_ENTRIES(4),
    .LANES          (SCHED_LANES),
    .SLOTS          (SCHED_SLOTS)
  ) u_wsched (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .miss_valid_i (miss_valid),
    .miss_number_i(miss_number),
    .miss_vpn_i   (miss_vpn),
    .miss_ctx_i   (miss_ctx),
    .miss_force_i (miss_force),
    .slot_need_i  (slot_need),
    .start_ready_i(start_ready),
    .attach_ok_i  (attach_ok),
    .release_i    (release_walker),
    .done_valid_i (done_valid),
    .done_walker_i(done_walker)
  );

  dkt_walk_issue_formal #(
    .WIDTH(ISSUE_WIDTH)
  ) u_walk_issue (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .read_i        (read),
    .poison_i      (poison),
    .restart_i     (restart),
    .ready_i       (issue_ready),
    .answer_valid_i(answer_valid),
    .answer_index_i(answer_index)
  );

  dkt_ctx_epochs_formal #(
    .ENTRIES   (EPOCH_ENTRIES),
    .EPOCH_BITS(3)
  ) u_ctx_epochs (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .note_valid_i (note_valid),
    .note_idx_i   (note_idx),
    .note_epoch_i (note_epoch),
    .cand_i       (cand),
    .apply_i      (apply),
    .sweep_start_i(sweep_start),
    .sweep_done_i (sweep_done),
    .watch_idx_i  (watch_idx),
    .keep_i       (keep),
    .drop_i       (drop),
    .visit_i      (visit)
  );

  // random stimulus, legal by construction in each wrapper, with reset now and then
  initial begin
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      @(negedge clk);
      rst_n = ($urandom_range(1999) != 0);
      miss_valid = SCHED_LANES'($urandom()) & SCHED_LANES'($urandom());
      miss_number = ($bits(miss_number))'($urandom());
      miss_vpn = SCHED_LANES'($urandom());
      miss_ctx = SCHED_LANES'($urandom()) & SCHED_LANES'($urandom());
      miss_force = SCHED_LANES'($urandom()) & SCHED_LANES'($urandom());
      for (int slot = 0; slot < SCHED_SLOTS; slot++) begin
        slot_need[slot] = dkt_pkg::vs_need_t'($urandom());
      end
      start_ready = ($urandom_range(3) != 0);
      attach_ok = ~(SCHED_WALKERS'($urandom()) & SCHED_WALKERS'($urandom()));
      release_walker = SCHED_WALKERS'($urandom());
      done_valid = ($urandom_range(2) == 0);
      done_walker = ($bits(done_walker))'($urandom());

      read = ISSUE_WIDTH'($urandom());
      poison = ISSUE_WIDTH'($urandom()) & ISSUE_WIDTH'($urandom()) & ISSUE_WIDTH'($urandom());
      restart = ISSUE_WIDTH'($urandom());
      issue_ready = ($urandom_range(2) != 0);
      answer_valid = ($urandom_range(1) == 0);
      answer_index = ($bits(answer_index))'($urandom());

      note_valid = ($urandom_range(1) == 0);
      note_idx = ($bits(note_idx))'($urandom());
      note_epoch = u_ctx_epochs.epoch[note_idx] - 3'(($urandom_range(3) == 0));
      cand = EPOCH_ENTRIES'($urandom()) & EPOCH_ENTRIES'($urandom());
      apply = ($urandom_range(1) == 0);
      sweep_start = ($urandom_range(7) == 0);
      sweep_done = ($urandom_range(15) == 0);
      watch_idx = ($bits(watch_idx))'($urandom());
      keep = ($urandom_range(1) == 0);
      drop = ($urandom_range(31) == 0);
      visit = ($urandom_range(7) == 0);
    end
  end

endmodule
