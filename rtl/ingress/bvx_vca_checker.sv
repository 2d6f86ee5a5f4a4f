// VOQ credit accounting checker

module bvx_vca_checker
  import bvx_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input config_t                cfg,
  input logic                   running,
  input logic                   enqueue_valid,
  input logic                   done_valid,
  input logic [IQUEUE_W-1:0]    done_queue,
  input logic                   token_valid,
  input logic [IQUEUE_W-1:0]    token_queue,
  input logic [BALANCE_W-1:0]   token_budget,
  input logic                   topup_valid,
  input logic [IQUEUE_W-1:0]    topup_queue,
  input logic [BALANCE_W-1:0]   topup_bytes,
  input logic [ISLOT_W:0]       topup_cells,
  input logic                   token_valid_i3,
  input logic [IQUEUE_W-1:0]    token_queue_i3,
  input logic [TOTAL_W-1:BALANCE_W] token_balance_high,
  input logic                   token_flushed_i3,
  input logic                   token_return_i3,
  input logic                   status_fifo_push,
  input logic                   status_fifo_ready,
  input logic                   status_valid,
  input logic                   status_ready,
  input peer_message_t          status_message,
  input logic [NUM_IQUEUES-1:0] token_held,
  input logic                   enqueue_valid_s3,
  input logic [IQUEUE_W-1:0]    enqueue_queue_s3,
  input logic                   enqueue_push,
  input logic [TOTAL_W-1:0]     enqueue_balance,
  input logic                   done_valid_s3,
  input logic [IQUEUE_W-1:0]    done_queue_s3,
  input logic [TOTAL_W-1:0]     done_balance,
  input logic                   done_empty_s3,
  input logic                   done_backlog,
  input logic                   grant_valid_s3,
  input logic [IQUEUE_W-1:0]    grant_queue_s3,
  input logic                   grant_push,
  input logic [TOTAL_W-1:0]     grant_balance,
  input logic                   dequeue_valid_s3,
  input logic [IQUEUE_W-1:0]    dequeue_queue_s3,
  input logic                   restart_apply,
  input logic                   dequeue_charge_s3,
  input logic [TOTAL_W-1:0]     dequeue_total_s3,
  input logic [TOTAL_W-1:0]     finish_total_s3
);

  logic [NUM_IQUEUES-1:0] token_out;
  logic [NUM_IQUEUES-1:0] relaxed;
  logic                   restart_on_grant;
  logic                   charge_now;
  logic                   enqueue_relaxed;
  logic                   done_relaxed;
  logic                   grant_relaxed;

  // Balance within minus one maximum packet and the limit
  function automatic logic balance_bounded(logic [TOTAL_W-1:0] balance, logic [PKT_LEN_W-1:0] max_packet,
                                           logic [BALANCE_W-1:0] limit, logic overdrawn);
    logic signed [TOTAL_W:0] value;
    value = $signed({balance[TOTAL_W-1], balance});
    balance_bounded = (overdrawn || (value > -$signed({1'b0, TOTAL_W'(max_packet)})))
                      && (value <= $signed({1'b0, TOTAL_W'(limit)}));
  endfunction

  // Track tokens outside credit accounting from the ports alone
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_out <= '0;
    end else begin
      if (done_valid) token_out[done_queue] <= 1'b0;
      if (token_valid) token_out[token_queue] <= 1'b1;
    end
  end

  // A restart clears the balance under a service in flight, a flush charges dropped packets to
  // the balance, and a token with an unlimited budget can start packets without credit if the
  // flush ends, so the lower bound of that queue is relaxed. It is armed again once the queue has
  // no service left from that time (a done, or the token at home) and its balance is back in bounds.
  assign restart_on_grant = restart_apply;
  assign charge_now       = dequeue_valid_s3 && dequeue_charge_s3;

  assign enqueue_relaxed = relaxed[enqueue_queue_s3] || (restart_on_grant && grant_queue_s3 == enqueue_queue_s3)
                           || (charge_now && dequeue_queue_s3 == enqueue_queue_s3);
  assign done_relaxed    = relaxed[done_queue_s3] || (restart_on_grant && grant_queue_s3 == done_queue_s3)
                           || (charge_now && dequeue_queue_s3 == done_queue_s3);
  assign grant_relaxed   = relaxed[grant_queue_s3] || restart_on_grant
                           || (charge_now && dequeue_queue_s3 == grant_queue_s3);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      relaxed <= '0;
    end else begin
      if (done_valid_s3 && balance_bounded(done_balance, cfg.max_packet, cfg.vca_balance_limit, 1'b0)) begin
        relaxed[done_queue_s3] <= 1'b0;
      end
      if (enqueue_valid_s3 && token_held[enqueue_queue_s3]
          && balance_bounded(enqueue_balance, cfg.max_packet, cfg.vca_balance_limit, 1'b0)) begin
        relaxed[enqueue_queue_s3] <= 1'b0;
      end
      if (grant_valid_s3 && token_held[grant_queue_s3]
          && balance_bounded(grant_balance, cfg.max_packet, cfg.vca_balance_limit, 1'b0)) begin
        relaxed[grant_queue_s3] <= 1'b0;
      end
      if (restart_on_grant) relaxed[grant_queue_s3] <= 1'b1;
      if (charge_now) relaxed[dequeue_queue_s3] <= 1'b1;
      if (token_valid && !token_queue[IQUEUE_W-1] && token_budget == '1) relaxed[token_queue] <= 1'b1;
    end
  end

  // Nothing moves before initialization ends
  a_enqueue_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) enqueue_valid |-> running);

  a_done_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> running);

  // One token per queue, in one place
  a_token_once :
  assert property (@(posedge clk) disable iff (!rst_n) token_valid |-> !token_out[token_queue]);

  a_done_for_token_out :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> token_out[done_queue]);

  // Top-ups go only to unicast queues and carry credit. The service may have ended just before, in
  // which case the engine drops the top-up.
  a_topup_unicast :
  assert property (@(posedge clk) disable iff (!rst_n)
      topup_valid |-> !topup_queue[IQUEUE_W-1] && (topup_bytes != '0 || topup_cells != '0));

  a_token_not_both :
  assert property (@(posedge clk) disable iff (!rst_n) token_valid && done_valid |-> token_queue != done_queue);

  a_push_from_held_enqueue :
  assert property (@(posedge clk) disable iff (!rst_n) enqueue_push |-> token_held[enqueue_queue_s3]);

  a_push_from_held_grant :
  assert property (@(posedge clk) disable iff (!rst_n) grant_push |-> token_held[grant_queue_s3]);

  a_done_token_away :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid_s3 |-> !token_held[done_queue_s3]);

  // A packet starts only while its token is away
  a_start_token_away :
  assert property (@(posedge clk) disable iff (!rst_n)
      dequeue_valid_s3 && !dequeue_charge_s3 |-> !token_held[dequeue_queue_s3]);

  // A flush charge goes only to a queue at rest
  a_charge_token_home :
  assert property (@(posedge clk) disable iff (!rst_n)
      dequeue_valid_s3 && dequeue_charge_s3 |-> token_held[dequeue_queue_s3]);

  a_single_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      enqueue_push && grant_push |-> enqueue_queue_s3 != grant_queue_s3);

  // Unicast budget is a positive balance
  a_budget_positive :
  assert property (@(posedge clk) disable iff (!rst_n)
      token_valid && !token_queue[IQUEUE_W-1] |-> token_budget != '0
                                                  && (token_budget <= cfg.vca_balance_limit || token_budget == '1));

  // The buffer manager and the queued totals agree on an empty queue
  a_done_empty_agrees :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid_s3 |-> done_empty_s3 == !done_backlog);

  // Budget fits the token and the message buffer never overflows. Only a token that leaves with its
  // balance as budget is checked, because a flushed queue gets an unlimited budget while its dropped
  // packets take its balance below zero, and a returned token carries none.
  a_budget_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      token_valid_i3 && !token_queue_i3[IQUEUE_W-1] && !token_flushed_i3 && !token_return_i3
      |-> token_balance_high == '0);

  a_status_room :
  assert property (@(posedge clk) disable iff (!rst_n) status_fifo_push |-> status_fifo_ready);

  // Granted minus consumed stays bounded
  a_balance_enqueue :
  assert property (@(posedge clk) disable iff (!rst_n)
      enqueue_valid_s3 && !enqueue_queue_s3[IQUEUE_W-1]
      |-> balance_bounded(
    enqueue_balance, cfg.max_packet, cfg.vca_balance_limit, enqueue_relaxed
  ));

  a_balance_done :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid_s3 && !done_queue_s3[IQUEUE_W-1] |-> balance_bounded(
    done_balance, cfg.max_packet, cfg.vca_balance_limit, done_relaxed
  ));

  a_balance_grant :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid_s3 |-> balance_bounded(
    grant_balance, cfg.max_packet, cfg.vca_balance_limit, grant_relaxed
  ));

  // A packet ends only after it started, and flow status never reports more sent than queued
  a_finished_within_dequeued :
  assert property (@(posedge clk) disable iff (!rst_n)
      dequeue_valid_s3 |-> !total_ahead(finish_total_s3, dequeue_total_s3));

  a_status_sent_within_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_valid |-> !total_ahead(status_message.message.total2, status_message.message.total0));

  // Flow status handshake
  bvx_handshake_checker #(
    .WIDTH($bits(peer_message_t))
  ) u_status_handshake (
    .clk(clk),
    .rst_n(rst_n),
    .valid(status_valid),
    .ready(status_ready),
    .payload(status_message)
  );

endmodule

bind bvx_vca bvx_vca_checker u_vca_checker (
  .clk(clk),
  .rst_n(rst_n),
  .cfg(cfg),
  .running(running),
  .enqueue_valid(enqueue.valid),
  .done_valid(service_done.valid),
  .done_queue(service_done.queue_id),
  .token_valid(token.valid),
  .token_queue(token.queue_id),
  .token_budget(token.budget),
  .topup_valid(topup.valid),
  .topup_queue(topup.queue_id),
  .topup_bytes(topup.bytes),
  .topup_cells(topup.cells),
  .token_valid_i3(token_valid_i3),
  .token_queue_i3(token_queue_i3),
  .token_balance_high(token_balance_i3[TOTAL_W-1:BALANCE_W]),
  .token_flushed_i3(token_flushed_i3),
  .token_return_i3(token_return_i3),
  .status_fifo_push(status_valid_i3),
  .status_fifo_ready(status_fifo_ready),
  .status_valid(status_out.valid),
  .status_ready(status_out.ready),
  .status_message(status_out.message),
  .token_held(token_held),
  .enqueue_valid_s3(enqueue_valid_s3),
  .enqueue_queue_s3(enqueue_queue_s3),
  .enqueue_push(enqueue_push),
  .enqueue_balance(enqueue_balance),
  .done_valid_s3(done_valid_s3),
  .done_queue_s3(done_queue_s3),
  .done_balance(done_balance),
  .done_empty_s3(done_empty_s3),
  .done_backlog(done_backlog),
  .grant_valid_s3(grant_valid_s3),
  .grant_queue_s3(grant_queue_s3),
  .grant_push(grant_push),
  .grant_balance(grant_balance),
  .dequeue_valid_s3(dequeue_valid_s3),
  .dequeue_queue_s3(dequeue_queue_s3),
  .restart_apply(restart_apply),
  .dequeue_charge_s3(dequeue_charge_s3),
  .dequeue_total_s3(dequeue_total_s3),
  .finish_total_s3(finish_total_s3)
);
