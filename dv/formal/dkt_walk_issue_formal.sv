module dkt_walk_issue_formal #(
  parameter  int WIDTH   = 4,
  localparam int INDEX_W = $clog2(WIDTH)
) (
  input logic clk_i,
  input logic rst_ni,

  input logic [  WIDTH-1:0] read_i,
  input logic [  WIDTH-1:0] poison_i,
  input logic [  WIDTH-1:0] restart_i,
  input logic               ready_i,
  input logic               answer_valid_i,
  input logic [INDEX_W-1:0] answer_index_i
);

  logic [WIDTH-1:0] want_d;
  logic [WIDTH-1:0] want_q;
  logic [WIDTH-1:0] wait_d;
  logic [WIDTH-1:0] wait_q;
  logic [WIDTH-1:0] poisoned_d;
  logic [WIDTH-1:0] poisoned_q;
  logic [WIDTH-1:0] cancel;
  logic [WIDTH-1:0] taken;
  logic [WIDTH-1:0][INDEX_W-1:0] id;
  logic valid;
  logic [INDEX_W-1:0] sent_id;
  logic sent;
  logic answer_valid;
  logic [WIDTH-1:0] answered;
  logic [WIDTH-1:0] open_q;

  // walker read flags as dkt_walk keeps them, with the step pipeline replaced by
  // read_i, which asks for a read only while the walker has none wanted or waiting
  for (genvar walker = 0; walker < WIDTH; walker++) begin : g_walker
    assign id[walker] = INDEX_W'(walker);
  end

  assign cancel = poisoned_q & want_q;
  assign want_d = (want_q & ~taken & ~cancel) | (read_i & ~want_q & ~wait_q & ~poisoned_q);
  assign wait_d = (wait_q & ~answered) | taken;
  assign poisoned_d = (poisoned_q & ~(restart_i & ~want_q & ~wait_q)) | poison_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_q     <= '0;
      wait_q     <= '0;
      poisoned_q <= '0;
    end else begin
      want_q     <= want_d;
      wait_q     <= wait_d;
      poisoned_q <= poisoned_d;
    end
  end

  dkt_walk_issue #(
    .WIDTH (WIDTH),
    .DATA_W(INDEX_W)
  ) u_issue (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_i         (want_q & ~poisoned_q),
    .data_i        (id),
    .taken_o       (taken),
    .valid_o       (valid),
    .ready_i       (ready_i),
    .data_o        (sent_id),
    .answer_valid_i(answer_valid),
    .answer_index_i(answer_index_i)
  );

  // memory that answers any open read, in any order
  assign sent = valid && ready_i;
  assign answer_valid = answer_valid_i && int'(answer_index_i) < WIDTH && open_q[answer_index_i];
  assign answered = answer_valid ? WIDTH'(1) << answer_index_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= (open_q & ~answered) | (sent ? WIDTH'(1) << sent_id : '0);
    end
  end

  // unit checks
  OneOpenPerRequester :
  assert property (@(posedge clk_i) !rst_ni || u_issue.sent_once);
  TakenOnlyWhenClosed :
  assert property (@(posedge clk_i) !rst_ni || u_issue.taken_once);
  EnvAnswerOnlyOpen :
  assert property (@(posedge clk_i) !rst_ni || u_issue.answer_open);

  // at the port
  // OneReadPerId is also in the unit, behind SYNTHESIS, which this proof defines
  OneReadPerId :
  assert property (@(posedge clk_i) !rst_ni || !sent || !open_q[sent_id]);
  SentIdInRange :
  assert property (@(posedge clk_i) !rst_ni || !valid || int'(sent_id) < WIDTH);
  TakenWanted :
  assert property (@(posedge clk_i) !rst_ni || (taken & (wait_q | ~want_q | poisoned_q)) == '0);
  AnswerAwaited :
  assert property (@(posedge clk_i) !rst_ni || (answered & ~wait_q) == '0);

`ifdef FORMAL
  ThreeOpen :
  cover property (@(posedge clk_i) rst_ni && $countones(open_q) == 3);
  SendAndTake :
  cover property (@(posedge clk_i) rst_ni && sent && taken != '0 && answer_valid);
  Cancelled :
  cover property (@(posedge clk_i) rst_ni && cancel != '0 && sent);
  PoisonedWhenTaken :
  cover property (@(posedge clk_i) rst_ni && (taken & poison_i) != '0);

  `include "dkt_formal_start.svh"
`endif

endmodule
