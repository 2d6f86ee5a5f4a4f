// One-port RAM collision checker

module bvx_ram_1p_checker (
  input logic clk,
  input logic write,
  input logic read
);

  // A one-port macro takes a read or a write in a cycle, never both
  a_one_access :
  assert property (@(posedge clk) !(write && read));

endmodule

bind bvx_ram_1p bvx_ram_1p_checker u_ram_1p_checker (
    .clk(clk),
    .write(write),
    .read(read)
);
