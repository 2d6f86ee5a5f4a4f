// Lossless multicast permits

module bvx_mcp
  import bvx_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,
  input  config_t               cfg,
         bvx_permit_if.permits  permit,
         bvx_mc_done_if.permits done,
         bvx_msg_if.sink        message_in,
         bvx_msg_if.source      message_out,
  output mcp_events_t           events
);

  localparam int unsigned HELD_W = $clog2(PERMITS_PER_SOURCE + 1);
  localparam int unsigned BOUND_INDEX_W = (PERMITS_PER_SOURCE > 1) ? $clog2(PERMITS_PER_SOURCE) : 1;
  localparam int unsigned MEMBERS_W = ADAPTER_W + 1;
  localparam int unsigned DUE_W = PERMIT_POOL_W + 2;
  localparam int unsigned GIVE_DEPTH = 4;
  localparam int unsigned GIVE_COUNT_W = $clog2(GIVE_DEPTH + 1);
  localparam int unsigned GROUP_SIZE = 16;
  localparam int unsigned GROUPS = NUM_ADAPTERS / GROUP_SIZE;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned MEMBER_W = $clog2(GROUP_SIZE);
  localparam int unsigned REPEAT_W = 16;

  // The done FIFO holds one report per permit that can exist, 15 per class in 8 classes
  localparam int unsigned DONE_DEPTH = 128;

  typedef struct packed {
    logic [ADAPTER_W-1:0] source;
    logic [CLASS_W-1:0]   tclass;
    logic [SEQ_W-1:0]     packet_seq;
  } done_entry_t;

  typedef enum logic [1:0] {
    KIND_GIVE = 2'd0,
    KIND_DONE = 2'd1,
    KIND_FREE = 2'd2,
    KIND_ASK  = 2'd3
  } out_kind_e;

  // Lowest set bit of an adapter vector, searched in groups of 16
  function automatic logic [ADAPTER_W-1:0] lowest_adapter(logic [NUM_ADAPTERS-1:0] row);
    logic [GROUPS-1:0]               group_any;
    logic [GROUPS-1:0][MEMBER_W-1:0] group_first;
    logic [GROUP_W-1:0]              group;
    for (int index = 0; index < GROUPS; index++) begin
      group_any[index]   = |row[index*GROUP_SIZE+:GROUP_SIZE];
      group_first[index] = '0;
      for (int member = GROUP_SIZE - 1; member >= 0; member--) begin
        if (row[index*GROUP_SIZE+member]) group_first[index] = MEMBER_W'(member);
      end
    end
    group = '0;
    for (int index = GROUPS - 1; index >= 0; index--) begin
      if (group_any[index]) group = GROUP_W'(index);
    end
    lowest_adapter = {group, group_first[group]};
  endfunction

  function automatic peer_message_t permit_message(logic [ADAPTER_W-1:0] peer, msg_type_e kind,
                                                   logic [CLASS_W-1:0] tclass,
                                                   logic [SEQ_W-1:0] packet_seq);
    permit_message_t fields;
    fields            = '0;
    fields.msg_type   = kind;
    fields.tclass     = tclass;
    fields.packet_seq = packet_seq;
    permit_message    = '{peer: peer, message: message_t'(fields)};
  endfunction

  // Settings
  logic enable;
  logic home_here;

  assign enable = cfg.mc_permit_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      home_here <= 1'b0;
    end else begin
      home_here <= cfg.mc_permit_enable && (cfg.mc_permit_home == cfg.adapter_id);
    end
  end

  // Take one message a cycle, alternating between the link input and the own loop
  logic          loop_valid;
  peer_message_t loop_message;
  logic          loop_turn;
  logic          take_loop;
  logic          take_link;
  logic          input_valid;
  peer_message_t input_message;

  assign take_loop = loop_valid && (loop_turn || !message_in.valid);
  assign take_link = message_in.valid && !take_loop;
  assign message_in.ready = !take_loop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_valid <= 1'b0;
      loop_turn   <= 1'b0;
    end else begin
      input_valid <= take_loop || take_link;
      if (take_loop || take_link) loop_turn <= take_link;
    end
  end

  always_ff @(posedge clk) begin
    if (take_loop) input_message <= loop_message;
    else if (take_link) input_message <= message_in.message;
  end

  // Decode the message, whose reserved bits are unused
  /* verilator lint_off UNUSEDSIGNAL */
  permit_message_t      input_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CLASS_W-1:0]   input_class;
  logic [ADAPTER_W-1:0] input_peer;
  logic                 input_ask;
  logic                 input_give;
  logic                 input_done;
  logic                 input_free;

  assign input_fields = permit_message_t'(input_message.message);
  assign input_class = input_fields.tclass;
  assign input_peer = input_message.peer;
  assign input_ask = input_valid && (input_fields.msg_type == MSG_PERMIT_ASK);
  assign input_give = input_valid && (input_fields.msg_type == MSG_PERMIT_GIVE);
  assign input_done = input_valid && (input_fields.msg_type == MSG_MC_DONE);
  assign input_free = input_valid && (input_fields.msg_type == MSG_PERMIT_FREE);

  // Home pool and the sources that asked
  logic [NUM_CLASSES-1:0][PERMIT_POOL_W-1:0] pool_free;
  logic [NUM_CLASSES-1:0][ NUM_ADAPTERS-1:0] asked;
  logic [NUM_CLASSES-1:0][    ADAPTER_W-1:0] last_given;
  logic [NUM_CLASSES-1:0]                    give_busy;
  logic                                      ask_taken;
  logic                                      free_taken;

  // Give stage registers
  logic                                      scan_valid;
  logic [      CLASS_W-1:0]                  scan_class;
  logic [ NUM_ADAPTERS-1:0]                  scan_row;
  logic [ NUM_ADAPTERS-1:0]                  scan_upper;
  logic                                      pick_valid;
  logic [      CLASS_W-1:0]                  pick_class;
  logic [    ADAPTER_W-1:0]                  pick_source;

  assign ask_taken  = input_ask && home_here && cfg.lossless[input_class];
  assign free_taken = input_free && home_here && cfg.lossless[input_class]
                      && ((pool_free[input_class] < cfg.mc_permit_pool)
                          || (pick_valid && (pick_class == input_class)));

  // Launch a give for a class with free permits and a waiting source
  logic [NUM_CLASSES-1:0]                   give_request;
  logic [    CLASS_W-1:0]                   give_class;
  logic                                     give_found;
  logic                                     give_launch;
  logic [GIVE_COUNT_W-1:0]                  give_count;
  logic [NUM_CLASSES-1:0][NUM_ADAPTERS-1:0] upper_rows;

  for (genvar tclass = 0; tclass < NUM_CLASSES; tclass++) begin : g_give_request
    assign give_request[tclass] = home_here && (pool_free[tclass] != '0) && (asked[tclass] != '0)
                                  && !give_busy[tclass];
    assign upper_rows[tclass] = asked[tclass] & ((~NUM_ADAPTERS'(1'b0) << last_given[tclass]) << 1);
  end

  /* verilator lint_off PINCONNECTEMPTY */
  bvx_rr_arbiter #(
      .N(NUM_CLASSES)
  ) u_give_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(give_request),
      .advance(give_launch),
      .grant(),
      .grant_index(give_class),
      .grant_valid(give_found)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign give_launch = give_found
                       && ((GIVE_COUNT_W + 1)'(give_count) + (GIVE_COUNT_W + 1)'(scan_valid)
                           + (GIVE_COUNT_W + 1)'(pick_valid) < (GIVE_COUNT_W + 1)'(GIVE_DEPTH));

  // Pick the next source after the last one given, round robin
  always_ff @(posedge clk) begin
    if (!rst_n || !home_here) begin
      scan_valid <= 1'b0;
      pick_valid <= 1'b0;
    end else begin
      scan_valid <= give_launch;
      pick_valid <= scan_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (give_launch) begin
      scan_class <= give_class;
      scan_row   <= asked[give_class];
      scan_upper <= upper_rows[give_class];
    end
    if (scan_valid) begin
      pick_class  <= scan_class;
      pick_source <= (scan_upper != '0) ? lowest_adapter(scan_upper) : lowest_adapter(scan_row);
    end
  end

  // Commit the give
  always_ff @(posedge clk) begin
    if (!rst_n || !home_here) begin
      asked      <= '0;
      give_busy  <= '0;
      last_given <= '0;

      // Fill every class, not only the lossless ones, because LOSSLESS and the adapter ID can be
      // written after MC_PERMIT and the pool is not loaded again once this adapter is the home
      pool_free  <= {NUM_CLASSES{cfg.mc_permit_pool}};
    end else begin
      if (give_launch) give_busy[give_class] <= 1'b1;
      if (pick_valid) begin
        asked[pick_class][pick_source] <= 1'b0;
        give_busy[pick_class]          <= 1'b0;
        last_given[pick_class]         <= pick_source;
      end
      if (ask_taken) asked[input_class][input_peer] <= 1'b1;
      for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
        pool_free[tclass] <= pool_free[tclass]
                             + PERMIT_POOL_W'(free_taken && (input_class == CLASS_W'(tclass)))
                             - PERMIT_POOL_W'(pick_valid && (pick_class == CLASS_W'(tclass)));
      end
    end
  end

  // Queue gives for the output
  logic          give_room;
  logic          give_waiting;
  logic          give_pop;
  peer_message_t give_message;

  bvx_fifo #(
      .DEPTH(GIVE_DEPTH),
      .WIDTH($bits(peer_message_t))
  ) u_give_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pick_valid && home_here),
      .in_ready(give_room),
      .in_data(permit_message(pick_source, MSG_PERMIT_GIVE, pick_class, '0)),
      .out_valid(give_waiting),
      .out_ready(give_pop),
      .out_data(give_message),
      .count(give_count)
  );

  // Queue done reports from reassembly
  logic                    done_push;
  logic                    done_room;
  logic                    done_waiting;
  logic                    done_pop;
  done_entry_t             done_entry;

  assign done_push = done.valid && enable;

  /* verilator lint_off PINCONNECTEMPTY */
  bvx_fifo #(
      .DEPTH(DONE_DEPTH),
      .WIDTH($bits(done_entry_t))
  ) u_done_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(done_push),
      .in_ready(done_room),
      .in_data({done.source, done.tclass, done.packet_seq}),
      .out_valid(done_waiting),
      .out_ready(done_pop),
      .out_data(done_entry),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Repeat an ask that has stayed open over a whole timer period, because a lost ask would
  // stall the class for good
  logic [REPEAT_W-1:0] repeat_timer;
  logic                repeat_tick;

  always_ff @(posedge clk) begin
    if (!rst_n) repeat_timer <= '0;
    else repeat_timer <= repeat_timer + 1'b1;
  end

  assign repeat_tick = repeat_timer == '1;

  // Source permits per class
  logic [NUM_CLASSES-1:0][HELD_W-1:0]                            held;
  logic [NUM_CLASSES-1:0]                                        ask_open;
  logic [NUM_CLASSES-1:0]                                        ask_aged;
  logic [NUM_CLASSES-1:0]                                        ask_due;
  logic [NUM_CLASSES-1:0][DUE_W-1:0]                             free_due;
  logic [NUM_CLASSES-1:0][PERMITS_PER_SOURCE-1:0]                bound_valid;
  logic [NUM_CLASSES-1:0][PERMITS_PER_SOURCE-1:0][SEQ_W-1:0]     bound_seq;
  logic [NUM_CLASSES-1:0][PERMITS_PER_SOURCE-1:0][MEMBERS_W-1:0] bound_members;
  logic [NUM_CLASSES-1:0][PERMITS_PER_SOURCE-1:0][MEMBERS_W-1:0] bound_done;
  logic [NUM_CLASSES-1:0]                                        ask_sent;
  logic [NUM_CLASSES-1:0]                                        free_sent;
  logic [NUM_CLASSES-1:0]                                        give_taken;
  logic [NUM_CLASSES-1:0]                                        done_matched;

  for (genvar tclass = 0; tclass < NUM_CLASSES; tclass++) begin : g_source
    logic [HELD_W:0]                  in_use;
    logic                             give_here;
    logic                             give_back;
    logic                             bind_here;
    logic                             bind_empty;
    logic [BOUND_INDEX_W-1:0]                bind_slot;
    logic                             slot_found;
    logic [PERMITS_PER_SOURCE-1:0]    match;
    logic [PERMITS_PER_SOURCE-1:0]    finished;
    logic                             ask_start;
    logic [1:0]                       frees_added;

    // Count permits held and bound
    always_comb begin
      in_use = (HELD_W + 1)'(held[tclass]);
      for (int slot = 0; slot < PERMITS_PER_SOURCE; slot++) begin
        in_use = in_use + (HELD_W + 1)'(bound_valid[tclass][slot]);
      end
    end

    // Find a free slot for the bind
    always_comb begin
      bind_slot  = '0;
      slot_found = 1'b0;
      for (int slot = PERMITS_PER_SOURCE - 1; slot >= 0; slot--) begin
        if (!bound_valid[tclass][slot]) begin
          bind_slot  = BOUND_INDEX_W'(slot);
          slot_found = 1'b1;
        end
      end
    end

    // Match a done report with a bound packet
    for (genvar slot = 0; slot < PERMITS_PER_SOURCE; slot++) begin : g_match
      assign match[slot] = input_done && enable && (input_class == CLASS_W'(tclass))
                           && bound_valid[tclass][slot]
                           && (bound_seq[tclass][slot] == input_fields.packet_seq);
      assign finished[slot] = match[slot]
                              && ((bound_done[tclass][slot] + 1'b1) >= bound_members[tclass][slot]);
    end

    assign done_matched[tclass] = match != '0;
    assign give_here = input_give && enable && (input_class == CLASS_W'(tclass));
    assign give_taken[tclass] = give_here && ask_open[tclass]
                                && (in_use < (HELD_W + 1)'(PERMITS_PER_SOURCE));
    assign give_back = give_here && !give_taken[tclass];
    assign bind_here = permit.bind_valid && enable && (permit.bind_class == CLASS_W'(tclass))
                       && (held[tclass] != '0);
    assign bind_empty = bind_here && (permit.bind_members == '0);
    assign ask_start = enable && cfg.lossless[tclass] && permit.wanted[tclass] && (held[tclass] == '0)
                       && !ask_open[tclass] && (in_use < (HELD_W + 1)'(PERMITS_PER_SOURCE));
    assign frees_added = 2'(finished != '0) + 2'(bind_empty) + 2'(give_back);

    always_ff @(posedge clk) begin
      if (!rst_n || !enable) begin
        held[tclass]        <= '0;
        ask_open[tclass]    <= 1'b0;
        ask_aged[tclass]    <= 1'b0;
        ask_due[tclass]     <= 1'b0;
        free_due[tclass]    <= '0;
        bound_valid[tclass] <= '0;
      end else begin
        held[tclass] <= held[tclass] + HELD_W'(give_taken[tclass]) - HELD_W'(bind_here);
        if (give_taken[tclass]) begin
          ask_open[tclass] <= 1'b0;
        end else if (ask_start) begin
          ask_open[tclass] <= 1'b1;
        end
        if (give_taken[tclass] || ask_start) begin
          ask_aged[tclass] <= 1'b0;
        end else if (repeat_tick) begin
          ask_aged[tclass] <= ask_open[tclass];
        end
        if (ask_start || (ask_aged[tclass] && !give_taken[tclass] && repeat_tick)) begin
          ask_due[tclass] <= 1'b1;
        end else if (ask_sent[tclass] || give_taken[tclass]) begin
          ask_due[tclass] <= 1'b0;
        end
        free_due[tclass] <= free_due[tclass] + DUE_W'(frees_added) - DUE_W'(free_sent[tclass]);
        for (int slot = 0; slot < PERMITS_PER_SOURCE; slot++) begin
          if (finished[slot]) bound_valid[tclass][slot] <= 1'b0;
        end
        if (bind_here && !bind_empty && slot_found) bound_valid[tclass][bind_slot] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      for (int slot = 0; slot < PERMITS_PER_SOURCE; slot++) begin
        if (match[slot]) bound_done[tclass][slot] <= bound_done[tclass][slot] + 1'b1;
      end
      if (bind_here && !bind_empty && slot_found) begin
        bound_seq[tclass][bind_slot]     <= permit.bind_packet_seq;
        bound_members[tclass][bind_slot] <= permit.bind_members;
        bound_done[tclass][bind_slot]    <= '0;
      end
    end

    assign permit.available[tclass] = !enable || (held[tclass] != '0);
  end

  // Choose the next message out, round robin over gives, done reports, frees and asks
  logic [NUM_CLASSES-1:0] free_request;
  logic [NUM_CLASSES-1:0] ask_request;
  logic [NUM_CLASSES-1:0] free_winner;
  logic [NUM_CLASSES-1:0] ask_winner;
  logic [    CLASS_W-1:0] free_class;
  logic [    CLASS_W-1:0] ask_class;
  logic                   free_found;
  logic                   ask_found;
  logic [            3:0] kind_request;
  logic [            1:0] kind_index;
  logic                   kind_found;
  logic                   out_load;

  for (genvar tclass = 0; tclass < NUM_CLASSES; tclass++) begin : g_out_request
    assign free_request[tclass] = free_due[tclass] != '0;
    assign ask_request[tclass]  = ask_due[tclass];
    assign free_sent[tclass]    = out_load && (kind_index == KIND_FREE) && free_winner[tclass];
    assign ask_sent[tclass]     = out_load && (kind_index == KIND_ASK) && ask_winner[tclass];
  end

  assign kind_request = {ask_found, free_found, done_waiting, give_waiting};

  /* verilator lint_off PINCONNECTEMPTY */
  bvx_rr_arbiter #(
      .N(NUM_CLASSES)
  ) u_free_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(free_request),
      .advance(out_load && (kind_index == KIND_FREE)),
      .grant(free_winner),
      .grant_index(free_class),
      .grant_valid(free_found)
  );

  bvx_rr_arbiter #(
      .N(NUM_CLASSES)
  ) u_ask_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(ask_request),
      .advance(out_load && (kind_index == KIND_ASK)),
      .grant(ask_winner),
      .grant_index(ask_class),
      .grant_valid(ask_found)
  );

  bvx_rr_arbiter #(
      .N(4)
  ) u_kind_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(kind_request),
      .advance(out_load),
      .grant(),
      .grant_index(kind_index),
      .grant_valid(kind_found)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign give_pop = out_load && (kind_index == KIND_GIVE);
  assign done_pop = out_load && (kind_index == KIND_DONE);

  peer_message_t out_next;

  always_comb begin
    case (out_kind_e'(kind_index))
      KIND_GIVE: out_next = give_message;
      KIND_DONE: out_next = permit_message(done_entry.source, MSG_MC_DONE, done_entry.tclass,
                                           done_entry.packet_seq);
      KIND_FREE: out_next = permit_message(cfg.mc_permit_home, MSG_PERMIT_FREE, free_class, '0);
      default:   out_next = permit_message(cfg.mc_permit_home, MSG_PERMIT_ASK, ask_class, '0);
    endcase
  end

  // Send a message to a peer, or turn one for this adapter back into the input
  logic          out_valid;
  logic          out_local;
  peer_message_t out_message;
  logic          out_move;
  logic          loop_room;

  assign loop_room = !loop_valid || take_loop;
  assign out_move = out_valid && (out_local ? loop_room : message_out.ready);
  assign out_load = kind_found && (!out_valid || out_move);
  assign message_out.valid = out_valid && !out_local;
  assign message_out.message = out_message;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      loop_valid <= 1'b0;
    end else begin
      if (out_load) out_valid <= 1'b1;
      else if (out_move) out_valid <= 1'b0;
      if (out_move && out_local) loop_valid <= 1'b1;
      else if (take_loop) loop_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_message <= out_next;
      out_local   <= out_next.peer == cfg.adapter_id;
    end
    if (out_move && out_local) loop_message <= out_message;
  end

  // Events
  logic unmatched;

  assign unmatched = (input_ask && !ask_taken) || (input_free && !free_taken)
                     || (input_give && (give_taken == '0))
                     || (input_done && (done_matched == '0))
                     || (input_valid && !input_ask && !input_give && !input_done && !input_free)
                     || (done_push && !done_room);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events.given     <= pick_valid && home_here;
      events.unmatched <= unmatched;
    end
  end

endmodule
