logic started_q = 1'b0;

always_ff @(posedge clk_i) begin
  started_q <= 1'b1;
end

StartInReset :
assume property (@(posedge clk_i) started_q || !rst_ni);
