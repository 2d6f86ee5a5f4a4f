// Home pool checker

module bvx_mcp_home_checker
  import bvx_pkg::*;
#(
  parameter int unsigned PERMITS = 15
) (
  input logic                                      clk,
  input logic                                      rst_n,
  input logic                                      home_here,
  input logic [PERMIT_POOL_W-1:0]                  pool,
  input logic [PERMITS-1:0]                        pool_mask,
  input logic [NUM_CLASSES-1:0][PERMITS-1:0]       permit_out,
  input logic [NUM_CLASSES-1:0][PERMIT_POOL_W-1:0] free_count,
  input logic                                      commit,
  input logic [CLASS_W-1:0]                        pick_class,
  input logic [PERMIT_ID_W-1:0]                    pick_number,
  input logic                                      give_room,
  input logic                                      reset_wait
);

  for (genvar tclass = 0; tclass < NUM_CLASSES; tclass++) begin : g_class
    // Free count never above the pool, once a new pool size has reached the count
    a_free_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && $past(rst_n, 2) && $stable(pool) && $past($stable(pool)) |-> free_count[tclass] <= pool);

    // Only numbers below the pool size go out
    a_out_in_pool :
    assert property (@(posedge clk) disable iff (!rst_n)
        (permit_out[tclass] & ~pool_mask) == '0);
  end

  // A permit is never given while it is out
  a_give_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> !permit_out[pick_class][pick_number] && pool_mask[pick_number]);

  // Nothing is given during the reset wait or to a full queue
  a_give_room :
  assert property (@(posedge clk) disable iff (!rst_n) commit && home_here |-> give_room);

  a_give_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(rst_n, 2) && commit && home_here |-> !$past(reset_wait, 2));

endmodule

bind bvx_mcp_home bvx_mcp_home_checker #(
    .PERMITS(PERMITS)
) u_mcp_home_checker (
    .clk(clk),
    .rst_n(rst_n),
    .home_here(home_here),
    .pool(cfg.mc_permit_pool),
    .pool_mask(pool_mask),
    .permit_out(permit_out),
    .free_count(free_count),
    .commit(commit),
    .pick_class(pick_class),
    .pick_number(pick_number),
    .give_room(give_room),
    .reset_wait(reset_wait)
);
