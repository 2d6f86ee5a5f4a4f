// Dispatcher ready lists and service selection

module bvx_dsp_ready
  import bvx_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  config_t              cfg,
  input  logic [NUM_MCQS-1:0]  mc_pause,
  bvx_token_if.sink            token,
  bvx_service_if.source        service,
  bvx_service_done_if.sink     service_done
);

  localparam int unsigned COUNT_W = IQUEUE_W + 1;
  localparam int unsigned DEFICIT_W = 26;
  localparam int unsigned QUANTUM_SHIFT = 14;
  localparam int unsigned REQUEST_DEPTH = 3;
  localparam int unsigned REQUEST_COUNT_W = $clog2(REQUEST_DEPTH + 1);
  localparam int unsigned SERVICE_COUNT_W = $clog2(NUM_IQUEUES + 1);

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  // Service request as queued toward the buffer manager
  typedef struct packed {
    logic [IQUEUE_W-1:0]  queue_id;
    logic [BALANCE_W-1:0] budget;
    logic [7:0]           max_packets;
  } request_t;

  // Unicast list per class
  logic [NUM_CLASSES-1:0][IQUEUE_W-1:0] head;
  logic [NUM_CLASSES-1:0][IQUEUE_W-1:0] second;
  logic [NUM_CLASSES-1:0][IQUEUE_W-1:0] tail;
  logic [NUM_CLASSES-1:0][COUNT_W-1:0]  count;
  logic [NUM_CLASSES-1:0]               second_from_ram;
  logic [NUM_CLASSES-1:0][IQUEUE_W-1:0] second_now;

  // Multicast queues wait in a bitmap
  logic [NUM_MCQS-1:0] multicast_ready;
  logic [NUM_MCQS-1:0] multicast_open;

  // Next pointers and budgets
  logic                 next_write;
  logic [IQUEUE_W-1:0]  next_write_queue;
  logic [IQUEUE_W-1:0]  next_write_data;
  logic                 next_read;
  logic [IQUEUE_W-1:0]  next_read_queue;
  logic [IQUEUE_W-1:0]  next_read_data;
  logic [BALANCE_W-1:0] budget_read_data;

  // Token intake
  logic                 append;
  logic [CLASS_W-1:0]   append_class;
  logic                 append_multicast;

  // Selection
  logic                   request_room;
  logic [NUM_CLASSES-1:0] class_busy;
  logic                   unicast_busy;
  logic                   multicast_busy;
  logic                   choose_multicast;
  logic                   split_found;
  logic                   choose_any;
  logic [CLASS_W-1:0]     chosen_class;
  logic                   class_found;
  logic [CLASS_W-1:0]     multicast_index;
  logic                   multicast_found;
  logic                   pop;
  logic                   pop_multicast;
  logic [CLASS_W-1:0]     pop_class;
  logic [IQUEUE_W-1:0]    pop_queue;

  // Burst choice
  logic [SERVICE_COUNT_W-1:0] services_open;
  logic [NUM_CLASSES-1:0]     class_single;
  logic                       unicast_single;
  logic                       multicast_single;
  logic                       pop_alone;

  // Request stage
  logic                       pending_valid;
  logic                       request_in_ready;
  logic [IQUEUE_W-1:0]        pending_queue;
  logic                       pending_alone;
  request_t                   pending_request;
  logic [REQUEST_COUNT_W-1:0] request_count;
  request_t                   request_out;

  // ---------------------------------------------------------------------------
  // Token intake
  // ---------------------------------------------------------------------------

  assign append           = token.valid;
  assign append_multicast = token.queue_id[IQUEUE_W-1];
  assign append_class     = token.queue_id[CLASS_W-1:0];

  bvx_ram_1r1w #(
    .DEPTH(NUM_IQUEUES),
    .WIDTH(BALANCE_W),
    .READ_LATENCY(1)
  ) u_budget (
    .clk(clk),
    .rst_n(rst_n),
    .write(append),
    .write_address(token.queue_id),
    .write_data(token.budget),
    .read(pop),
    .read_address(pop_queue),
    .read_data(budget_read_data)
  );

  bvx_ram_1r1w #(
    .DEPTH(NUM_IQUEUES),
    .WIDTH(IQUEUE_W),
    .READ_LATENCY(1)
  ) u_next (
    .clk(clk),
    .rst_n(rst_n),
    .write(next_write),
    .write_address(next_write_queue),
    .write_data(next_write_data),
    .read(next_read),
    .read_address(next_read_queue),
    .read_data(next_read_data)
  );

  // Second entry comes from the pointer read of the previous cycle
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_second
    assign second_now[class_index] = second_from_ram[class_index] ? next_read_data : second[class_index];
  end

  // ---------------------------------------------------------------------------
  // Selection: unicast or multicast, then class, then the head of its list
  // ---------------------------------------------------------------------------

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_busy
    assign class_busy[class_index] = (count[class_index] != '0);
  end

  // A multicast class waits while any adapter reports backpressure for it
  assign multicast_open = multicast_ready & ~mc_pause;
  assign unicast_busy   = (class_busy != '0);
  assign multicast_busy = (multicast_open != '0);
  assign request_room   = (32'(request_count) + 32'(pending_valid) < REQUEST_DEPTH);
  assign choose_any     = cfg.run && request_room && (unicast_busy || multicast_busy);

  bvx_dsp_class #(
    .N(NUM_CLASSES),
    .DEFICIT_W(DEFICIT_W),
    .QUANTUM_SHIFT(QUANTUM_SHIFT)
  ) u_class (
    .clk(clk),
    .rst_n(rst_n),
    .busy(class_busy),
    .strict(cfg.ing_class_strict),
    .weight(cfg.ing_class_weight),
    .choose(choose_any && split_found && !choose_multicast),
    .chosen(chosen_class),
    .found(class_found),
    .charge(service_done.valid && !service_done.queue_id[IQUEUE_W-1]),
    .charge_index(service_done.queue_id[CLASS_W-1:0]),
    .charge_bytes(service_done.bytes)
  );

  bvx_dsp_class #(
    .N(2),
    .DEFICIT_W(DEFICIT_W),
    .QUANTUM_SHIFT(QUANTUM_SHIFT)
  ) u_split (
    .clk(clk),
    .rst_n(rst_n),
    .busy({multicast_busy, unicast_busy}),
    .strict(2'b00),
    .weight({cfg.ing_multicast_weight, cfg.ing_unicast_weight}),
    .choose(choose_any),
    .chosen(choose_multicast),
    .found(split_found),
    .charge(service_done.valid),
    .charge_index(service_done.queue_id[IQUEUE_W-1]),
    .charge_bytes(service_done.bytes)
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
    .strict(cfg.ing_class_strict),
    .weight(cfg.ing_class_weight),
    .choose(choose_any && split_found && choose_multicast),
    .chosen(multicast_index),
    .found(multicast_found),
    .charge(service_done.valid && service_done.queue_id[IQUEUE_W-1]),
    .charge_index(service_done.queue_id[CLASS_W-1:0]),
    .charge_bytes(service_done.bytes)
  );

  assign pop_multicast = choose_any && split_found && choose_multicast && multicast_found;
  assign pop           = pop_multicast || (choose_any && split_found && !choose_multicast && class_found);
  assign pop_class     = chosen_class;
  assign pop_queue     = pop_multicast ? mcq_index(multicast_index) : head[chosen_class];

  // Count services between pop and done, since their tokens may compete again
  always_ff @(posedge clk) begin
    if (!rst_n) services_open <= '0;
    else if (pop && !service_done.valid) services_open <= services_open + 1'b1;
    else if (!pop && service_done.valid) services_open <= services_open - 1'b1;
  end

  // Find a pop that leaves every list empty with no other service open
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_single
    assign class_single[class_index] = (count[class_index] == COUNT_W'(1));
  end

  assign unicast_single   = ((class_busy & (class_busy - 1'b1)) == '0) && ((class_busy & ~class_single) == '0);
  assign multicast_single = (multicast_open & (multicast_open - 1'b1)) == '0;
  assign pop_alone        = pop && !append && unicast_single && multicast_single
                            && !(unicast_busy && multicast_busy) && (services_open == '0);

  // ---------------------------------------------------------------------------
  // List updates
  // ---------------------------------------------------------------------------

  always_comb begin
    next_write       = 1'b0;
    next_write_queue = tail[append_class];
    next_write_data  = token.queue_id;
    next_read        = 1'b0;
    next_read_queue  = second_now[pop_class];

    // Link behind the tail when the list already holds two or more
    if (append && !append_multicast && count[append_class] >= COUNT_W'(2)
        && !(pop && !pop_multicast && pop_class == append_class && count[append_class] == COUNT_W'(2))) begin
      next_write = 1'b1;
    end

    // Fetch the entry behind the new head
    if (pop && !pop_multicast && count[pop_class] >= COUNT_W'(3)) next_read = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count           <= '0;
      second_from_ram <= '0;
      head            <= '0;
      second          <= '0;
      tail            <= '0;
      multicast_ready <= '0;
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        logic                take;
        logic                give;
        logic [COUNT_W-1:0]  size;
        take = pop && !pop_multicast && (pop_class == CLASS_W'(class_index));
        give = append && !append_multicast && (append_class == CLASS_W'(class_index));
        size = count[class_index];

        // Settle a second entry read last cycle
        if (second_from_ram[class_index]) begin
          second[class_index]          <= next_read_data;
          second_from_ram[class_index] <= 1'b0;
        end

        if (take && give) begin
          if (size == COUNT_W'(1)) begin
            head[class_index] <= token.queue_id;
          end else if (size == COUNT_W'(2)) begin
            head[class_index]            <= second_now[class_index];
            second[class_index]          <= token.queue_id;
            second_from_ram[class_index] <= 1'b0;
          end else begin
            head[class_index]            <= second_now[class_index];
            second_from_ram[class_index] <= 1'b1;
          end
          tail[class_index] <= token.queue_id;
        end else if (take) begin
          head[class_index]  <= second_now[class_index];
          count[class_index] <= size - 1'b1;
          if (size >= COUNT_W'(3)) second_from_ram[class_index] <= 1'b1;
        end else if (give) begin
          if (size == COUNT_W'(0)) head[class_index] <= token.queue_id;
          if (size == COUNT_W'(1)) begin
            second[class_index]          <= token.queue_id;
            second_from_ram[class_index] <= 1'b0;
          end
          tail[class_index]  <= token.queue_id;
          count[class_index] <= size + 1'b1;
        end
      end

      // Multicast bitmap
      for (int queue = 0; queue < NUM_MCQS; queue++) begin
        if (pop_multicast && multicast_index == CLASS_W'(queue)) multicast_ready[queue] <= 1'b0;
        if (append && append_multicast && append_class == CLASS_W'(queue)) multicast_ready[queue] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Service requests
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
      pending_alone <= 1'b0;
    end else begin
      pending_valid <= pop;
      if (pop) pending_alone <= pop_alone;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) pending_queue <= pop_queue;
  end

  // Send at least one packet per service, and up to 255 when no other token waits or is in service.
  // The burst bound only shares the links among queues, and a lone queue held to cfg.ing_burst spends
  // half its cycles on the token round trip. A class that becomes eligible later waits at most for
  // one service of 255 packets plus the requests already queued.
  always_comb begin
    pending_request.queue_id    = pending_queue;
    pending_request.budget      = budget_read_data;
    pending_request.max_packets = pending_alone ? 8'd255 : (cfg.ing_burst == '0) ? 8'd1 : cfg.ing_burst;
  end

  // Three entries let one request leave, one wait and one arrive in every cycle
  bvx_fifo #(
    .DEPTH(REQUEST_DEPTH),
    .WIDTH($bits(request_t))
  ) u_requests (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(pending_valid),
    .in_ready(request_in_ready),
    .in_data(pending_request),
    .out_valid(service.valid),
    .out_ready(service.ready),
    .out_data(request_out),
    .count(request_count)
  );

  assign service.queue_id    = request_out.queue_id;
  assign service.budget      = request_out.budget;
  assign service.max_packets = request_out.max_packets;

endmodule
