`timescale 1ps / 1ps

module tb_gate_cells;

  localparam int CYCLES = 100_000;
  localparam int START_CYCLES = 100;
  localparam int HALF_PS = 500;

  // Inputs change only at these offsets from a clock edge, and at most one input changes in a
  // time step. Zero-delay models race when an input changes in the same time step as the clock,
  // so the closest change is 1 ps before or after the edge, where both models have settled and
  // the order of events cannot matter.
  localparam int SLOTS = 7;
  localparam int MID_SLOT = 3;

  function automatic int slot_ps(int slot);
    case (slot)
      0, 1, 2:  return slot + 1;
      MID_SLOT: return HALF_PS / 2;
      default:  return HALF_PS - SLOTS + slot;
    endcase
  endfunction

  logic clk;
  logic d;
  logic reset_n;
  logic set_n;
  logic model_out;
  logic pdk_out;

  `DKT_CELL model (
    .D(d),
    .CLK(clk),
`ifdef DKT_ASYNC
    .RESETN(reset_n),
    .SETN(set_n),
`endif
`ifdef DKT_QN
    .QN(model_out)
`else
    .Q(model_out)
`endif
  );

  `DKT_PDK_CELL pdk (
    .D(d),
    .CLK(clk),
`ifdef DKT_ASYNC
    .RESETN(reset_n),
    .SETN(set_n),
`endif
`ifdef DKT_QN
    .QN(pdk_out)
`else
    .Q(pdk_out)
`endif
  );

  integer seed;
  int cycle;
  int compared;
  bit started;
  int captures;
  int asserts;
  int releases;
  int edge_releases;
  int both_low;

  function automatic int draw(int range);
    return $unsigned($random(seed)) % range;
  endfunction

  task automatic compare();
    if (!started && !$isunknown(model_out) && !$isunknown(pdk_out)) started = 1;
    if (started && model_out !== pdk_out) begin
      $display("ERROR cycle %0d at %0t ps: output %b, PDK %b (D %b CLK %b RESETN %b SETN %b)",
               cycle, $time, model_out, pdk_out, d, clk, reset_n, set_n);
      $finish;
    end
  endtask

  // Assert with a probability of 1/8 and release with 1/2, so each one is low about a fifth of
  // the time and both are low together now and then.
  task automatic toggle_async(inout logic level, input int slot);
    if (level && draw(8) == 0) begin
      level = 1'b0;
      asserts++;
    end else if (!level && draw(2) == 0) begin
      level = 1'b1;
      releases++;
      if (slot != MID_SLOT) edge_releases++;
    end
  endtask

  task automatic step(int slot);
    int pick;
    pick = draw(8);
    if (pick < 4) d = draw(2);
`ifdef DKT_ASYNC
    if (pick == 4 || pick == 5) toggle_async(reset_n, slot);
    if (pick >= 6) toggle_async(set_n, slot);
    if (!reset_n && !set_n) both_low++;
`endif
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    clk = 1'b0;
    d = 1'b0;
    reset_n = 1'b1;
    set_n = 1'b1;

    for (cycle = 0; compared < CYCLES; cycle++) begin
      if (cycle == START_CYCLES && !started) begin
        $display("ERROR outputs still unknown after %0d cycles (output %b, PDK %b)", START_CYCLES,
                 model_out, pdk_out);
        $finish;
      end
      if (started) compared++;

      for (int half = 0; half < 2; half++) begin
        compare();
        clk = ~clk;
        if (clk && reset_n && set_n) captures++;
        for (int slot = 0; slot < SLOTS; slot++) begin
          #(slot_ps(slot) - (slot == 0 ? 0 : slot_ps(slot - 1)));
          compare();
          step(slot);
        end
        #(HALF_PS - slot_ps(SLOTS - 1));
      end
    end
    compare();

    $display("%0d cycles compared after %0d of start-up", compared, cycle - compared);
`ifdef DKT_ASYNC
    $display("%0d rising edges with RESETN and SETN high, %0d assertions, %0d releases", captures,
             asserts, releases);
    $display("%0d releases within 3 ps of a clock edge, %0d slots with both low", edge_releases,
             both_low);
    if (edge_releases == 0 || both_low == 0) begin
      $display("ERROR no release near a clock edge or no time with both low");
      $finish;
    end
`endif
    $display("TEST PASSED");
    $finish;
  end

endmodule
