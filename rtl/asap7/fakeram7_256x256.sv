// Simulation model of the ASAP7 fakeram7_256x256 macro: one port, no write mask

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] mem_q[256];

  // The read port holds while the macro is idle. Its output during a write is
  // not given by the kit, so the model makes it unknown.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in) begin
      rd_out <= mem_q[addr_in];
    end
  end

`ifndef SYNTHESIS
  // Testbench backdoor
  function automatic void flip(input int unsigned addr, input int unsigned bit_idx);
    mem_q[addr][bit_idx] = ~mem_q[addr][bit_idx];
  endfunction
`endif

endmodule
