// Register block checker

module bvx_reg_checker
  import bvx_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic run,
  input logic ibm_init_done,
  input logic eoq_init_done,
  input logic psel,
  input logic penable,
  input logic pslverr
);

  // Free lists ready before traffic starts
  a_init_before_run :
  assert property (@(posedge clk) disable iff (!rst_n) run |-> ibm_init_done && eoq_init_done);

  // Refusal only during initialization
  a_error_only_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && !run);

  // Run never falls outside reset
  a_run_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) run |=> run);

endmodule

bind bvx_reg bvx_reg_checker u_reg_checker (
    .clk(clk),
    .rst_n(rst_n),
    .run(run),
    .ibm_init_done(ibm_init_done),
    .eoq_init_done(eoq_init_done),
    .psel(psel),
    .penable(penable),
    .pslverr(pslverr)
);
