// Source permit checker

module bvx_mcp_source_checker
  import bvx_pkg::*;
(
  input logic                                                          clk,
  input logic                                                          rst_n,
  input logic                                                          enable,
  input logic [NUM_CLASSES-1:0][PERMITS_PER_SOURCE-1:0]                held_active,
  input logic [NUM_CLASSES-1:0][PERMITS_PER_SOURCE-1:0][PERMIT_TAG_W-1:0] held_tag,
  input logic [NUM_CLASSES-1:0][PERMITS_PER_SOURCE-1:0]                held_unbound,
  input logic                                                          bind_valid,
  input logic [CLASS_W-1:0]                                            bind_class
);

  for (genvar tclass = 0; tclass < NUM_CLASSES; tclass++) begin : g_class
    // A permit is never held twice
    for (genvar first = 0; first < PERMITS_PER_SOURCE; first++) begin : g_first
      for (genvar second = first + 1; second < PERMITS_PER_SOURCE; second++) begin : g_second
        a_held_once :
        assert property (@(posedge clk) disable iff (!rst_n)
            held_active[tclass][first] && held_active[tclass][second]
            |-> held_tag[tclass][first] != held_tag[tclass][second]);
      end
    end

    // At most one unbound permit per class
    a_one_unbound :
    assert property (@(posedge clk) disable iff (!rst_n)
        $countones(held_unbound[tclass]) <= 1);
  end

  // The dispatcher binds only while it holds an unbound permit
  a_bind_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_valid && enable |-> held_unbound[bind_class] != '0);

endmodule

bind bvx_mcp_source bvx_mcp_source_checker u_mcp_source_checker (
    .clk(clk),
    .rst_n(rst_n),
    .enable(enable),
    .held_active(held_active),
    .held_tag(held_tag),
    .held_unbound(held_unbound),
    .bind_valid(permit.bind_valid),
    .bind_class(permit.bind_class)
);
