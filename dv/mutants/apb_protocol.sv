// APB master rules assumed by proofs

module bvx_apb_protocol (
  input logic clk,
  input logic psel,
  input logic penable
);

  logic setup_before;

  // Access phase only right after a setup phase, since PREADY is always high
  always_ff @(posedge clk) setup_before <= psel && !penable;

  always_comb begin
    if (penable) assume (setup_before);
  end

endmodule

bind bvx_reg bvx_apb_protocol u_apb_protocol (
    .clk(clk),
    .psel(psel),
    .penable(penable)
);
