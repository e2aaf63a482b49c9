// Hsiao (72,64) SECDED decoder, one point

`include "mk_assert.svh"

module mk_secded_dec
  import mk_pkg::*;
(
    input  code_t  code_i,
    output point_t data_o,
    output logic   corrected_o,
    output logic   fatal_o
);

  localparam logic [EccWidth-1:0][PointWidth-1:0] HRow = HsiaoRows;

  localparam int unsigned BitIdxWidth = $clog2(PointWidth);

  function automatic logic [EccWidth-1:0] column(input logic [BitIdxWidth-1:0] index);
    for (int r = 0; r < EccWidth; r++) begin
      column[r] = HRow[r][index];
    end
  endfunction

  point_t                data;
  logic   [EccWidth-1:0] check;
  logic   [EccWidth-1:0] syndrome;
  point_t                data_flip;
  logic                  check_flip;

  assign data  = code_i[PointWidth-1:0];
  assign check = code_i[CodeWidth-1:PointWidth];

  // Syndrome
  always_comb begin
    for (int r = 0; r < EccWidth; r++) begin
      syndrome[r] = ^(data & HRow[r]) ^ check[r];
    end
  end

  // Locate and correct
  for (genvar j = 0; j < PointWidth; j++) begin : g_match
    assign data_flip[j] = (syndrome == column(BitIdxWidth'(j)));
  end

  assign check_flip  = $onehot(syndrome);
  assign data_o      = data ^ data_flip;
  assign corrected_o = (|data_flip) || check_flip;

  // Even weight is a double error. An odd weight that matches no column is
  // three or more flips, which we report the same way.
  assign fatal_o     = (|syndrome) && !corrected_o;

  // A column that is even, a unit vector or repeated breaks the locator
  function automatic logic columns_ok();
    for (int j = 0; j < PointWidth; j++) begin
      int weight;
      weight = $countones(column(BitIdxWidth'(j)));
      if (weight % 2 == 0 || weight < 3) begin
        return 1'b0;
      end
      for (int k = 0; k < j; k++) begin
        if (column(BitIdxWidth'(k)) == column(BitIdxWidth'(j))) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  `MK_ASSERT_INIT(ColumnsUsable, columns_ok())

endmodule
