// Permits held by the adapter as a source

module bvx_mcp_source
  import bvx_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   rst_n,
  input  config_t                                cfg,
  input  logic                                   enable,
  input  logic                                   tick,
  input  logic                                   repeat_tick,
  input  logic [NUM_ADAPTERS-1:0]                flushed,
  input  logic                                   release_valid,
  input  logic [ADAPTER_W-1:0]                   release_adapter,
  bvx_permit_if.permits                          permit,
  input  logic                                   give_valid,
  input  logic                                   done_valid,
  input  logic [CLASS_W-1:0]                     input_class,
  input  logic [ADAPTER_W-1:0]                   input_peer,
  input  logic [SEQ_W-1:0]                       input_packet_seq,
  input  logic [PERMIT_ID_W-1:0]                 input_permit,
  input  logic [GENERATION_W-1:0]                input_generation,
  output logic                                   give_taken,
  output logic                                   done_matched,
  output logic [NUM_CLASSES-1:0]                 ask_due,
  input  logic [NUM_CLASSES-1:0]                 ask_sent,
  output logic [NUM_CLASSES-1:0][PERMIT_RETURNS-1:0]                   return_due,
  output logic [NUM_CLASSES-1:0][PERMIT_RETURNS-1:0][PERMIT_TAG_W-1:0] return_tag,
  input  logic [NUM_CLASSES-1:0][PERMIT_RETURNS-1:0]                   return_sent,
  output logic                                   expired,
  output logic                                   cut
);

  // Two slots per class and a spare for a give that finds both taken
  localparam int unsigned SLOTS = PERMITS_PER_SOURCE;
  localparam int unsigned SLOT_INDEX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned TAG_W = PERMIT_TAG_W;
  localparam int unsigned TIMER_W = 16;
  localparam int unsigned OWED_W = 6;

  typedef enum logic [2:0] {
    SLOT_EMPTY     = 3'd0,
    SLOT_UNBOUND   = 3'd1,
    SLOT_SENDING   = 3'd2,
    SLOT_LEASED    = 3'd3,
    SLOT_RETURNING = 3'd4
  } slot_state_e;

  logic [NUM_CLASSES-1:0][SLOTS-1:0] expire_event;
  logic [NUM_CLASSES-1:0][SLOTS-1:0] cut_event;
  logic [NUM_CLASSES-1:0]            give_taken_class;
  logic [NUM_CLASSES-1:0]            give_known_class;
  logic [NUM_CLASSES-1:0][SLOTS-1:0] held_active;
  logic [NUM_CLASSES-1:0][SLOTS-1:0][PERMIT_TAG_W-1:0] held_tag;
  logic [NUM_CLASSES-1:0][SLOTS-1:0] held_unbound;
  logic [NUM_CLASSES-1:0]            done_matched_class;
  logic                              home_reset;

  assign home_reset = release_valid && (release_adapter == cfg.mc_permit_home);

  for (genvar tclass = 0; tclass < NUM_CLASSES; tclass++) begin : g_class
    slot_state_e [SLOTS-1:0]                   state;
    logic        [SLOTS-1:0][TAG_W-1:0]        tag;
    logic        [SLOTS-1:0][TIMER_W-1:0]      timer;
    logic        [SLOTS-1:0]                   timer_on;
    logic        [SLOTS-1:0]                   overtime;
    logic        [SLOTS-1:0]                   cut_flag;
    logic        [SLOTS-1:0][SEQ_W-1:0]        packet_seq;
    logic        [SLOTS-1:0][NUM_ADAPTERS-1:0] owed;
    logic                                      spare_valid;
    logic        [TAG_W-1:0]                   spare_tag;
    logic                                      ask_open;
    logic                                      ask_aged;
    logic                                      last_pending;

    logic        [SLOTS-1:0]                   empty;
    logic        [SLOTS-1:0]                   unbound;
    logic        [SLOTS-1:0]                   sending;
    logic        [SLOTS-1:0]                   match;
    logic        [SLOTS-1:0]                   timer_end;
    logic        [SLOTS-1:0][NUM_ADAPTERS-1:0] owed_next;
    logic        [SLOT_INDEX_W-1:0]                  empty_slot;
    logic        [SLOT_INDEX_W-1:0]                  unbound_slot;
    logic                                      give_here;
    logic                                      give_back;
    logic                                      bind_here;
    logic                                      last_here;
    logic                                      last_to_bind;
    logic                                      ask_start;
    logic        [NUM_ADAPTERS-1:0]            released;

    // Classify the slots
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      assign empty[slot]     = state[slot] == SLOT_EMPTY;
      assign unbound[slot]   = state[slot] == SLOT_UNBOUND;
      assign sending[slot]   = state[slot] == SLOT_SENDING;
      assign timer_end[slot] = tick && timer_on[slot] && (timer[slot] == '0);
      assign match[slot]     = done_valid && enable && (input_class == CLASS_W'(tclass))
                               && ((state[slot] == SLOT_SENDING) || (state[slot] == SLOT_LEASED))
                               && (packet_seq[slot] == input_packet_seq) && owed[slot][input_peer];
    end

    always_comb begin
      empty_slot   = '0;
      unbound_slot = '0;
      for (int slot = SLOTS - 1; slot >= 0; slot--) begin
        if (empty[slot]) empty_slot = SLOT_INDEX_W'(slot);
        if (unbound[slot]) unbound_slot = SLOT_INDEX_W'(slot);
      end
    end

    // Members that a peer reset or the flush released
    assign released = flushed | (release_valid ? (NUM_ADAPTERS'(1'b1) << release_adapter) : '0);

    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_owed
      assign owed_next[slot] = owed[slot] & ~released
                               & ~(match[slot] ? (NUM_ADAPTERS'(1'b1) << input_peer) : '0);
    end

    // Decode the events of the class
    // A GIVE of a permit that the class already holds is a duplicate and is not returned
    always_comb begin
      give_known_class[tclass] = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (!empty[slot] && tag[slot] == {input_permit, input_generation}) give_known_class[tclass] = 1'b1;
      end
    end

    assign give_here = give_valid && enable && (input_class == CLASS_W'(tclass)) && !give_known_class[tclass];
    assign give_taken_class[tclass] = give_here && ask_open && (empty != '0);
    assign give_back = give_here && !give_taken_class[tclass];
    assign bind_here = permit.bind_valid && enable && (permit.bind_class == CLASS_W'(tclass))
                       && (unbound != '0);
    assign last_here = permit.last_valid && enable && (permit.last_class == CLASS_W'(tclass));
    assign last_to_bind = bind_here && (last_pending || (last_here && (sending == '0)));
    assign ask_start = enable && cfg.lossless[tclass] && permit.wanted[tclass] && (unbound == '0)
                       && !ask_open && (empty != '0);
    assign done_matched_class[tclass] = match != '0;

    // Advance every slot
    always_ff @(posedge clk) begin
      if (!rst_n || !enable) begin
        for (int slot = 0; slot < SLOTS; slot++) state[slot] <= SLOT_EMPTY;
        owed         <= '0;
        timer_on     <= '0;
        overtime     <= '0;
        cut_flag     <= '0;
        spare_valid  <= 1'b0;
        ask_open     <= 1'b0;
        ask_aged     <= 1'b0;
        ask_due[tclass] <= 1'b0;
        last_pending <= 1'b0;
        expire_event[tclass] <= '0;
        cut_event[tclass]    <= '0;
      end else begin
        expire_event[tclass] <= '0;
        cut_event[tclass]    <= '0;

        for (int slot = 0; slot < SLOTS; slot++) begin
          owed[slot] <= owed_next[slot];

          // Count the time of the slot
          if (tick && timer_on[slot] && timer[slot] != '0) timer[slot] <= timer[slot] - 1'b1;

          case (state[slot])
            SLOT_EMPTY: begin
              if ((give_taken_class[tclass] || give_back) && empty_slot == SLOT_INDEX_W'(slot)) begin
                state[slot]    <= give_back ? SLOT_RETURNING : SLOT_UNBOUND;
                tag[slot]      <= {input_permit, input_generation};
                timer[slot]    <= TIMER_W'(cfg.mcp_unbound_hold);
                timer_on[slot] <= cfg.mcp_unbound_hold != '0;
                overtime[slot] <= 1'b0;
                cut_flag[slot] <= 1'b0;
              end
            end

            SLOT_UNBOUND: begin
              if (bind_here && unbound_slot == SLOT_INDEX_W'(slot)) begin
                packet_seq[slot] <= permit.bind_packet_seq;
                owed[slot]       <= permit.bind_adapters & ~released;
                if (permit.bind_adapters == '0) begin
                  state[slot] <= SLOT_RETURNING;
                end else if (last_to_bind) begin
                  state[slot]    <= SLOT_LEASED;
                  timer[slot]    <= cfg.mcp_lease;
                  timer_on[slot] <= cfg.mcp_lease != '0;
                  overtime[slot] <= 1'b0;
                  cut_flag[slot] <= 1'b0;
                end else begin
                  state[slot] <= SLOT_SENDING;
                  if (timer_end[slot] && overtime[slot]) begin
                    cut_flag[slot]          <= 1'b1;
                    timer_on[slot]          <= 1'b0;
                    cut_event[tclass][slot] <= 1'b1;
                  end else if (timer_end[slot]) begin
                    overtime[slot] <= 1'b1;
                    timer[slot]    <= TIMER_W'(cfg.mcp_send_limit);
                    timer_on[slot] <= cfg.mcp_send_limit != '0;
                  end
                end
              end else if (overtime[slot] && !permit.pending[tclass]) begin
                // No packet was started on the permit before its unbound hold ended
                state[slot] <= SLOT_RETURNING;
                expire_event[tclass][slot] <= 1'b1;
              end else if (timer_end[slot] && overtime[slot]) begin
                cut_flag[slot]          <= 1'b1;
                timer_on[slot]          <= 1'b0;
                cut_event[tclass][slot] <= 1'b1;
              end else if (timer_end[slot]) begin
                overtime[slot] <= 1'b1;
                timer[slot]    <= TIMER_W'(cfg.mcp_send_limit);
                timer_on[slot] <= cfg.mcp_send_limit != '0;
              end
            end

            SLOT_SENDING: begin
              if (last_here) begin
                state[slot]    <= SLOT_LEASED;
                timer[slot]    <= cfg.mcp_lease;
                timer_on[slot] <= cfg.mcp_lease != '0;
                overtime[slot] <= 1'b0;
                cut_flag[slot] <= 1'b0;
              end else if (timer_end[slot] && overtime[slot]) begin
                cut_flag[slot]          <= 1'b1;
                timer_on[slot]          <= 1'b0;
                cut_event[tclass][slot] <= 1'b1;
              end else if (timer_end[slot]) begin
                overtime[slot] <= 1'b1;
                timer[slot]    <= TIMER_W'(cfg.mcp_send_limit);
                timer_on[slot] <= cfg.mcp_send_limit != '0;
              end
            end

            SLOT_LEASED: begin
              if (owed_next[slot] == '0) begin
                state[slot] <= SLOT_RETURNING;
              end else if (timer_end[slot]) begin
                state[slot] <= SLOT_RETURNING;
                expire_event[tclass][slot] <= 1'b1;
              end
            end

            SLOT_RETURNING: begin
              if (return_sent[tclass][slot]) state[slot] <= SLOT_EMPTY;
            end

            default: state[slot] <= SLOT_EMPTY;
          endcase
        end

        // Keep a returned give that found no empty slot
        if (give_back && (empty == '0) && !spare_valid) begin
          spare_valid <= 1'b1;
          spare_tag   <= {input_permit, input_generation};
        end else if (return_sent[tclass][SLOTS]) begin
          spare_valid <= 1'b0;
        end

        // Note a last cell that comes ahead of the bind of its packet
        if (last_here && (sending == '0) && !bind_here) last_pending <= 1'b1;
        else if (bind_here) last_pending <= 1'b0;

        // Ask, and ask again after a whole repeat period or a reset of the home
        if (give_taken_class[tclass]) ask_open <= 1'b0;
        else if (ask_start) ask_open <= 1'b1;

        if (give_taken_class[tclass] || ask_start) ask_aged <= 1'b0;
        else if (repeat_tick) ask_aged <= ask_open;

        if (ask_start || (ask_open && !give_taken_class[tclass]
                          && ((ask_aged && repeat_tick) || home_reset))) begin
          ask_due[tclass] <= 1'b1;
        end else if (ask_sent[tclass] || give_taken_class[tclass]) begin
          ask_due[tclass] <= 1'b0;
        end
      end
    end

    // Summaries for the checker
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_summary
      assign held_active[tclass][slot]  = unbound[slot] || sending[slot] || (state[slot] == SLOT_LEASED);
      assign held_tag[tclass][slot]     = tag[slot];
      assign held_unbound[tclass][slot] = unbound[slot];
    end

    // Return requests and their tags
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_return
      assign return_due[tclass][slot] = state[slot] == SLOT_RETURNING;
      assign return_tag[tclass][slot] = tag[slot];
    end
    assign return_due[tclass][SLOTS] = spare_valid;
    assign return_tag[tclass][SLOTS] = spare_tag;

    // Offer a permit whose unbound hold runs, and cut the packet whose send limit ended. A last cell
    // or bind of the class in this cycle ends the cut, which the slots show only from the next cycle.
    logic unbound_fresh;
    logic cut_sending;
    logic cut_unbound;

    always_comb begin
      unbound_fresh = 1'b0;
      cut_sending   = 1'b0;
      cut_unbound   = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (unbound[slot] && !overtime[slot]) unbound_fresh = 1'b1;
        if (sending[slot] && cut_flag[slot]) cut_sending = 1'b1;
        if (unbound[slot] && cut_flag[slot]) cut_unbound = 1'b1;
      end
    end

    assign permit.available[tclass] = !enable || unbound_fresh;
    assign permit.cut[tclass] = enable && (cut_sending || (cut_unbound && !last_pending))
                                && !(permit.last_valid && permit.last_class == CLASS_W'(tclass))
                                && !(permit.bind_valid && permit.bind_class == CLASS_W'(tclass));
  end

  assign give_taken   = give_taken_class != '0;
  assign done_matched = done_matched_class != '0;

  // Count expiries and cuts one a cycle
  logic [OWED_W-1:0] expired_owed;
  logic [OWED_W-1:0] cut_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expired_owed <= '0;
      cut_owed     <= '0;
      expired      <= 1'b0;
      cut          <= 1'b0;
    end else begin
      expired_owed <= expired_owed + OWED_W'($countones(expire_event)) - OWED_W'(expired_owed != '0);
      cut_owed     <= cut_owed + OWED_W'($countones(cut_event)) - OWED_W'(cut_owed != '0);
      expired      <= expired_owed != '0;
      cut          <= cut_owed != '0;
    end
  end

endmodule
