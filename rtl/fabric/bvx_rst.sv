// Restart handshake

module bvx_rst
  import bvx_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  config_t                              cfg,
         bvx_msg_if.sink                       restart_in,
         bvx_msg_if.source                     restart_out    [NUM_LINKS],
         bvx_reach_if.sprayer                  reach,
         bvx_peer_reset_if.manager             peer_reset_vca,
         bvx_peer_reset_if.manager             peer_reset_dsp,
         bvx_peer_reset_if.manager             peer_reset_ecs,
         bvx_peer_reset_if.manager             peer_reset_ero,
  output logic [NUM_ADAPTERS-1:0][RESTART_W-1:0] peer_number,
  output logic [NUM_ADAPTERS-1:0]              peer_recorded,
  output logic [RESTART_STATE_W-1:0]           peer_state,
  output rst_events_t                          events
);

  localparam int unsigned GROUP_SIZE = 16;
  localparam int unsigned GROUPS = NUM_ADAPTERS / GROUP_SIZE;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned MEMBER_W = $clog2(GROUP_SIZE);
  localparam int unsigned UNITS = 4;
  localparam int unsigned TIMER_W = 20;

  // Per-peer state
  logic          [NUM_ADAPTERS-1:0] complete;
  logic          [NUM_ADAPTERS-1:0] reset_pending;
  logic          [NUM_ADAPTERS-1:0] answer_due;
  logic          [NUM_ADAPTERS-1:0] request_due;
  logic          [NUM_ADAPTERS-1:0] resetting;
  logic          [NUM_ADAPTERS-1:0] busy;
  logic          [NUM_ADAPTERS-1:0] open;

  // Received message, of which the flow and reserved fields are not read
  logic                             in_valid;
  logic          [   ADAPTER_W-1:0] in_peer;
  /* verilator lint_off UNUSEDSIGNAL */
  restart_message_t                 in_message;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [   RESTART_W-1:0] in_difference;
  logic                             in_recorded;
  logic                             in_new;
  logic                             in_stale;
  logic                             in_completes;
  logic                             in_answer_due;

  // Refresh timer
  logic          [            15:0] refresh_count;
  logic                             refresh;

  // Message sender
  logic          [     GROUP_W-1:0] send_group;
  logic          [  GROUP_SIZE-1:0] send_candidates;
  logic          [  GROUP_SIZE-1:0] send_masked;
  logic          [  GROUP_SIZE-1:0] send_priority [GROUPS];
  logic                             send_found;
  logic          [    MEMBER_W-1:0] send_member;
  logic          [   ADAPTER_W-1:0] send_peer;
  logic                             load;
  logic                             held_valid;
  logic          [   ADAPTER_W-1:0] held_peer;
  logic                             held_answer;
  logic                             held_busy;
  logic          [   NUM_LINKS-1:0] reaching;
  logic          [   NUM_LINKS-1:0] eligible;
  logic          [   NUM_LINKS-1:0] out_ready_vector;
  logic          [   NUM_LINKS-1:0] out_valid_vector;
  logic          [   NUM_LINKS-1:0] pick;
  logic                             pick_found;
  logic                             send;
  logic                             drop;
  logic                             let_go;
  logic          [NUM_ADAPTERS-1:0] held_mask;
  logic          [NUM_ADAPTERS-1:0] due;
  peer_message_t                    out_message;
  restart_message_t                 out_fields;

  // Only the one-hot form of the link grant is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [   LINK_ID_W-1:0] pick_index;
  /* verilator lint_on UNUSEDSIGNAL */

  // Peer reset engine
  logic          [     GROUP_W-1:0] reset_group;
  logic          [  GROUP_SIZE-1:0] reset_candidates;
  logic                             reset_found;
  logic          [    MEMBER_W-1:0] reset_member;
  logic          [   ADAPTER_W-1:0] reset_peer_next;
  logic                             reset_start;
  logic                             reset_active;
  logic          [   ADAPTER_W-1:0] reset_peer;
  logic          [       UNITS-1:0] unit_done;
  logic          [       UNITS-1:0] done_seen;
  logic          [       UNITS-1:0] done_now;
  logic                             reset_finish;
  logic          [     TIMER_W-1:0] reset_timer;
  logic                             reset_timeout;
  logic          [       UNITS-1:0] late;
  logic          [       UNITS-1:0] requesting;

  // Take received restart messages, one per cycle
  assign restart_in.ready = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= restart_in.valid && cfg.restart_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (restart_in.valid) begin
      in_peer    <= restart_in.message.peer;
      in_message <= restart_message_t'(restart_in.message.message);
    end
  end

  // Classify the number against the record, half the range counting as new
  assign in_recorded   = peer_recorded[in_peer];
  assign in_difference = in_message.number - peer_number[in_peer];
  assign in_new        = !in_recorded || ((in_difference != '0) && !(in_difference > RESTART_W'(RESTART_HALF)));
  assign in_stale      = in_recorded && (in_difference > RESTART_W'(RESTART_HALF));
  assign in_completes  = !in_stale && in_message.held_valid && (in_message.held_number == cfg.restart_number);
  assign in_answer_due = !in_stale && !in_message.answer;

  // Time the refresh from the first enabled cycle
  always_ff @(posedge clk) begin
    if (!rst_n || !cfg.restart_enable) begin
      refresh_count <= '0;
    end else if (refresh_count == '0) begin
      refresh_count <= (cfg.restart_refresh == '0) ? '0 : cfg.restart_refresh - 1'b1;
    end else begin
      refresh_count <= refresh_count - 1'b1;
    end
  end

  assign refresh = cfg.restart_enable && (refresh_count == '0);

  // Mark the peer under reset
  always_comb begin
    resetting = '0;
    resetting[reset_peer] = reset_active;
  end

  assign busy = reset_pending | resetting;
  assign open = cfg.restart_enable ? (complete & ~busy) : '1;

  // Scan one group of sixteen peers per cycle for a message that is due, other than the one held
  always_comb begin
    held_mask = '0;
    held_mask[held_peer] = held_valid;
  end

  assign due = (answer_due | request_due) & ~busy & ~held_mask;
  assign send_candidates = due[send_group*GROUP_SIZE+:GROUP_SIZE];

  // Take the lowest candidate past the group's last choice, so a peer that is due at every
  // refresh cannot shut out the others
  assign send_masked = send_candidates & send_priority[send_group];

  always_comb begin
    send_found  = 1'b0;
    send_member = '0;
    for (int member = GROUP_SIZE - 1; member >= 0; member--) begin
      if (send_candidates[member]) begin
        send_found  = 1'b1;
        send_member = MEMBER_W'(member);
      end
    end
    for (int member = GROUP_SIZE - 1; member >= 0; member--) begin
      if (send_masked[member]) send_member = MEMBER_W'(member);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_priority <= '{default: '1};
    end else if (load) begin
      send_priority[send_group] <= ~((GROUP_SIZE'(1) << send_member) | ((GROUP_SIZE'(1) << send_member) - 1'b1));
    end
  end

  assign send_peer = {send_group, send_member};
  assign load = cfg.restart_enable && send_found && (!held_valid || send || drop || let_go);

  // Move on after every load too, so that a short refresh interval cannot starve later groups
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_group <= '0;
    end else if (!send_found || load) begin
      send_group <= send_group + 1'b1;
    end
  end

  // Hold one peer while a link that reaches it is chosen. The due bits stay set until the message
  // leaves, so a peer that becomes busy meanwhile is simply let go.
  assign held_busy = busy[held_peer] || !cfg.restart_enable;
  assign let_go = held_valid && held_busy;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_reach
    assign reaching[link]         = reach.usable[link] && reach.adapters[link][held_peer];
    assign out_ready_vector[link] = restart_out[link].ready;
  end

  assign eligible = reaching & out_ready_vector;

  bvx_rr_arbiter #(
      .N(NUM_LINKS)
  ) u_link_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(eligible),
      .advance(send),
      .grant(pick),
      .grant_index(pick_index),
      .grant_valid(pick_found)
  );

  // Drop a message that no link reaches, since the handshake repeats it
  assign send = held_valid && !held_busy && pick_found;
  assign drop = held_valid && !held_busy && (reaching == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (load) begin
      held_valid <= 1'b1;
    end else if (send || drop || let_go) begin
      held_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) held_peer <= send_peer;
  end

  assign held_answer = !request_due[held_peer];

  // Build the message from the record as it stands when it leaves
  always_comb begin
    out_fields             = '0;
    out_fields.msg_type    = MSG_RESTART;
    out_fields.number      = cfg.restart_number;
    out_fields.held_number = peer_recorded[held_peer] ? peer_number[held_peer] : '0;
    out_fields.held_valid  = peer_recorded[held_peer];
    out_fields.answer      = held_answer;
    out_message.peer       = held_peer;
    out_message.message    = message_t'(out_fields);
  end

  assign out_valid_vector = send ? pick : '0;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_out
    assign restart_out[link].valid   = out_valid_vector[link];
    assign restart_out[link].message = out_message;
  end

  // Update the per-peer records
  always_ff @(posedge clk) begin
    if (!rst_n || !cfg.restart_enable) begin
      peer_recorded <= '0;
      peer_number   <= '0;
      complete      <= '0;
      reset_pending <= '0;
      answer_due    <= '0;
      request_due   <= '0;
    end else begin
      if (refresh) request_due <= request_due | (cfg.active_adapters & ~complete);

      // A request also answers, and the refresh of the same cycle is served by it
      if (send || drop) begin
        answer_due[held_peer] <= 1'b0;
        if (!held_answer || drop) request_due[held_peer] <= 1'b0;
      end

      if (reset_start) reset_pending[reset_peer_next] <= 1'b0;

      if (in_valid && in_new) begin
        peer_recorded[in_peer] <= 1'b1;
        peer_number[in_peer]   <= in_message.number;
        complete[in_peer]      <= 1'b0;
        reset_pending[in_peer] <= 1'b1;
      end

      if (in_valid && in_completes) complete[in_peer] <= 1'b1;
      if (in_valid && in_answer_due) answer_due[in_peer] <= 1'b1;
    end
  end

  // Pick the next peer to reset from one group of sixteen per cycle
  assign reset_candidates = reset_pending[reset_group*GROUP_SIZE+:GROUP_SIZE];

  always_comb begin
    reset_found  = 1'b0;
    reset_member = '0;
    for (int member = GROUP_SIZE - 1; member >= 0; member--) begin
      if (reset_candidates[member]) begin
        reset_found  = 1'b1;
        reset_member = MEMBER_W'(member);
      end
    end
  end

  assign reset_peer_next = {reset_group, reset_member};
  assign reset_start = !reset_active && reset_found && cfg.restart_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_group <= '0;
    end else if (!reset_found) begin
      reset_group <= reset_group + 1'b1;
    end
  end

  // Request every unit until it reports done, and finish when all four have
  assign unit_done = {peer_reset_ero.done, peer_reset_ecs.done, peer_reset_dsp.done, peer_reset_vca.done};
  assign done_now = done_seen | (unit_done & ~done_seen & ~late & {UNITS{reset_active}});
  assign reset_finish = reset_active && (done_now == '1);

  // Give up on a reset that has run for the limit, so that a unit that never answers cannot
  // hold every later peer reset
  assign reset_timeout = reset_active && !reset_finish && (cfg.restart_limit != '0)
                         && (reset_timer >= {cfg.restart_limit, 4'd0});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_active <= 1'b0;
      reset_peer   <= '0;
      done_seen    <= '0;
      reset_timer  <= '0;
    end else if (reset_start) begin
      reset_active <= 1'b1;
      reset_peer   <= reset_peer_next;
      done_seen    <= '0;
      reset_timer  <= TIMER_W'(1);
    end else if (reset_finish || reset_timeout) begin
      reset_active <= 1'b0;
      done_seen    <= '0;
    end else begin
      done_seen <= done_now;
      if (reset_active && (reset_timer != '1)) reset_timer <= reset_timer + 1'b1;
    end
  end

  // A unit left behind by a timeout gets no request until its late done has come, because that
  // done would otherwise be taken for the next peer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late <= '0;
    end else begin
      late <= (late & ~unit_done) | ({UNITS{reset_timeout}} & ~done_now);
    end
  end

  assign requesting = {UNITS{reset_active}} & ~done_seen & ~late;

  assign peer_reset_vca.request = requesting[0];
  assign peer_reset_dsp.request = requesting[1];
  assign peer_reset_ecs.request = requesting[2];
  assign peer_reset_ero.request = requesting[3];
  assign peer_reset_vca.adapter = reset_peer;
  assign peer_reset_dsp.adapter = reset_peer;
  assign peer_reset_ecs.adapter = reset_peer;
  assign peer_reset_ero.adapter = reset_peer;
  assign peer_reset_vca.open    = open;
  assign peer_reset_dsp.open    = open;
  assign peer_reset_ecs.open    = open;
  assign peer_reset_ero.open    = open;

  // Show one peer to software, unregistered so that a read right after the selection sees it
  assign peer_state = {complete[cfg.restart_peer] && !busy[cfg.restart_peer], busy[cfg.restart_peer],
                       complete[cfg.restart_peer], peer_recorded[cfg.restart_peer],
                       peer_number[cfg.restart_peer]};

  // Events
  always_comb begin
    events                 = '0;
    events.restart_in      = in_valid;
    events.restart_new     = in_valid && in_new;
    events.restart_stale   = in_valid && in_stale;
    events.restart_out     = send;
    events.restart_timeout = reset_timeout;
    events.timeout_adapter = reset_peer;
  end

endmodule
