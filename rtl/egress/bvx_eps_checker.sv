// Port scheduler checker

module bvx_eps_checker
  import bvx_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic                   tvalid,
  input logic                   tready,
  input logic [     HOST_W-1:0] tdata,
  input logic [ HOST_BYTES-1:0] tkeep,
  input logic                   tlast,
  input logic [     LANE_W-1:0] tdest,
  input logic [ HTX_USER_W-1:0] tuser,
  input logic                   pop,
  input logic [   EQUEUE_W-1:0] pop_queue,
  input logic [NUM_EQUEUES-1:0] nonempty,
  input logic [    PAUSE_W-1:0] pause,
  input logic                   return_valid,
  input logic [   EQUEUE_W-1:0] return_queue,
  input logic                   output_push,
  input logic                   output_ready,
  input logic [  NUM_LANES-1:0] issue,
  input logic [  NUM_LANES-1:0] beat_allowed,
  input logic [  NUM_LANES-1:0] pop_request,
  input logic [  NUM_LANES-1:0] pop_grant,
  input logic [  NUM_LANES-1:0] skip_request,
  input logic [  NUM_LANES-1:0] skip_grant,
  input logic [  NUM_LANES-1:0] third_request,
  input logic [  NUM_LANES-1:0] third_grant,
  input logic                   first_free_push,
  input logic                   first_free_ready,
  input logic                   second_free_push,
  input logic                   second_free_ready
);

  logic [NUM_LANES-1:0]                 in_packet;
  logic [NUM_LANES-1:0][HTX_USER_W-1:0] packet_user;

  // Track the open packet of every port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet   <= '0;
      packet_user <= '0;
    end else if (tvalid && tready) begin
      in_packet[tdest]   <= !tlast;
      packet_user[tdest] <= tuser;
    end
  end

  // Beat held until taken
  bvx_handshake_checker #(
    .WIDTH(HOST_W + HOST_BYTES + 1 + LANE_W + HTX_USER_W)
  ) u_host_handshake (
    .clk(clk),
    .rst_n(rst_n),
    .valid(tvalid),
    .ready(tready),
    .payload({tdata, tkeep, tlast, tdest, tuser})
  );

  // Byte enables full except a contiguous prefix on the last beat
  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tlast |-> tkeep == '1);

  a_keep_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && tlast |-> tkeep[0] && ((tkeep & (tkeep + 1'b1)) == '0));

  // Sideband constant over a packet
  a_user_constant :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && in_packet[tdest] |-> tuser == packet_user[tdest]);

  // Pops only from waiting, unpaused queues
  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> nonempty[pop_queue]);

  a_pop_not_paused :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !pause[pop_queue]);

  // Hand back only paused queues, never while popping them
  a_return_paused :
  assert property (@(posedge clk) disable iff (!rst_n) return_valid |-> pause[return_queue]);

  a_return_not_popped :
  assert property (@(posedge clk) disable iff (!rst_n) return_valid && pop |-> pop_queue != return_queue);

  // Room for every beat and free in flight
  a_output_room :
  assert property (@(posedge clk) disable iff (!rst_n) output_push |-> output_ready);

  a_first_free_room :
  assert property (@(posedge clk) disable iff (!rst_n) first_free_push |-> first_free_ready);

  a_second_free_room :
  assert property (@(posedge clk) disable iff (!rst_n) second_free_push |-> second_free_ready);

  // One beat per cycle
  a_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issue));

  // One pop and one read of each link table per cycle
  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pop_grant));

  a_one_skip_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(skip_grant));

  a_one_third_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(third_grant));

  // Grants only to requesting contexts
  a_grants_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((issue & ~beat_allowed) | (pop_grant & ~pop_request) | (skip_grant & ~skip_request) |
       (third_grant & ~third_request)) == '0);

endmodule

bind bvx_eps bvx_eps_checker u_eps_checker (
  .clk(clk),
  .rst_n(rst_n),
  .tvalid(tvalid),
  .tready(tready),
  .tdata(tdata),
  .tkeep(tkeep),
  .tlast(tlast),
  .tdest(tdest),
  .tuser(tuser),
  .pop(queues.pop_valid),
  .pop_queue(queues.pop_queue),
  .nonempty(queues.nonempty),
  .pause(pause_live),
  .return_valid(queues.return_valid),
  .return_queue(queues.return_queue),

  .output_push(output_push),
  .output_ready(output_count != OUTPUT_COUNT_W'(OUTPUT_DEPTH)),
  .issue(issue),
  .beat_allowed(beat_allowed),
  .pop_request(pop_request),
  .pop_grant(pop_grant),
  .skip_request(skip_request),
  .skip_grant(skip_grant),
  .third_request(third_request),
  .third_grant(third_grant),
  .first_free_push(beat_any && free_first[beat_port]),
  .first_free_ready(first_free_ready),
  .second_free_push(beat_any && free_second[beat_port]),
  .second_free_ready(second_free_ready)
);
