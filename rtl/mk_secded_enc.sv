// Hsiao (72,64) SECDED encoder, one point

`include "mk_assert.svh"

module mk_secded_enc
  import mk_pkg::*;
(
    input  point_t data_i,
    output code_t  code_o
);

  // Check bit r covers the data bits set in HRow[r]. Columns 0 to 55 are the
  // 56 weight-3 patterns in lexicographic order and columns 56 to 63 are the
  // eight rotations of 8'h1F, so every row has 26 ones. The decoder holds the
  // same table.
  localparam logic [EccWidth-1:0][PointWidth-1:0] HRow = '{
      64'hF8ED_348D_221A_4420,
      64'h7CDA_AA4A_9115_2210,
      64'h3EB6_5926_488C_9108,
      64'h1F71_C711_C443_8884,
      64'h8F0F_C0F0_3C20_7842,
      64'hC700_3FF0_03E0_07C1,
      64'hE300_000F_FFE0_003F,
      64'hF100_0000_001F_FFFF
  };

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
