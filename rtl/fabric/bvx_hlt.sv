// Link and plane health monitor

module bvx_hlt
  import bvx_pkg::*;
(
  input  logic                      clk,
  input  logic                      rst_n,
  input  config_t                   cfg,
         bvx_link_health_if.monitor link  [NUM_LINKS],
         bvx_reach_if.monitor       reach,
  output hlt_events_t               events,
  output hlt_status_t               status
);

  localparam int unsigned TIMER_W = 20;
  localparam int unsigned ERROR_COUNT_W = 8;

  // The sprayer and the control lanes can hand a link one more cell or message in the cycle
  // before they see the mask fall, so a draining link must read empty this many cycles in a row
  localparam int unsigned DRAIN_SETTLE = 2;
  localparam int unsigned SETTLE_W = $clog2(DRAIN_SETTLE + 1);

  typedef enum logic [2:0] {
    LINK_DOWN  = 3'd0,
    LINK_WAIT  = 3'd1,
    LINK_HOLD  = 3'd2,
    LINK_UP    = 3'd3,
    LINK_DRAIN = 3'd4
  } link_state_e;

  link_state_e                                   state        [NUM_LINKS];
  logic        [NUM_LINKS-1:0]                   lock;
  logic        [NUM_LINKS-1:0]                   reach_seen;
  logic        [NUM_LINKS-1:0]                   link_error;
  logic        [NUM_LINKS-1:0]                   peer_xoff;
  logic        [NUM_LINKS-1:0]                   tx_empty;
  logic        [NUM_LINKS-1:0]                   enabled;
  logic        [NUM_LINKS-1:0]                   up;
  logic        [NUM_LINKS-1:0]                   in_service;
  logic        [NUM_LINKS-1:0]                   fault;
  logic        [NUM_LINKS-1:0]                   usable_next;
  logic        [NUM_LINKS-1:0]                   went_down;
  logic        [NUM_LINKS-1:0]                   came_up;
  logic        [NUM_LINKS-1:0][NUM_ADAPTERS-1:0] table_entry;
  logic        [NUM_LINKS-1:0][NUM_ADAPTERS-1:0] reach_bitmap;
  logic        [NUM_ADAPTERS-1:0]                reachable_next;
  logic        [  TIMER_W-1:0]                   hold_count   [NUM_LINKS];
  logic        [  TIMER_W-1:0]                   reach_age    [NUM_LINKS];
  logic        [  TIMER_W-1:0]                   window_left;
  logic                                          window_end;
  logic        [NUM_LINKS-1:0]                   rate_fault;

  // Count down the error window shared by every link
  assign window_end = (window_left == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_left <= '0;
    end else if (window_end) begin
      window_left <= (cfg.hlt_error_window == '0) ? '0 : cfg.hlt_error_window - 1'b1;
    end else begin
      window_left <= window_left - 1'b1;
    end
  end

  for (genvar index = 0; index < NUM_LINKS; index++) begin : g_link
    logic                     reach_expired;
    logic                     hold_done;
    logic [ERROR_COUNT_W-1:0] error_count;
    logic [     SETTLE_W-1:0] empty_cycles;

    // Gather link reports
    assign lock[index] = link[index].block_lock;
    assign reach_seen[index] = link[index].reach_valid;
    assign reach_bitmap[index] = link[index].reach_adapters;
    assign link_error[index] = link[index].hec_error || link[index].crc_error;
    assign peer_xoff[index] = link[index].peer_xoff;
    assign tx_empty[index] = link[index].tx_empty;
    assign enabled[index] = cfg.link_enable[index] && cfg.plane_enable[index/LINKS_PER_PLANE];

    assign up[index] = (state[index] == LINK_UP);
    assign in_service[index] = up[index] || (state[index] == LINK_DRAIN);

    // A zero timeout leaves reachability refresh unchecked, and a reach cell in the last cycle is in time
    assign reach_expired = (cfg.hlt_reach_timeout != '0) && (reach_age[index] >= cfg.hlt_reach_timeout)
                           && !reach_seen[index] && (in_service[index] || (state[index] == LINK_HOLD));

    // Count errors of a link in service in the current window
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        error_count <= '0;
      end else if (!in_service[index] || window_end) begin
        error_count <= '0;
      end else if (link_error[index] && (error_count != '1)) begin
        error_count <= error_count + 1'b1;
      end
    end

    // The error that reaches the threshold takes the link out at once
    assign rate_fault[index] = in_service[index] && link_error[index] && (cfg.hlt_error_threshold != '0)
                               && ({1'b0, error_count} + 1'b1 >= {1'b0, cfg.hlt_error_threshold});

    assign fault[index] = !lock[index] || (in_service[index] && (reach_expired || rate_fault[index]));
    assign hold_done = (hold_count[index] >= cfg.hlt_return_hold);

    // Step the link state
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state[index]      <= LINK_DOWN;
        hold_count[index] <= '0;
        empty_cycles      <= '0;
      end else if (fault[index]) begin
        state[index] <= LINK_DOWN;
      end else begin
        case (state[index])
          LINK_DOWN: state[index] <= LINK_WAIT;
          LINK_WAIT: begin
            hold_count[index] <= '0;
            if (reach_seen[index]) state[index] <= LINK_HOLD;
          end
          LINK_HOLD: begin
            if (reach_expired) begin
              state[index] <= LINK_WAIT;
            end else if (link_error[index]) begin
              hold_count[index] <= '0;
            end else if (!hold_done) begin
              hold_count[index] <= hold_count[index] + 1'b1;
            end else if (enabled[index]) begin
              state[index] <= LINK_UP;
            end
          end
          LINK_UP: begin
            empty_cycles <= '0;
            if (!enabled[index]) state[index] <= LINK_DRAIN;
          end
          LINK_DRAIN: begin
            if (enabled[index]) begin
              state[index] <= LINK_UP;
            end else if (!tx_empty[index]) begin
              empty_cycles <= '0;
            end else if (32'(empty_cycles) + 1 < DRAIN_SETTLE) begin
              empty_cycles <= empty_cycles + 1'b1;
            end else begin
              state[index]      <= LINK_HOLD;
              hold_count[index] <= '0;
            end
          end
          default: state[index] <= LINK_DOWN;
        endcase
      end
    end

    // Age reachability since the last reach cell
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        reach_age[index] <= '0;
      end else if (reach_seen[index] || (state[index] == LINK_DOWN) || (state[index] == LINK_WAIT)) begin
        reach_age[index] <= '0;
      end else if (reach_age[index] != '1) begin
        reach_age[index] <= reach_age[index] + 1'b1;
      end
    end

    // Keep the latest reachability of each link until it ages out or the link goes down
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        table_entry[index] <= '0;
      end else if (fault[index] || reach_expired || (state[index] == LINK_DOWN)) begin
        table_entry[index] <= '0;
      end else if (reach_seen[index]) begin
        table_entry[index] <= reach_bitmap[index];
      end
    end

    assign went_down[index] = in_service[index] && fault[index];
    assign came_up[index] = (state[index] == LINK_HOLD) && !fault[index] && !reach_expired
                            && !link_error[index] && hold_done && enabled[index];
    assign usable_next[index] = up[index] && enabled[index] && !fault[index];

    // Drive the link, which discards its queue only once it is out of service
    assign link[index].up = up[index];
    assign link[index].flush = !in_service[index];
  end

  // Adapters that some usable link reaches
  always_comb begin
    reachable_next = '0;
    for (int index = 0; index < NUM_LINKS; index++) begin
      if (usable_next[index]) reachable_next = reachable_next | table_entry[index];
    end
  end

  // Sprayer view
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reach.usable           <= '0;
      reach.multicast_usable <= '0;
      reach.unreached        <= '0;
      reach.reachable        <= '0;
      events                 <= '0;
      status                 <= '0;
    end else begin
      reach.usable    <= usable_next;
      reach.reachable <= reachable_next;
      for (int index = 0; index < NUM_LINKS; index++) begin
        reach.unreached[index] <= cfg.active_adapters & ~table_entry[index];
        reach.multicast_usable[index] <= usable_next[index]
            && ((table_entry[index] & cfg.active_adapters) == cfg.active_adapters);
      end
      events.link_down  <= went_down;
      events.link_up    <= came_up;
      status.in_service <= usable_next;
      status.drained    <= ~in_service & tx_empty;
    end
  end

  assign reach.adapters  = table_entry;
  assign reach.peer_xoff = peer_xoff;

endmodule
