// Ports of mk_secded_dec alone, read in its place where the whole engine is
// compared with every unit as a black box

`include "mk_assert.svh"

(* blackbox *)
module mk_secded_dec
  import mk_pkg::*;
(
    input  code_t  code_i,
    output point_t data_o,
    output logic   corrected_o,
    output logic   fatal_o
);
endmodule
