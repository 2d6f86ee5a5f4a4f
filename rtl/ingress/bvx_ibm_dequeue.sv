// Ingress queue service engine

module bvx_ibm_dequeue
  import bvx_pkg::*;
  import bvx_ibm_pkg::*;
(
  input  logic                                         clk,
  input  logic                                         rst_n,
  input  cell_size_e                                   cell_size,
  input  logic                                         enable,
  input  logic                                         init_valid,
  input  logic                      [QUEUE_ADDR_W-1:0] init_index,
  input  logic                                         link_valid,
  input  logic                      [     ISLOT_W-1:0] link_from,
  input  logic                      [     ISLOT_W-1:0] link_to,
  input  append_t                                      append,
  input  logic                      [     ISLOT_W-1:0] append_link,
         bvx_service_if.sink                           service,
         bvx_topup_if.sink                             topup,
  input  logic                      [NUM_ADAPTERS-1:0] flush,
  output logic                                         flush_drop,
  input  logic                      [    NUM_MCQS-1:0] mc_pause,
         bvx_icell_if.source                           cells,
         bvx_service_done_if.source                    service_done,
  output logic                                         bank_read,
  output logic                      [     ISLOT_W-1:0] bank_read_slot,
  input  logic                      [      SLOT_W-1:0] bank_read_data,
  output logic                                         release_valid,
  output logic                      [     ISLOT_W-1:0] release_slot,
  output logic                      [     CLASS_W-1:0] release_class,
  output logic                      [      LANE_W-1:0] release_lane,
  output logic                                         active_valid,
  output logic                      [    IQUEUE_W-1:0] active_queue,
  output dequeue_totals_t                              active_totals,
  output logic                                         writeback_valid,
  output logic                      [    IQUEUE_W-1:0] writeback_queue,
  output dequeue_totals_t                              writeback_totals
);

  localparam int unsigned PENDING = ENGINE_WAITING;
  localparam int unsigned OUT_DEPTH = ENGINE_OUT_DEPTH;
  localparam int unsigned READ_STAGES = 4;
  localparam int unsigned OUT_INDEX_W = $clog2(OUT_DEPTH);
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // Service in waiting or in progress
  typedef struct packed {
    logic [IQUEUE_W-1:0]        queue_id;
    logic [SIGNED_BUDGET_W-1:0] budget;
    logic [7:0]                 packets_left;
    logic                       unbounded;
    head_entry_t                head;
    logic [QCOUNT_W-1:0]        enqueued;
  } service_t;

  // End of service report
  typedef struct packed {
    logic [IQUEUE_W-1:0]  queue_id;
    logic [BALANCE_W-1:0] bytes;
    logic [ISLOT_W:0]     cells;
    logic [7:0]           packets;
    logic                 empty;
  } done_t;

  // Output entry, a cell and or an end of service
  typedef struct packed {
    logic          has_cell;
    logic          has_slot;
    ingress_cell_t info;
    logic          has_done;
    done_t         done;
  } out_entry_t;

  // Apply an append to a service of the same queue
  function automatic service_t merge_append(service_t state, append_t event_in);
    service_t result;
    result = state;
    if (event_in.valid && (event_in.queue_id == state.queue_id)) begin
      result.enqueued = event_in.packets;
      if (event_in.to_first) begin
        result.head.info[event_in.sublist]  = event_in.info;
        result.head.known[event_in.sublist] = 1'b1;
      end
    end
    return result;
  endfunction

  // Apply an append to a written-back head entry of the same queue, which holds no count
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic head_entry_t merge_head_append(head_entry_t head, logic [IQUEUE_W-1:0] queue_id,
                                                    append_t event_in);
    head_entry_t result;
    result = head;
    if (event_in.valid && (event_in.queue_id == queue_id) && event_in.to_first) begin
      result.info[event_in.sublist]  = event_in.info;
      result.known[event_in.sublist] = 1'b1;
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Set the packet that a packet-list read found three places behind a start
  function automatic head_entry_t merge_resolve(head_entry_t head, logic valid,
                                                logic [SUBLIST_W-1:0] sublist, packet_info_t info);
    head_entry_t result;
    result = head;
    if (valid) begin
      result.info[sublist]  = info;
      result.known[sublist] = 1'b1;
    end
    return result;
  endfunction

  // Take the queue state that a service of the same queue has just written back
  function automatic service_t merge_writeback(service_t state, logic valid,
                                               logic [IQUEUE_W-1:0] queue_id, head_entry_t head);
    service_t result;
    result = state;
    if (valid && (queue_id == state.queue_id)) result.head = head;
    return result;
  endfunction

  // Clear the empty flag of a pending report on an append to its queue
  function automatic done_t merge_empty(done_t pending_report, logic append_valid,
                                        logic [IQUEUE_W-1:0] append_queue);
    done_t result;
    result = pending_report;
    if (append_valid && (append_queue == pending_report.queue_id)) result.empty = 1'b0;
    return result;
  endfunction

  // Signals
  logic          [   QUEUE_ADDR_W-1:0] request_address;
  logic                                accept;
  logic                                next_flushed;
  logic                                current_flushed;
  logic                                others_waiting;
  logic                                paused;
  logic                                bound_reached;
  logic                                report_full;
  logic                                bound_after_single;
  logic                                follow_on;
  logic                                topup_valid;
  logic          [       IQUEUE_W-1:0] topup_queue;
  logic          [SIGNED_BUDGET_W-1:0] topup_bytes;
  logic          [SIGNED_BUDGET_W-1:0] topup_act_bytes;
  logic          [SIGNED_BUDGET_W-1:0] minus_bytes;
  logic          [SIGNED_BUDGET_W-1:0] budget_sum;
  logic          [SIGNED_BUDGET_W-2:0] budget_majority;
  logic          [SIGNED_BUDGET_W-1:0] budget_carry;
  logic                                topup_act;
  logic          [        PENDING-1:0] topup_pending;
  logic                                topup_loaded;
  logic                                topup_fetch;
  service_t      [        PENDING-1:0] pending_now;
  service_t                            loaded_now;
  logic                                last_wb_valid;
  logic          [       IQUEUE_W-1:0] last_wb_queue;
  head_entry_t                         last_wb_head;
  logic                                older_wb_valid;
  logic          [       IQUEUE_W-1:0] older_wb_queue;
  head_entry_t                         older_wb_head;
  head_entry_t                         head_read;
  packet_info_t  [       SUBLISTS-1:0] first_read;
  logic          [       QCOUNT_W-1:0] enqueued_read;
  append_t                             append_last;
  append_t                             append_older;
  logic          [        ISLOT_W-1:0] append_link_last;
  logic                                append_linked_last;
  logic                                fetch_valid;
  logic          [       IQUEUE_W-1:0] fetch_queue;
  logic          [      BALANCE_W-1:0] fetch_budget;
  logic          [                7:0] fetch_max;
  logic                                read_valid;
  logic          [       IQUEUE_W-1:0] read_queue;
  logic          [      BALANCE_W-1:0] read_budget;
  logic          [                7:0] read_max;
  service_t                            loaded;
  logic          [        PENDING-1:0] pending_valid;
  service_t      [        PENDING-1:0] pending;
  logic          [        PENDING-1:0] pending_valid_next;
  service_t      [        PENDING-1:0] pending_next;
  logic          [                2:0] pending_count;
  logic                                activate;
  logic                                act_valid;
  service_t                            act;
  service_t                            act_next;
  logic          [      BALANCE_W-1:0] served_bytes;
  logic          [          ISLOT_W:0] served_cells;
  logic          [                7:0] served_packets;
  logic          [      BALANCE_W-1:0] served_bytes_next;
  logic          [          ISLOT_W:0] served_cells_next;
  logic          [                7:0] served_packets_next;
  ingress_cell_t                       start_cell;
  logic          [   CELL_INDEX_W-1:0] current_index;
  logic          [      PKT_LEN_W-1:0] current_left;
  logic                                credit;
  logic          [       QCOUNT_W-1:0] next_index;
  logic          [      SUBLIST_W-1:0] next_sublist;
  packet_info_t                        next_info;
  logic                                next_exists;
  logic                                budget_positive;
  logic                                may_start;
  logic                                do_cell;
  logic                                do_start;
  logic                                do_empty;
  logic                                ends;
  logic          [SIGNED_BUDGET_W-1:0] budget_after;
  logic                                continue_after_last;
  logic                                continue_after_single;
  logic                                chain_busy;
  logic          [        ISLOT_W-1:0] chain_slot;
  logic                                chain_last;
  logic          [     CELL_LEN_W-1:0] cell_size_bytes;
  logic                                resolve_valid;
  logic          [      SUBLIST_W-1:0] resolve_sublist;
  logic          [       QCOUNT_W-1:0] resolve_base;
  logic          [       QCOUNT_W-1:0] resolve_enqueued;
  logic          [        ISLOT_W-1:0] resolve_slot;
  logic          [       IQUEUE_W-1:0] resolve_queue;
  logic                                resolve_to_store;
  logic                                found_valid;
  logic          [      SUBLIST_W-1:0] found_sublist;
  logic          [       IQUEUE_W-1:0] found_queue;
  logic                                found_to_store;
  logic                                found_to_writeback;
  logic                                found_forward;
  packet_info_t                        found_forward_info;
  packet_info_t                        pnext_read;
  packet_info_t                        found_info;
  logic                                found_act;
  logic                                wb_valid;
  logic          [       IQUEUE_W-1:0] wb_queue;
  head_entry_t                         wb_head;
  head_entry_t                         wb_final;
  logic                                store_valid;
  logic          [       IQUEUE_W-1:0] store_queue;
  head_entry_t                         store_head;
  head_entry_t                         store_final;
  logic                                issue_valid;
  out_entry_t                          issue_entry;
  logic          [        ISLOT_W-1:0] issue_slot;
  logic          [         LANE_W-1:0] issue_lane;
  logic          [    READ_STAGES-1:1] stage_valid;
  out_entry_t    [    READ_STAGES-1:1] stage_entry;
  logic          [    READ_STAGES-1:1][ISLOT_W-1:0] stage_slot;
  logic          [    READ_STAGES-1:1][LANE_W-1:0] stage_lane;
  logic                                landing_valid;
  out_entry_t                          landing_entry;
  out_entry_t                          issue_next;
  logic          [        ISLOT_W-1:0] issue_slot_next;
  ingress_cell_t                       current_cell;
  logic          [         LANE_W-1:0] current_lane;
  logic                                issue_any;
  done_t                               report;
  out_entry_t    [      OUT_DEPTH-1:0] out_entries;
  logic          [    OUT_INDEX_W-1:0] out_write;
  logic          [    OUT_INDEX_W-1:0] out_read;
  logic          [    OUT_COUNT_W-1:0] out_count;
  logic          [         SLOT_W-1:0] out_data              [OUT_DEPTH];
  out_entry_t                          out_head;
  logic                                out_pop;
  logic                                done_valid;
  done_t                               done_report;

  assign cell_size_bytes = cell_bytes(cell_size);
  assign request_address = service.queue_id;

  // Accept any request while a place is free. A request for a queue already in the
  // engine waits behind the earlier service and takes over its state when it starts.
  always_comb begin
    pending_count = '0;
    for (int index = 0; index < PENDING; index++) pending_count += 3'(pending_valid[index]);
  end

  assign service.ready = enable &&
      ((pending_count + 3'(fetch_valid) + 3'(read_valid)) <= 3'(PENDING - 1));
  assign accept        = service.valid && service.ready;

  // Head table, written at the end of each service
  bvx_ram_1r1w #(
      .DEPTH(NUM_IQUEUES),
      .WIDTH($bits(head_entry_t)),
      .READ_LATENCY(1),
      .PIN_FLOPS(1'b1)
  ) u_head (
      .clk(clk),
      .rst_n(rst_n),
      .write(init_valid || store_valid),
      .write_address(init_valid ? init_index : store_queue),
      .write_data(init_valid ? '0 : store_final),
      .read(accept),
      .read_address(request_address),
      .read_data(head_read)
  );

  // First packet of each sublist that was empty at its append
  for (genvar sub = 0; sub < SUBLISTS; sub++) begin : g_first
    bvx_ram_1r1w #(
        .DEPTH(NUM_IQUEUES),
        .WIDTH(PACKET_INFO_W),
        .READ_LATENCY(1),
        .PIN_FLOPS(1'b1)
    ) u_first (
        .clk(clk),
        .rst_n(rst_n),
        .write(append.valid && append.to_first && (append.sublist == SUBLIST_W'(sub))),
        .write_address(append.queue_id),
        .write_data(append.info),
        .read(accept),
        .read_address(request_address),
        .read_data(first_read[sub])
    );
  end

  // Read copy of the enqueued totals
  bvx_ram_1r1w #(
      .DEPTH(NUM_IQUEUES),
      .WIDTH(QCOUNT_W),
      .READ_LATENCY(1),
      .PIN_FLOPS(1'b1)
  ) u_enqueued (
      .clk(clk),
      .rst_n(rst_n),
      .write(init_valid || append.valid),
      .write_address(init_valid ? init_index : append.queue_id),
      .write_data(init_valid ? '0 : append.packets),
      .read(accept),
      .read_address(request_address),
      .read_data(enqueued_read)
  );

  // Packet after each packet of a sublist. The macro pins are registered, so a read
  // answers two cycles after the start that asks for it.
  bvx_ram_1r1w #(
      .DEPTH(ING_SLOTS),
      .WIDTH(PACKET_INFO_W),
      .READ_LATENCY(1),
      .PIN_FLOPS(1'b1)
  ) u_pnext (
      .clk(clk),
      .rst_n(rst_n),
      .write(append.valid && !append.to_first),
      .write_address(append_link),
      .write_data(append.info),
      .read(do_start),
      .read_address(next_info.head),
      .read_data(pnext_read)
  );

  // Register the request over the two cycles of the table read, and the last two appends
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid  <= 1'b0;
      read_valid   <= 1'b0;
      append_last  <= '0;
      append_older <= '0;
    end else begin
      fetch_valid  <= accept;
      read_valid   <= fetch_valid;
      append_last  <= append;
      append_older <= append_last;
    end
  end

  always_ff @(posedge clk) begin
    fetch_queue  <= service.queue_id;
    fetch_budget <= service.budget;
    fetch_max    <= service.max_packets;
    read_queue   <= fetch_queue;
    read_budget  <= topup_fetch ? fetch_budget + BALANCE_W'(topup_bytes) : fetch_budget;
    read_max     <= fetch_max;
  end

  // Load the queue state, with the write-backs and appends the table read missed in order
  always_comb begin
    loaded              = '0;
    loaded.queue_id     = read_queue;
    loaded.budget       = {1'b0, read_budget};
    loaded.packets_left = read_max;
    loaded.unbounded    = (read_max == '0);
    loaded.head         = head_read;
    loaded.enqueued     = enqueued_read;
    for (int sub = 0; sub < SUBLISTS; sub++) begin
      if (!head_read.known[sub]) loaded.head.info[sub] = first_read[sub];
    end
    loaded = merge_writeback(loaded, older_wb_valid, older_wb_queue, older_wb_head);
    loaded = merge_append(loaded, append_older);
    loaded = merge_writeback(loaded, last_wb_valid, last_wb_queue, last_wb_head);
    loaded = merge_append(loaded, append_last);
  end

  // Keep the last two write-backs for a request whose table read met them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_wb_valid  <= 1'b0;
      older_wb_valid <= 1'b0;
    end else begin
      last_wb_valid  <= store_valid;
      older_wb_valid <= last_wb_valid;
    end
  end

  always_ff @(posedge clk) begin
    last_wb_queue  <= store_queue;
    last_wb_head   <= store_final;
    older_wb_queue <= last_wb_queue;
    older_wb_head  <= last_wb_head;
  end

  // Register each credit top-up, then add it to exactly one service of its queue: the
  // active one, else the oldest waiting one, else the one being loaded, else the one in
  // the first cycle of its table read
  always_ff @(posedge clk) begin
    if (!rst_n) topup_valid <= 1'b0;
    else topup_valid <= topup.valid;
  end

  always_ff @(posedge clk) begin
    topup_queue <= topup.queue_id;
    topup_bytes <= SIGNED_BUDGET_W'(topup.bytes);
  end

  always_comb begin
    logic taken;
    topup_act     = topup_valid && act_valid && (act.queue_id == topup_queue);
    taken         = topup_act;
    topup_pending = '0;
    for (int index = 0; index < PENDING; index++) begin
      if (!taken && topup_valid && pending_valid[index] && (pending[index].queue_id == topup_queue)) begin
        topup_pending[index] = 1'b1;
        taken = 1'b1;
      end
    end
    topup_loaded = !taken && topup_valid && read_valid && (read_queue == topup_queue);
    topup_fetch  = !taken && !topup_loaded && topup_valid && fetch_valid &&
                   (fetch_queue == topup_queue);
  end

  // Waiting services as of this cycle, with write-backs and top-ups of their queue
  always_comb begin
    for (int index = 0; index < PENDING; index++) begin
      pending_now[index] = merge_writeback(pending[index], store_valid, store_queue, store_final);
      pending_now[index] = merge_writeback(pending_now[index], wb_valid, wb_queue, wb_final);
      if (topup_pending[index])
        pending_now[index].budget = pending[index].budget + topup_bytes;
    end
    loaded_now = merge_writeback(loaded, store_valid, store_queue, store_final);
    loaded_now = merge_writeback(loaded_now, wb_valid, wb_queue, wb_final);
    if (topup_loaded) loaded_now.budget = loaded.budget + topup_bytes;
  end

  // Move waiting services forward, watching appends
  assign activate = pending_valid[0] && (!act_valid || ends);

  always_comb begin
    pending_valid_next = pending_valid;
    for (int index = 0; index < PENDING; index++) begin
      pending_next[index] = merge_append(pending_now[index], append);
    end
    if (activate) begin
      for (int index = 0; index < PENDING - 1; index++) begin
        pending_valid_next[index] = pending_valid[index+1];
        pending_next[index]       = merge_append(pending_now[index+1], append);
      end
      pending_valid_next[PENDING-1] = 1'b0;
    end
    if (read_valid) begin
      for (int index = PENDING - 1; index >= 0; index--) begin
        if (!pending_valid_next[index] && ((index == 0) || pending_valid_next[index-1])) begin
          pending_valid_next[index] = 1'b1;
          pending_next[index]       = merge_append(loaded_now, append);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= '0;
    end else begin
      pending_valid <= pending_valid_next;
    end
  end

  always_ff @(posedge clk) pending <= pending_next;

  // Choose the step of this cycle
  assign credit          = ((OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'(issue_valid) +
                            (OUT_COUNT_W + 1)'($countones(stage_valid)))
                           < (OUT_COUNT_W + 1)'(OUT_DEPTH);
  assign next_index = act.head.totals.packets;
  assign next_sublist = act.head.sublist;
  assign next_info = act.head.info[next_sublist];
  assign next_exists = (act.enqueued != next_index);
  assign budget_positive = !act.budget[SIGNED_BUDGET_W-1] && (act.budget != '0);

  // A service with no packet bound gives way at a packet boundary to any waiting request,
  // and before its report fields could wrap
  assign others_waiting = pending_valid[0] || read_valid;
  assign report_full = (served_cells >= (ISLOT_W + 1)'(2 ** (ISLOT_W + 1) - 2 * MAX_CELLS)) ||
                       (served_bytes >= BALANCE_W'(2 ** BALANCE_W - 2 * MAX_PACKET));

  // Stop a multicast service at the next packet boundary while its class is paused. Its request
  // can leave the dispatcher just before the pause arrives, so the check is made at every start.
  assign paused = act.queue_id[IQUEUE_W-1] && mc_pause[act.queue_id[CLASS_W-1:0]];

  assign bound_reached = paused || (act.unbounded ?
      ((others_waiting && (served_packets != '0)) || report_full) : (act.packets_left == '0));
  assign bound_after_single = paused || (act.unbounded ? (others_waiting || report_full)
                                                       : (act.packets_left <= 8'd1));
  assign may_start = next_exists && budget_positive && !bound_reached;

  // Drop a unicast packet toward a flushed adapter whole when its service reaches it: its
  // slots go back and no cell leaves, and the report counts it as served
  assign next_flushed = !next_info.multicast && flush[next_info.dst_adapter];
  assign do_cell = act_valid && credit && chain_busy;
  assign do_start = act_valid && credit && !chain_busy && may_start;
  assign do_empty = act_valid && credit && !chain_busy && !may_start;
  assign budget_after = act.budget - SIGNED_BUDGET_W'(next_info.bytes);

  // Take the packet and add a top-up in one carry-save step and one adder, since the
  // packet length comes late from the descriptor select. The borrow of the subtraction
  // enters as the carry into bit 0.
  assign topup_act_bytes = topup_act ? topup_bytes : '0;
  assign minus_bytes     = ~SIGNED_BUDGET_W'(next_info.bytes);
  assign budget_sum      = act.budget ^ minus_bytes ^ topup_act_bytes;
  assign budget_majority = (act.budget[SIGNED_BUDGET_W-2:0] & minus_bytes[SIGNED_BUDGET_W-2:0]) |
                           (act.budget[SIGNED_BUDGET_W-2:0] & topup_act_bytes[SIGNED_BUDGET_W-2:0]) |
                           (minus_bytes[SIGNED_BUDGET_W-2:0] & topup_act_bytes[SIGNED_BUDGET_W-2:0]);
  assign budget_carry    = {budget_majority, 1'b1};

  // Decide at the last cell whether another packet follows at once
  assign continue_after_last = next_exists && budget_positive && !bound_reached;
  assign continue_after_single = ((act.enqueued - next_index) >= QCOUNT_W'(2)) &&
                                 !budget_after[SIGNED_BUDGET_W-1] && (budget_after != '0) &&
                                 !bound_after_single;
  assign ends = do_empty || (do_cell && chain_last && !continue_after_last) ||
                (do_start && (next_info.cells == CELLS_W'(1)) && !continue_after_single);

  // Cells of the packet in progress
  bvx_ibm_chain u_chain (
      .clk(clk),
      .rst_n(rst_n),
      .link_valid(link_valid),
      .link_from(link_from),
      .link_to(link_to),
      .start(do_start),
      .start_head(next_info.head),
      .start_second(next_info.second),
      .start_third(next_info.third),
      .start_tail(next_info.tail),
      .start_cells(next_info.cells),
      .advance(do_cell),
      .busy(chain_busy),
      .slot(chain_slot),
      .last(chain_last)
  );

  // Take the packet three places behind from the packet list. Only a link written in the
  // cycle of the read can be missed, because a later append of that packet goes to the
  // first-packet table once its predecessor has started.
  always_ff @(posedge clk) begin
    append_link_last   <= append_link;
    append_linked_last <= append.valid && !append.to_first;
  end

  assign found_info = found_forward ? found_forward_info : pnext_read;

  // Route the read to the service of its queue, and to the write-back of a service that
  // ended while it was in flight
  assign found_act = found_valid && act_valid && (act.queue_id == found_queue);

  // Next state of the service in progress
  always_comb begin
    act_next            = act;
    served_bytes_next   = served_bytes;
    served_cells_next   = served_cells;
    served_packets_next = served_packets;
    act_next.head = merge_resolve(act.head, found_act, found_sublist, found_info);
    if (do_start) begin
      act_next.head.known[next_sublist] = 1'b0;
      act_next.head.sublist        = following_sublist(next_sublist);
      act_next.head.totals.packets = act.head.totals.packets + 1'b1;
      act_next.budget              = budget_sum + budget_carry;
      if (!act.unbounded) act_next.packets_left = act.packets_left - 1'b1;
      served_bytes_next            = served_bytes + BALANCE_W'(next_info.bytes);
      if (served_packets != '1) served_packets_next = served_packets + 1'b1;
    end
    if (topup_act && !do_start) act_next.budget = act.budget + topup_bytes;
    if (do_start || do_cell) begin
      act_next.head.totals.cells = act.head.totals.cells + 1'b1;
      served_cells_next          = served_cells + 1'b1;
    end
    act_next = merge_append(act_next, append);
  end

  // End of service report
  always_comb begin
    report          = '0;
    report.queue_id = act.queue_id;
    report.bytes    = served_bytes_next;
    report.cells    = served_cells_next;
    report.packets  = served_packets_next;
    report.empty    = (act.enqueued == act_next.head.totals.packets);
    report          = merge_empty(report, append.valid, append.queue_id);
  end

  // Advance the service in progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_valid            <= 1'b0;
      wb_valid             <= 1'b0;
      store_valid          <= 1'b0;
      resolve_valid        <= 1'b0;
      found_valid          <= 1'b0;
    end else begin
      if (activate) act_valid <= 1'b1;
      else if (ends) act_valid <= 1'b0;
      wb_valid             <= ends;
      store_valid          <= wb_valid;
      resolve_valid        <= do_start;
      found_valid          <= resolve_valid &&
                              ((resolve_enqueued - resolve_base) >= QCOUNT_W'(SUBLISTS + 1));
    end
  end

  // Follow each packet-list read, with the write that it missed
  always_ff @(posedge clk) begin
    resolve_sublist    <= next_sublist;
    resolve_base       <= next_index;
    resolve_enqueued   <= act_next.enqueued;
    resolve_slot       <= next_info.head;
    resolve_queue      <= act.queue_id;
    resolve_to_store   <= ends && !follow_on;
    found_sublist      <= resolve_sublist;
    found_queue        <= resolve_queue;
    found_to_store     <= resolve_to_store;
    found_to_writeback <= !resolve_to_store && ends && !follow_on;
    found_forward      <= append_linked_last && (append_link_last == resolve_slot);
    found_forward_info <= append_last.info;
  end

  // A service that follows one of its own queue continues from that service's state
  assign follow_on = activate && act_valid && (pending[0].queue_id == act.queue_id);

  always_ff @(posedge clk) begin
    if (activate) begin
      act <= merge_append(pending_now[0], append);
      if (follow_on) begin
        act.head     <= act_next.head;
        act.enqueued <= act_next.enqueued;
      end
      served_bytes   <= '0;
      served_cells   <= '0;
      served_packets <= '0;
    end else begin
      act            <= act_next;
      served_bytes   <= served_bytes_next;
      served_cells   <= served_cells_next;
      served_packets <= served_packets_next;
    end
    if (ends) begin
      wb_queue <= act_next.queue_id;
      wb_head  <= act_next.head;
    end
  end

  // Track the packet in progress
  always_ff @(posedge clk) begin
    if (!rst_n) current_flushed <= 1'b0;
    else if (do_start) current_flushed <= next_flushed;
  end

  always_ff @(posedge clk) begin
    if (do_start) begin
      current_cell  <= start_cell;
      current_lane  <= next_info.src_lane;
      current_index <= CELL_INDEX_W'(1);
      current_left  <= next_info.bytes - PKT_LEN_W'(cell_size_bytes);
    end else if (do_cell) begin
      current_index <= current_index + 1'b1;
      current_left  <= current_left - PKT_LEN_W'(cell_size_bytes);
    end
  end

  // Finish the written-back state with the packet-list reads of its last two starts, and
  // store it in the head table a cycle later with the appends of that cycle
  assign wb_final    = merge_resolve(wb_head, found_valid && found_to_writeback, found_sublist,
                                     found_info);
  assign store_final = merge_resolve(store_head, found_valid && found_to_store, found_sublist,
                                     found_info);

  always_ff @(posedge clk) begin
    store_queue <= wb_queue;
    store_head  <= merge_head_append(wb_final, wb_queue, append);
  end

  // Totals for the enqueue side
  assign active_valid     = act_valid;
  assign active_queue     = act.queue_id;
  assign active_totals    = act.head.totals;
  assign writeback_valid  = wb_valid;
  assign writeback_queue  = wb_queue;
  assign writeback_totals = wb_head.totals;

  // Build the first cell of the next packet
  always_comb begin
    start_cell              = '0;
    start_cell.queue_id     = act.queue_id;
    start_cell.packet_bytes = next_info.bytes;
    start_cell.first        = 1'b1;
    start_cell.last         = (next_info.cells == CELLS_W'(1));
    start_cell.length       = start_cell.last ? CELL_LEN_W'(next_info.bytes) : cell_size_bytes;
    start_cell.dst_port     = next_info.dst_port;
    start_cell.dst_adapter  = next_info.dst_adapter;
    start_cell.dst_lane     = next_info.dst_lane;
    start_cell.tclass       = next_info.tclass;
    start_cell.multicast    = next_info.multicast;
    start_cell.mc_group     = next_info.mc_group;
  end

  // Build the issued entry
  always_comb begin
    issue_next          = '0;
    issue_slot_next     = chain_slot;
    issue_next.has_done = ends;
    issue_next.done     = report;
    if (do_start) begin
      issue_slot_next     = next_info.head;
      issue_next.has_cell = !next_flushed;
      issue_next.has_slot = 1'b1;
      issue_next.info     = start_cell;
    end else if (do_cell) begin
      issue_next.has_cell        = !current_flushed;
      issue_next.has_slot        = 1'b1;
      issue_next.info            = current_cell;
      issue_next.info.cell_index = current_index;
      issue_next.info.first      = 1'b0;
      issue_next.info.last       = chain_last;
      issue_next.info.length     = chain_last ? CELL_LEN_W'(current_left) : cell_size_bytes;
    end
  end

  assign issue_any      = do_start || do_cell || do_empty;
  assign bank_read      = (do_start && !next_flushed) || (do_cell && !current_flushed);
  assign flush_drop     = do_start && next_flushed;
  assign bank_read_slot = issue_slot_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
    end else begin
      issue_valid <= issue_any;
    end
  end

  always_ff @(posedge clk) begin
    issue_entry      <= issue_next;
    issue_entry.done <= merge_empty(issue_next.done, append.valid, append.queue_id);
    issue_slot       <= issue_slot_next;
    issue_lane       <= do_start ? next_info.src_lane : current_lane;
  end

  // Follow the cell buffer read, which the buffer manager delays by two cycles and the
  // macro pin flops by one more
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[READ_STAGES-2:1], issue_valid};
    end
  end

  always_ff @(posedge clk) begin
    stage_entry[1]      <= issue_entry;
    stage_entry[1].done <= merge_empty(issue_entry.done, append.valid, append.queue_id);
    stage_slot[1]       <= issue_slot;
    stage_lane[1]       <= issue_lane;
    for (int stage = 2; stage < READ_STAGES; stage++) begin
      stage_entry[stage]      <= stage_entry[stage-1];
      stage_entry[stage].done <= merge_empty(stage_entry[stage-1].done, append.valid, append.queue_id);
      stage_slot[stage]       <= stage_slot[stage-1];
      stage_lane[stage]       <= stage_lane[stage-1];
    end
  end

  assign landing_valid = stage_valid[READ_STAGES-1];
  assign landing_entry = stage_entry[READ_STAGES-1];

  // Free each slot once its data has been read
  assign release_valid = landing_valid && landing_entry.has_slot;
  assign release_slot  = stage_slot[READ_STAGES-1];
  assign release_class = landing_entry.info.tclass;
  assign release_lane  = stage_lane[READ_STAGES-1];

  // Output queue with cell data
  assign out_head = out_entries[out_read];
  assign out_pop = (out_count != '0) && (!out_head.has_cell || cells.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_write <= '0;
      out_read  <= '0;
      out_count <= '0;
    end else begin
      if (landing_valid) out_write <= out_write + 1'b1;
      if (out_pop) out_read <= out_read + 1'b1;
      out_count <= out_count + OUT_COUNT_W'(landing_valid) - OUT_COUNT_W'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < OUT_DEPTH; index++) begin
      out_entries[index].done <=
          merge_empty(out_entries[index].done, append.valid, append.queue_id);
    end
    if (landing_valid) begin
      out_entries[out_write]      <= landing_entry;
      out_entries[out_write].done <= merge_empty(landing_entry.done, append.valid, append.queue_id);
      out_data[out_write]         <= bank_read_data;
    end
  end

  assign cells.valid = (out_count != '0) && out_head.has_cell;
  assign cells.info  = out_head.info;
  assign cells.data  = out_data[out_read];

  // Report the end of a service after its last cell has gone
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= out_pop && out_head.has_done;
    end
  end

  always_ff @(posedge clk) done_report <= merge_empty(out_head.done, append.valid, append.queue_id);

  assign service_done.valid = done_valid;
  assign service_done.queue_id = done_report.queue_id;
  assign service_done.bytes = done_report.bytes;
  assign service_done.cells = done_report.cells;
  assign service_done.packets = done_report.packets;
  assign service_done.empty    = done_report.empty && !(append.valid && (append.queue_id == done_report.queue_id));

endmodule
