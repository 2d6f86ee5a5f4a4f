// Dispatcher ready lists and service selection

module bvx_dsp_ready
  import bvx_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  config_t              cfg,
  input  logic [NUM_MCQS-1:0]  mc_pause,
  input  logic [NUM_MCQS-1:0]  permit_classes,
  input  logic [NUM_MCQS-1:0]  permit_available,
  input  logic                 permit_bound,
  input  logic [CLASS_W-1:0]   permit_bound_class,
  output logic [NUM_MCQS-1:0]  permit_wanted,
  output logic [NUM_MCQS-1:0]  permit_pending,
  input  logic                 cell_taken,
  input  logic [IQUEUE_W-1:0]  cell_queue,
  input  logic [PKT_LEN_W-1:0] cell_packet_bytes,
  bvx_token_if.sink            token,
  bvx_service_if.source        service,
  bvx_service_done_if.sink     service_done
);

  localparam int unsigned FRONT_DEPTH = 4;
  localparam int unsigned FRONT_COUNT_W = $clog2(FRONT_DEPTH + 1);
  localparam int unsigned BACK_COUNT_W = VOQ_W + 1;
  localparam int unsigned DEFICIT_W = 26;
  localparam int unsigned QUANTUM_SHIFT = 14;
  localparam int unsigned REQUEST_DEPTH = 3;
  localparam int unsigned REQUEST_COUNT_W = $clog2(REQUEST_DEPTH + 1);

  // Count every service that can be between its pop and its done, all of one class at worst: the
  // request FIFO, the requests that the service engine holds waiting or in its table read, its
  // active service, its output entries (issued only with room reserved, at most one end of
  // service each) and the registered done report
  localparam int unsigned SERVICES_IN_FLIGHT = REQUEST_DEPTH + bvx_ibm_pkg::ENGINE_WAITING + 1
                                               + bvx_ibm_pkg::ENGINE_OUT_DEPTH + 1;
  localparam int unsigned FLIGHT_W = $clog2(SERVICES_IN_FLIGHT + 1);
  localparam int unsigned UNICAST_FLIGHT = 4;
  localparam int unsigned RETURN_WAIT = 32;
  localparam int unsigned RETURN_W = $clog2(RETURN_WAIT + 1);

  // Unicast token with its budget
  typedef struct packed {
    logic [VOQ_W-1:0]     voq;
    logic [BALANCE_W-1:0] budget;
  } entry_t;

  // Service request as queued toward the buffer manager
  typedef struct packed {
    logic [IQUEUE_W-1:0]  queue_id;
    logic [BALANCE_W-1:0] budget;
    logic [7:0]           max_packets;
  } request_t;

  // Unicast list per class: the first entries in flops, the rest linked in RAM
  entry_t [NUM_CLASSES-1:0][FRONT_DEPTH-1:0] front;
  logic [NUM_CLASSES-1:0][FRONT_COUNT_W-1:0] front_count;
  entry_t [NUM_CLASSES-1:0]                  back_head;
  logic [NUM_CLASSES-1:0][VOQ_W-1:0]         back_tail;
  logic [NUM_CLASSES-1:0][BACK_COUNT_W-1:0]  back_count;

  // Multicast queues wait in a bitmap
  logic [NUM_MCQS-1:0]                 multicast_ready;
  logic [NUM_MCQS-1:0][BALANCE_W-1:0]  multicast_budget;
  logic [NUM_MCQS-1:0]                 multicast_open;
  logic [NUM_MCQS-1:0]                 multicast_allowed;

  // Tokens in service or on their way back
  logic [NUM_CLASSES-1:0][FLIGHT_W-1:0] class_flight;
  logic [NUM_CLASSES-1:0][RETURN_W-1:0] class_return;
  logic [NUM_CLASSES-1:0]               class_away;
  logic [NUM_MCQS-1:0]                  multicast_flight;
  logic [NUM_MCQS-1:0]                  multicast_return;
  logic [NUM_MCQS-1:0]                  multicast_away;

  // Link RAM
  logic                 link_write;
  logic [VOQ_W-1:0]     link_write_queue;
  logic                 link_read;
  logic [VOQ_W-1:0]     link_read_queue;
  entry_t               link_read_data;

  // Token intake
  logic                   append;
  logic [CLASS_W-1:0]     append_class;
  logic                   append_multicast;
  entry_t                 append_entry;
  logic [NUM_CLASSES-1:0] append_front;
  logic [NUM_CLASSES-1:0] append_back;

  // Refill of the flops from RAM
  logic                   refill_valid;
  logic [CLASS_W-1:0]     refill_class;
  logic                   fetch_valid;
  logic [CLASS_W-1:0]     fetch_class;
  logic [NUM_CLASSES-1:0] refill_eligible;
  logic [NUM_CLASSES-1:0] refill_urgent;
  logic [NUM_CLASSES-1:0] refill_request;
  logic [CLASS_W-1:0]     refill_pick;
  logic                   refill_found;

  // Only the index form of the refill grant is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_CLASSES-1:0] refill_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  // Selection
  logic                   request_room;
  logic                   attempt;
  logic [NUM_CLASSES-1:0] class_busy;
  logic [CLASS_W-1:0]     chosen_class;
  logic                   class_ready;
  logic                   class_waiting;
  logic                   class_alone;
  logic [CLASS_W-1:0]     multicast_index;
  logic                   multicast_class_ready;
  logic                   multicast_waiting;
  logic                   multicast_alone;
  logic                   multicast_clear;
  logic [FLIGHT_W-1:0]    unicast_flight;
  logic                   unicast_clear;
  logic                   choose_multicast;
  logic                   split_ready;
  logic                   pop;
  logic                   pop_multicast;
  logic [CLASS_W-1:0]     pop_class;

  // Only the ready and waiting forms of each choice are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   class_found;
  logic                   multicast_found;
  logic                   split_found;
  logic                   split_waiting;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   split_alone;

  // Deficit charges, one packet start per cycle from the cells taken
  logic                   charge_valid;
  logic                   charge_multicast;
  logic [CLASS_W-1:0]     charge_class;
  logic [BALANCE_W-1:0]   charge_bytes;

  // Burst choice
  logic [NUM_CLASSES-1:0] class_single;
  logic                   pop_unbound;

  // Request stage
  logic                       request_push;
  logic                       request_in_ready;
  request_t                   request_in;
  logic [REQUEST_COUNT_W-1:0] request_count;
  request_t                   request_out;

  // ---------------------------------------------------------------------------
  // Token intake
  // ---------------------------------------------------------------------------

  assign append           = token.valid;
  assign append_multicast = token.queue_id[IQUEUE_W-1];
  assign append_class     = token.queue_id[CLASS_W-1:0];
  assign append_entry     = '{voq: token.queue_id[VOQ_W-1:0], budget: token.budget};

  // A token goes straight to the flops while its list has nothing in RAM and the flops have room
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_append
    logic mine;
    assign mine                      = append && !append_multicast && (append_class == CLASS_W'(class_index));
    assign append_front[class_index] = mine && (back_count[class_index] == '0)
                                       && (front_count[class_index] != FRONT_COUNT_W'(FRONT_DEPTH));
    assign append_back[class_index]  = mine && !append_front[class_index];
  end

  // Each entry holds the token behind its queue, so a refill reads the queue it moves to the flops
  bvx_ram_1r1w #(
    .DEPTH(NUM_VOQS),
    .WIDTH($bits(entry_t)),
    .READ_LATENCY(1)
  ) u_links (
    .clk(clk),
    .rst_n(rst_n),
    .write(link_write),
    .write_address(link_write_queue),
    .write_data(append_entry),
    .read(link_read),
    .read_address(link_read_queue),
    .read_data(link_read_data)
  );

  // Link behind the tail unless the token becomes the only entry in RAM
  always_comb begin
    link_write       = 1'b0;
    link_write_queue = back_tail[append_class];
    if (append_back[append_class]) begin
      if (!(back_count[append_class] == '0
            || (back_count[append_class] == BACK_COUNT_W'(1) && refill_valid && refill_class == append_class))) begin
        link_write = 1'b1;
      end
    end
  end

  // Fetch the entry behind the one that moves to the flops
  assign link_read       = refill_valid && (back_count[refill_class] >= BACK_COUNT_W'(2));
  assign link_read_queue = back_head[refill_class].voq;

  // ---------------------------------------------------------------------------
  // Refill choice, one cycle ahead
  // ---------------------------------------------------------------------------

  // A class refilled in this cycle waits a cycle, until its RAM head has arrived in the flops
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_refill
    assign refill_eligible[class_index] = (back_count[class_index] != '0)
                                          && (front_count[class_index] != FRONT_COUNT_W'(FRONT_DEPTH))
                                          && !(refill_valid && refill_class == CLASS_W'(class_index));
    assign refill_urgent[class_index]   = refill_eligible[class_index]
                                          && (front_count[class_index] < FRONT_COUNT_W'(2));
  end

  assign refill_request = (refill_urgent != '0) ? refill_urgent : refill_eligible;

  bvx_rr_arbiter #(
    .N(NUM_CLASSES)
  ) u_refill_arbiter (
    .clk(clk),
    .rst_n(rst_n),
    .request(refill_request),
    .advance(1'b1),
    .grant(refill_grant),
    .grant_index(refill_pick),
    .grant_valid(refill_found)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_valid <= 1'b0;
      fetch_valid  <= 1'b0;
    end else begin
      refill_valid <= refill_found;
      fetch_valid  <= link_read;
    end
  end

  always_ff @(posedge clk) begin
    refill_class <= refill_pick;
    fetch_class  <= refill_class;
  end

  // ---------------------------------------------------------------------------
  // Tokens away
  // ---------------------------------------------------------------------------

  // A class counts its services from pop to done. After a done that left its queue not empty, a
  // unicast token is expected back for RETURN_WAIT cycles, which covers the loop through credit
  // accounting, and one that does not return in that time (no credit or echo left) gives up the
  // turn. A multicast token always returns while its queue holds a packet, though it can wait
  // behind many unicast tokens in credit accounting, so it is waited for without a limit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_flight     <= '0;
      unicast_flight   <= '0;
      class_return     <= '0;
      multicast_flight <= '0;
      multicast_return <= '0;
    end else begin
      unicast_flight <= unicast_flight + FLIGHT_W'(pop && !pop_multicast)
                        - FLIGHT_W'(service_done.valid && !service_done.queue_id[IQUEUE_W-1]);

      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        logic popped;
        logic done;
        logic returned;
        popped   = pop && !pop_multicast && (pop_class == CLASS_W'(class_index));
        done     = service_done.valid && !service_done.queue_id[IQUEUE_W-1]
                   && (service_done.queue_id[CLASS_W-1:0] == CLASS_W'(class_index));
        returned = append && !append_multicast && (append_class == CLASS_W'(class_index));
        class_flight[class_index] <= class_flight[class_index] + FLIGHT_W'(popped) - FLIGHT_W'(done);
        if (done) class_return[class_index] <= service_done.empty ? '0 : RETURN_W'(RETURN_WAIT);
        else if (returned) class_return[class_index] <= '0;
        else if (class_return[class_index] != '0) class_return[class_index] <= class_return[class_index] - 1'b1;
      end

      for (int queue = 0; queue < NUM_MCQS; queue++) begin
        logic popped;
        logic done;
        logic returned;
        popped   = pop_multicast && (multicast_index == CLASS_W'(queue));
        done     = service_done.valid && service_done.queue_id[IQUEUE_W-1]
                   && (service_done.queue_id[CLASS_W-1:0] == CLASS_W'(queue));
        returned = append && append_multicast && (append_class == CLASS_W'(queue));
        if (popped) multicast_flight[queue] <= 1'b1;
        else if (done) multicast_flight[queue] <= 1'b0;
        if (done) multicast_return[queue] <= !service_done.empty;
        else if (returned) multicast_return[queue] <= 1'b0;
      end
    end
  end

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_away
    assign class_away[class_index] = (class_flight[class_index] != '0) || (class_return[class_index] != '0);
  end

  // A multicast class under backpressure neither waits nor holds a turn
  for (genvar queue = 0; queue < NUM_MCQS; queue++) begin : g_multicast_away
    assign multicast_away[queue] = (multicast_flight[queue] || multicast_return[queue])
                                   && !multicast_ready[queue] && !mc_pause[queue];
  end

  // Register the packet starts that leave the buffer manager
  always_ff @(posedge clk) begin
    if (!rst_n) charge_valid <= 1'b0;
    else charge_valid <= cell_taken;
  end

  always_ff @(posedge clk) begin
    charge_multicast <= cell_queue[IQUEUE_W-1];
    charge_class     <= cell_queue[CLASS_W-1:0];
    charge_bytes     <= BALANCE_W'(cell_packet_bytes);
  end

  // ---------------------------------------------------------------------------
  // Selection: unicast or multicast, then class, then the head of its list
  // ---------------------------------------------------------------------------

  // Each level names the requester whose turn it is, which may be one whose token is away. Nothing
  // is popped then, so a strict class, or a weighted one that still has credit when the others have
  // spent theirs, keeps its turn through the token loop and its own service runs on.
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_busy
    assign class_busy[class_index]   = (front_count[class_index] != '0);
    assign class_single[class_index] = (front_count[class_index] == FRONT_COUNT_W'(1))
                                       && (back_count[class_index] == '0);
  end

  assign multicast_open = multicast_ready & ~mc_pause & multicast_allowed;
  assign request_room   = (request_count != REQUEST_COUNT_W'(REQUEST_DEPTH));
  assign attempt        = cfg.run && request_room;

  bvx_dsp_class #(
    .N(NUM_CLASSES),
    .DEFICIT_W(DEFICIT_W),
    .QUANTUM_SHIFT(QUANTUM_SHIFT),
    .BORROW(1'b1)
  ) u_class (
    .clk(clk),
    .rst_n(rst_n),
    .busy(class_busy),
    .away(class_away),
    .strict(cfg.ing_class_strict),
    .weight(cfg.ing_class_weight),
    .choose(attempt),
    .take(pop && !pop_multicast),
    .chosen(chosen_class),
    .found(class_found),
    .ready(class_ready),
    .waiting(class_waiting),
    .alone(class_alone),
    .charge(charge_valid && !charge_multicast),
    .charge_index(charge_class),
    .charge_bytes(charge_bytes)
  );

  // Multicast classes follow the same strict and weighted settings as unicast
  bvx_dsp_class #(
    .N(NUM_MCQS),
    .DEFICIT_W(DEFICIT_W),
    .QUANTUM_SHIFT(QUANTUM_SHIFT)
  ) u_multicast_class (
    .clk(clk),
    .rst_n(rst_n),
    .busy(multicast_open),
    .away(multicast_away),
    .strict(cfg.ing_class_strict),
    .weight(cfg.ing_class_weight),
    .choose(attempt),
    .take(pop_multicast),
    .chosen(multicast_index),
    .found(multicast_found),
    .ready(multicast_class_ready),
    .waiting(multicast_waiting),
    .alone(multicast_alone),
    .charge(charge_valid && charge_multicast),
    .charge_index(charge_class),
    .charge_bytes(charge_bytes)
  );

  // Against unicast, multicast has one service in flight at a time and unicast four, the requests
  // that the engine can hold waiting. Services are charged only as their packets reach the sprayer,
  // so more in flight would overrun a share by whole services. A kind is away while its own choice
  // waits for a token.
  assign multicast_clear = (multicast_flight == '0) || !class_waiting;
  assign unicast_clear   = (unicast_flight < FLIGHT_W'(UNICAST_FLIGHT)) || !multicast_waiting;

  bvx_dsp_class #(
    .N(2),
    .DEFICIT_W(DEFICIT_W),
    .QUANTUM_SHIFT(QUANTUM_SHIFT)
  ) u_split (
    .clk(clk),
    .rst_n(rst_n),
    .busy({multicast_class_ready && multicast_clear, class_ready && unicast_clear}),
    .away({multicast_waiting, class_waiting}),
    .strict(2'b00),
    .weight({cfg.ing_multicast_weight, cfg.ing_unicast_weight}),
    .choose(attempt),
    .take(pop),
    .chosen(choose_multicast),
    .found(split_found),
    .ready(split_ready),
    .waiting(split_waiting),
    .alone(split_alone),
    .charge(charge_valid),
    .charge_index(charge_multicast),
    .charge_bytes(charge_bytes)
  );

  assign pop           = attempt && split_ready;
  assign pop_multicast = pop && choose_multicast;
  assign pop_class     = chosen_class;

  // Serve without a packet bound a queue that no other requester could follow at any level: no
  // other queue of its class has a token or a service open, and no other class or kind has a
  // token and credit for the next turn. A queue held to the burst there would spend its cycles on
  // the token round trip. The engine ends such a service at a packet boundary once another request
  // waits, which the levels push as soon as another requester is owed the turn.
  assign pop_unbound = split_alone
                       && (pop_multicast ? multicast_alone
                           : (class_alone && class_single[pop_class] && (class_flight[pop_class] == '0)
                              && !(append && !append_multicast && append_class == pop_class)));

  // ---------------------------------------------------------------------------
  // Lossless multicast permits
  // ---------------------------------------------------------------------------

  // A permit class starts a packet only on an unbound permit, and not again until the sprayer has bound
  // the last one. The token can be back before the packet's first cell leaves the sprayer, while
  // the permit that the packet will take still shows as available.
  assign multicast_allowed = ~permit_classes | (permit_available & ~permit_pending);
  assign permit_wanted     = multicast_ready & permit_classes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      permit_pending <= '0;
    end else begin
      for (int queue = 0; queue < NUM_MCQS; queue++) begin
        logic served;
        logic bound;
        logic missed;
        served = pop_multicast && multicast_index == CLASS_W'(queue) && permit_classes[queue];
        bound  = permit_bound && permit_bound_class == CLASS_W'(queue);
        missed = service_done.valid && service_done.queue_id == mcq_index(CLASS_W'(queue))
                 && service_done.packets == '0;
        if (served) permit_pending[queue] <= 1'b1;
        else if (bound || missed || !permit_classes[queue]) permit_pending[queue] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // List updates
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_count      <= '0;
      back_count       <= '0;
      multicast_ready  <= '0;
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        logic take;
        logic fill;
        take = pop && !pop_multicast && (pop_class == CLASS_W'(class_index));
        fill = refill_valid && (refill_class == CLASS_W'(class_index));
        front_count[class_index] <= front_count[class_index] - FRONT_COUNT_W'(take)
                                    + FRONT_COUNT_W'(fill || append_front[class_index]);
        back_count[class_index]  <= back_count[class_index] - BACK_COUNT_W'(fill)
                                    + BACK_COUNT_W'(append_back[class_index]);
      end

      // Multicast bitmap
      for (int queue = 0; queue < NUM_MCQS; queue++) begin
        if (pop_multicast && multicast_index == CLASS_W'(queue)) multicast_ready[queue] <= 1'b0;
        if (append && append_multicast && append_class == CLASS_W'(queue)) multicast_ready[queue] <= 1'b1;
      end
    end
  end

  // Entries in flops and the RAM ends
  always_ff @(posedge clk) begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      logic                     take;
      logic                     fill;
      logic                     push;
      entry_t                   pushed;
      logic [FRONT_COUNT_W-1:0] slot;
      take   = pop && !pop_multicast && (pop_class == CLASS_W'(class_index));
      fill   = refill_valid && (refill_class == CLASS_W'(class_index));
      push   = fill || append_front[class_index];
      pushed = fill ? back_head[class_index] : append_entry;
      slot   = front_count[class_index] - FRONT_COUNT_W'(take);

      // Shift out the popped head and put the new entry behind the last one
      for (int position = 0; position < FRONT_DEPTH; position++) begin
        if (push && slot == FRONT_COUNT_W'(position)) front[class_index][position] <= pushed;
        else if (take && position < FRONT_DEPTH - 1) front[class_index][position] <= front[class_index][position+1];
      end

      // A fetch of the last cycle delivers the next RAM head
      if (fetch_valid && fetch_class == CLASS_W'(class_index)) back_head[class_index] <= link_read_data;

      if (append_back[class_index]) begin
        back_tail[class_index] <= append_entry.voq;
        if (back_count[class_index] == '0 || (back_count[class_index] == BACK_COUNT_W'(1) && fill)) begin
          back_head[class_index] <= append_entry;
        end
      end
    end

    for (int queue = 0; queue < NUM_MCQS; queue++) begin
      if (append && append_multicast && append_class == CLASS_W'(queue)) multicast_budget[queue] <= token.budget;
    end
  end

  // ---------------------------------------------------------------------------
  // Service requests
  // ---------------------------------------------------------------------------

  // Send at least one packet per service and at most the burst, or no bound as chosen above
  assign request_push = pop;

  always_comb begin
    if (pop_multicast) begin
      request_in.queue_id = mcq_index(multicast_index);
      request_in.budget   = multicast_budget[multicast_index];
    end else begin
      request_in.queue_id = {1'b0, front[pop_class][0].voq};
      request_in.budget   = front[pop_class][0].budget;
    end
    request_in.max_packets = pop_unbound ? 8'd0 : (cfg.ing_burst == '0) ? 8'd1 : cfg.ing_burst;

    // One packet for each permit
    if (pop_multicast && permit_classes[multicast_index]) request_in.max_packets = 8'd1;
  end

  // Three entries let one request leave, one wait and one arrive in every cycle
  bvx_fifo #(
    .DEPTH(REQUEST_DEPTH),
    .WIDTH($bits(request_t))
  ) u_requests (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(request_push),
    .in_ready(request_in_ready),
    .in_data(request_in),
    .out_valid(service.valid),
    .out_ready(service.ready),
    .out_data(request_out),
    .count(request_count)
  );

  assign service.queue_id    = request_out.queue_id;
  assign service.budget      = request_out.budget;
  assign service.max_packets = request_out.max_packets;

endmodule
