// restart hold and fence statuses inside the block, for the single-instance testbench
module tb_rules_hold_tap (
  input logic clk,
  input logic rst_n,
  input logic hold
);
  initial tb_rules_pkg::restart_hold = 1'b0;

  always @(posedge clk) tb_rules_pkg::restart_hold <= rst_n && hold;
endmodule

module tb_rules_park_tap (
  input logic clk,
  input logic rst_n,
  input logic status_valid,
  input logic blocked
);
  initial begin
    tb_rules_pkg::last_park = -1;
    tb_rules_pkg::cycle = 0;
  end

  always @(posedge clk) begin
    if (rst_n && status_valid && blocked) tb_rules_pkg::last_park <= tb_rules_pkg::cycle;
    tb_rules_pkg::cycle <= tb_rules_pkg::cycle + 1;
  end
endmodule

// the L2 finishes its oldest probe within 5 cycles of its arrival and each later one within 2 of
// the one before
module tb_rules_probe_tap (
  input logic clk,
  input logic rst_n,
  input logic probe_valid,
  input logic probe_done
);
  longint cycle;
  longint entry[$];
  longint deadline[$];
  longint latest;
  longint last_done;

  initial begin
    cycle = 0;
    latest = 0;
    last_done = 0;
  end

  function automatic void step();
    if (!rst_n) begin
      entry.delete();
      deadline.delete();
      return;
    end
    if (probe_done) begin
      if (deadline.size() == 0) tb_pkg::tb_log::error("l2 probe done with no probe outstanding");
      else begin
        if (cycle - deadline[0] > latest) latest = cycle - deadline[0];
        if (cycle > deadline[0])
          tb_pkg::tb_log::error($sformatf(
                                "l2 probe done in cycle %0d, %0d cycles after its deadline, %0d cycles after it reached the L2 and %0d after the done before it (%0d probes queued)",
                                cycle,
                                cycle - deadline[0],
                                cycle - entry[0],
                                cycle - last_done,
                                deadline.size()
                                ));
        void'(entry.pop_front());
        void'(deadline.pop_front());
        last_done = cycle;
        if (deadline.size() > 0 && deadline[0] < cycle + 2) deadline[0] = cycle + 2;
      end
    end
    if (probe_valid) begin
      entry.push_back(cycle);
      deadline.push_back(cycle + 5);
    end
  endfunction

  always @(posedge clk) begin
    step();
    cycle <= cycle + 1;
  end

  final $display("[rules] l2 probes: latest finish %0d cycles against the deadline", latest);
endmodule

bind dkt_sdn_relookup tb_rules_hold_tap u_tb_rules_hold_tap (
  .clk  (clk_i),
  .rst_n(rst_ni),
  .hold (restart_hold_o)
);

bind dkt_ctx tb_rules_park_tap u_tb_rules_park_tap (
  .clk         (clk_i),
  .rst_n       (rst_ni),
  .status_valid(fence_status_valid_o),
  .blocked     (fence_blocked_o)
);

bind dkt_l2 tb_rules_probe_tap u_tb_rules_probe_tap (
  .clk        (clk_i),
  .rst_n      (rst_ni),
  .probe_valid(va_probe_i.valid),
  .probe_done (probe_done_o)
);
