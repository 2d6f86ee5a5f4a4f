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
         bvx_flush_if.queue     flush,
         bvx_peer_reset_if.observer peer_reset,
  output mcp_events_t           events,
  output mcp_status_t           status
);

  localparam int unsigned REPEAT_W = 16;
  localparam int unsigned RETURNS = NUM_CLASSES * PERMIT_RETURNS;
  localparam int unsigned RETURN_INDEX_W = $clog2(RETURNS);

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

  function automatic peer_message_t permit_message(logic [ADAPTER_W-1:0] peer, msg_type_e kind,
                                                   logic [CLASS_W-1:0] tclass,
                                                   logic [SEQ_W-1:0] packet_seq,
                                                   logic [PERMIT_TAG_W-1:0] tag);
    permit_message_t fields;
    fields            = '0;
    fields.msg_type   = kind;
    fields.tclass     = tclass;
    fields.packet_seq = packet_seq;
    {fields.permit, fields.generation} = tag;
    permit_message    = '{peer: peer, message: message_t'(fields)};
  endfunction

  // Settings
  logic enable;

  assign enable = cfg.mc_permit_enable;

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

  // Release what a reset peer holds and owes, once per reset. The dispatcher's request is watched,
  // because the release takes one cycle and needs no done of its own.
  logic                 reset_seen;
  logic [ADAPTER_W-1:0] reset_seen_adapter;
  logic                 release_valid;
  logic [ADAPTER_W-1:0] release_adapter;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen    <= 1'b0;
      release_valid <= 1'b0;
    end else begin
      reset_seen    <= peer_reset.request;
      release_valid <= peer_reset.request && !(reset_seen && reset_seen_adapter == peer_reset.adapter);
    end
  end

  always_ff @(posedge clk) begin
    reset_seen_adapter <= peer_reset.adapter;
    release_adapter    <= peer_reset.adapter;
  end

  // Tick of the permit times
  logic [PERMIT_TICK_W-1:0] tick_count;
  logic                     tick;

  always_ff @(posedge clk) begin
    if (!rst_n) tick_count <= '0;
    else tick_count <= tick_count + 1'b1;
  end

  assign tick = tick_count == '1;

  // Home pool
  logic          ask_taken;
  logic          free_taken;
  logic          give_waiting;
  logic          give_pop;
  peer_message_t give_message;
  logic          given;
  logic          taken_back;

  bvx_mcp_home u_home (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .tick(tick),
      .flushed(flush.flush),
      .release_valid(release_valid),
      .release_adapter(release_adapter),
      .ask_valid(input_ask),
      .free_valid(input_free),
      .input_class(input_class),
      .input_peer(input_peer),
      .input_permit(input_fields.permit),
      .input_generation(input_fields.generation),
      .ask_taken(ask_taken),
      .free_taken(free_taken),
      .give_waiting(give_waiting),
      .give_pop(give_pop),
      .give_message(give_message),
      .given(given),
      .taken_back(taken_back),
      .free_count(status.free),
      .reset_wait(status.reset_wait)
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

  // Permits of the adapter as a source
  logic                                                          give_taken;
  logic                                                          done_matched;
  logic [NUM_CLASSES-1:0]                                        ask_due;
  logic [NUM_CLASSES-1:0]                                        ask_sent;
  logic [NUM_CLASSES-1:0][PERMIT_RETURNS-1:0]                    return_due;
  logic [NUM_CLASSES-1:0][PERMIT_RETURNS-1:0][PERMIT_TAG_W-1:0]  return_tag;
  logic [NUM_CLASSES-1:0][PERMIT_RETURNS-1:0]                    return_sent;
  logic                                                          expired;
  logic                                                          cut;

  bvx_mcp_source u_source (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .enable(enable),
      .tick(tick),
      .repeat_tick(repeat_tick),
      .flushed(flush.flush),
      .release_valid(release_valid),
      .release_adapter(release_adapter),
      .permit(permit),
      .give_valid(input_give),
      .done_valid(input_done),
      .input_class(input_class),
      .input_peer(input_peer),
      .input_packet_seq(input_fields.packet_seq),
      .input_permit(input_fields.permit),
      .input_generation(input_fields.generation),
      .give_taken(give_taken),
      .done_matched(done_matched),
      .ask_due(ask_due),
      .ask_sent(ask_sent),
      .return_due(return_due),
      .return_tag(return_tag),
      .return_sent(return_sent),
      .expired(expired),
      .cut(cut)
  );

  // Choose the next message out, round robin over gives, done reports, frees and asks
  logic [RETURNS-1:0]        return_request;
  logic [RETURNS-1:0]        return_winner;
  logic [RETURN_INDEX_W-1:0] return_index;
  logic [NUM_CLASSES-1:0]    ask_winner;
  logic [CLASS_W-1:0]        free_class;
  logic [PERMIT_TAG_W-1:0]   free_tag;
  logic [CLASS_W-1:0]        ask_class;
  logic                      free_found;
  logic                      ask_found;
  logic [3:0]                kind_request;
  logic [1:0]                kind_index;
  logic                      kind_found;
  logic                      out_load;

  // Requests are ordered slot by slot, so the low bits of the index name the class
  logic [RETURN_INDEX_W-CLASS_W-1:0] free_slot;

  for (genvar slot = 0; slot < PERMIT_RETURNS; slot++) begin : g_return
    for (genvar tclass = 0; tclass < NUM_CLASSES; tclass++) begin : g_class
      assign return_request[slot*NUM_CLASSES+tclass] = return_due[tclass][slot];
      assign return_sent[tclass][slot] = out_load && (kind_index == KIND_FREE)
                                         && return_winner[slot*NUM_CLASSES+tclass];
    end
  end

  assign free_class = return_index[CLASS_W-1:0];
  assign free_slot  = return_index[RETURN_INDEX_W-1:CLASS_W];
  assign free_tag   = return_tag[free_class][free_slot];

  for (genvar tclass = 0; tclass < NUM_CLASSES; tclass++) begin : g_out_request
    assign ask_sent[tclass] = out_load && (kind_index == KIND_ASK) && ask_winner[tclass];
  end

  assign kind_request = {ask_found, free_found, done_waiting, give_waiting};

  /* verilator lint_off PINCONNECTEMPTY */
  bvx_rr_arbiter #(
      .N(RETURNS)
  ) u_free_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(return_request),
      .advance(out_load && (kind_index == KIND_FREE)),
      .grant(return_winner),
      .grant_index(return_index),
      .grant_valid(free_found)
  );

  bvx_rr_arbiter #(
      .N(NUM_CLASSES)
  ) u_ask_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(ask_due),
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
                                           done_entry.packet_seq, '0);
      KIND_FREE: out_next = permit_message(cfg.mc_permit_home, MSG_PERMIT_FREE, free_class, '0, free_tag);
      default:   out_next = permit_message(cfg.mc_permit_home, MSG_PERMIT_ASK, ask_class, '0, '0);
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
                     || (input_give && !give_taken)
                     || (input_done && !done_matched)
                     || (input_valid && !input_ask && !input_give && !input_done && !input_free)
                     || (done_push && !done_room);

  assign events.given      = given;
  assign events.taken_back = taken_back;
  assign events.expired    = expired;
  assign events.cut        = cut;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events.unmatched <= 1'b0;
    end else begin
      events.unmatched <= unmatched;
    end
  end

endmodule
