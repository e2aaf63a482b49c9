// Both sides start from reset and then take the same free inputs. The plan starts only after
// a clear, as the load control sends it. The run flag and the zero-return flag, cut on both
// sides, are held here in one register each from the next value that both sides agree on.
module dma_unpack_top (
    input clk_i,
    input rst_ni,
    input plan_clear_i,
    input plan_start_i
);

  reg first = 1'b1;
  reg cleared = 1'b0;
  reg run_q = 1'b0;
  reg zero_q = 1'b0;
  wire run_d, zero_d;

  always @(posedge clk_i) begin
    first <= 1'b0;
    if (!rst_ni) cleared <= 1'b0;
    else if (plan_clear_i) cleared <= 1'b1;
    run_q <= rst_ni && run_d;
    zero_q <= rst_ni && zero_d;
  end

  always @* begin
    if (first) assume (!rst_ni);
    if (!cleared) assume (!plan_start_i);
  end

  // Every other input of the miter is left open and made free in each cycle
  unit_miter u_miter (
      .in_clk_i       (clk_i),
      .in_rst_ni      (rst_ni),
      .in_plan_clear_i(plan_clear_i),
      .in_plan_start_i(plan_start_i),
      .in_run_q       (rst_ni && run_q),
      .in_zero_return_q(rst_ni && zero_q),
      .gold_run_d0    (run_d),
      .gold_zero_d0   (zero_d)
  );

endmodule
