// Hsiao (72,64) SECDED encoder, one point

`include "mk_assert.svh"

module mk_secded_enc
  import mk_pkg::*;
(
    input  point_t data_i,
    output code_t  code_o
);

  localparam logic [EccWidth-1:0][PointWidth-1:0] HRow = HsiaoRows;

  logic [EccWidth-1:0] check;

  always_comb begin
    for (int r = 0; r < EccWidth; r++) begin
      check[r] = ^(data_i & HRow[r]);
    end
  end

  assign code_o = {check, data_i};

  // Table sanity
  function automatic logic table_ok();
    logic [EccWidth-1:0] column[PointWidth];
    for (int j = 0; j < PointWidth; j++) begin
      for (int r = 0; r < EccWidth; r++) begin
        column[j][r] = HRow[r][j];
      end
      if ($countones(column[j]) % 2 == 0 || $countones(column[j]) < 3) begin
        return 1'b0;
      end
      for (int k = 0; k < j; k++) begin
        if (column[k] == column[j]) begin
          return 1'b0;
        end
      end
    end
    for (int r = 0; r < EccWidth; r++) begin
      if ($countones(HRow[r]) != 26) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  `MK_ASSERT_INIT(HsiaoTable, table_ok())

endmodule
