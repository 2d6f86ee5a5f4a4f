// APB master rules assumed by proofs

module bvx_apb_protocol #(
  parameter int unsigned ADDRESS_W = 16
) (
  input logic                 clk,
  input logic                 psel,
  input logic                 penable,
  input logic [ADDRESS_W-1:0] paddr,
  input logic                 pwrite
);

  logic                 setup_before;
  logic [ADDRESS_W-1:0] setup_address;
  logic                 setup_write;

  // Remember each setup phase
  always_ff @(posedge clk) begin
    setup_before  <= psel && !penable;
    setup_address <= paddr;
    setup_write   <= pwrite;
  end

  // Access phase only right after a setup phase, since PREADY is always high, with select,
  // address and direction held from that setup phase
  always_comb begin
    if (penable) assume (setup_before && psel && (paddr == setup_address) && (pwrite == setup_write));
  end

endmodule

bind bvx_reg bvx_apb_protocol #(
    .ADDRESS_W($bits(paddr))
) u_apb_protocol (
    .clk(clk),
    .psel(psel),
    .penable(penable),
    .paddr(paddr),
    .pwrite(pwrite)
);
