// The step plan at the MaxLogN of every build, side by side

`include "mk_assert.svh"

module mk_fstep_plan_sizes
  import mk_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  job_t      job_i,
    input  logic      start_i,
    input  logic      advance_i,
    output step_job_t default_step_o,
    output logic      default_last_o,
    output step_job_t layout_step_o,
    output logic      layout_last_o
);

  mk_fstep_plan #(
      .MaxLogN(16)
  ) u_default (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .job_i    (job_i),
      .start_i  (start_i),
      .advance_i(advance_i),
      .step_o   (default_step_o),
      .last_o   (default_last_o)
  );

  mk_fstep_plan #(
      .MaxLogN(12)
  ) u_layout (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .job_i    (job_i),
      .start_i  (start_i),
      .advance_i(advance_i),
      .step_o   (layout_step_o),
      .last_o   (layout_last_o)
  );

endmodule
