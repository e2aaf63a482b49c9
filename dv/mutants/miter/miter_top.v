// Both sides start from reset and then take the same free inputs
module miter_top (
    input clk_i,
    input rst_ni
);

  reg first = 1'b1;

  always @(posedge clk_i) first <= 1'b0;

  always @* begin
    if (first) assume (!rst_ni);
  end

  // Every other input of the miter is left open and made free in each cycle
  unit_miter u_miter (
      .in_clk_i (clk_i),
      .in_rst_ni(rst_ni)
  );

endmodule
