// Ingress enqueue pipeline

module bvx_ibm_enqueue
  import bvx_pkg::*;
  import bvx_ibm_pkg::*;
(
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic                               init_valid,
  input  logic            [QUEUE_ADDR_W-1:0] init_index,
  input  logic                               packet_valid,
  input  logic            [    IQUEUE_W-1:0] packet_queue,
  input  packet_info_t                       packet_info,
  input  logic                               admit_enable,
  input  logic            [NUM_ADAPTERS-1:0] flush,
  input  logic            [ NUM_CLASSES-1:0] lossless,
  input  logic            [ NUM_CLASSES-1:0][ICOUNT_W-1:0] voq_limit,
  input  logic                               active_valid,
  input  logic            [    IQUEUE_W-1:0] active_queue,
  input  dequeue_totals_t                    active_totals,
  input  logic                               writeback_valid,
  input  logic            [    IQUEUE_W-1:0] writeback_queue,
  input  dequeue_totals_t                    writeback_totals,
  output append_t                            append,
  output logic            [     ISLOT_W-1:0] append_link,
  output logic            [    QCOUNT_W-1:0] occupancy,
  output logic                               refused,
  output logic            [     ISLOT_W-1:0] refused_head,
  output logic            [     ISLOT_W-1:0] refused_second,
  output logic            [     ISLOT_W-1:0] refused_third,
  output logic            [     ISLOT_W-1:0] refused_tail,
  output logic            [     CELLS_W-1:0] refused_cells,
  output logic            [     CLASS_W-1:0] refused_tclass,
  output logic            [      LANE_W-1:0] refused_lane,
  output logic                               refused_voq,
  output logic                               refused_flush
);

  logic                               accept;
  logic            [    IQUEUE_W-1:0] accept_queue;
  packet_info_t                       accept_info;
  logic                               early_valid;
  logic            [    IQUEUE_W-1:0] early_queue;
  packet_info_t                       early_info;
  logic                               stage_valid;
  logic            [    IQUEUE_W-1:0] stage_queue;
  packet_info_t                       stage_info;
  tail_entry_t                        tail_read;
  tail_entry_t                        tail_current;
  tail_entry_t                        tail_next;
  dequeue_totals_t                    totals_read;
  dequeue_totals_t                    totals_current;
  logic                               last_valid;
  logic            [    IQUEUE_W-1:0] last_queue;
  tail_entry_t                        last_entry;
  logic                               older_valid;
  logic            [    IQUEUE_W-1:0] older_queue;
  tail_entry_t                        older_entry;
  logic                               settled_valid;
  logic            [    IQUEUE_W-1:0] settled_queue;
  dequeue_totals_t                    settled_totals;
  logic                               settled_older_valid;
  logic            [    IQUEUE_W-1:0] settled_older_queue;
  dequeue_totals_t                    settled_older_totals;
  logic            [    QCOUNT_W-1:0] queued;
  logic            [   SUBLIST_W-1:0] sublist;
  logic                               tail_write;
  logic            [QUEUE_ADDR_W-1:0] tail_address;
  tail_entry_t                        tail_data;
  logic                               totals_write;
  logic            [QUEUE_ADDR_W-1:0] totals_address;
  dequeue_totals_t                    totals_data;
  logic            [    ICOUNT_W-1:0] voq_before;
  logic            [    ICOUNT_W-1:0] stage_cells;
  logic                               stage_lossless;
  logic                               over_voq;
  logic                               admitted;

  // Take good packets, and decide two cycles later when the table reads answer
  assign accept       = packet_valid;
  assign accept_queue = packet_queue;
  assign accept_info  = packet_info;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_valid <= 1'b0;
      stage_valid <= 1'b0;
    end else begin
      early_valid <= accept;
      stage_valid <= early_valid;
    end
  end

  always_ff @(posedge clk) begin
    early_queue <= accept_queue;
    early_info  <= accept_info;
    stage_queue <= early_queue;
    stage_info  <= early_info;
  end

  // Tail table, written by this pipeline only
  assign tail_write   = init_valid || admitted;
  assign tail_address = init_valid ? init_index : stage_queue;
  assign tail_data    = init_valid ? '0 : tail_next;

  bvx_ram_1r1w #(
      .DEPTH(NUM_IQUEUES),
      .WIDTH($bits(tail_entry_t)),
      .READ_LATENCY(1),
      .PIN_FLOPS(1'b1)
  ) u_tail (
      .clk(clk),
      .rst_n(rst_n),
      .write(tail_write),
      .write_address(tail_address),
      .write_data(tail_data),
      .read(accept),
      .read_address(accept_queue),
      .read_data(tail_read)
  );

  // Read copy of the dequeue totals
  assign totals_write   = init_valid || writeback_valid;
  assign totals_address = init_valid ? init_index : writeback_queue;
  assign totals_data    = init_valid ? '0 : writeback_totals;

  bvx_ram_1r1w #(
      .DEPTH(NUM_IQUEUES),
      .WIDTH($bits(dequeue_totals_t)),
      .READ_LATENCY(1),
      .PIN_FLOPS(1'b1)
  ) u_totals (
      .clk(clk),
      .rst_n(rst_n),
      .write(totals_write),
      .write_address(totals_address),
      .write_data(totals_data),
      .read(accept),
      .read_address(accept_queue),
      .read_data(totals_read)
  );

  // Forward the tail entries written in the two cycles that the read missed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid          <= 1'b0;
      older_valid         <= 1'b0;
      settled_valid       <= 1'b0;
      settled_older_valid <= 1'b0;
    end else begin
      last_valid          <= admitted;
      older_valid         <= last_valid;
      settled_valid       <= writeback_valid;
      settled_older_valid <= settled_valid;
    end
  end

  always_ff @(posedge clk) begin
    last_queue           <= stage_queue;
    last_entry           <= tail_next;
    older_queue          <= last_queue;
    older_entry          <= last_entry;
    settled_queue        <= writeback_queue;
    settled_totals       <= writeback_totals;
    settled_older_queue  <= settled_queue;
    settled_older_totals <= settled_totals;
  end

  always_comb begin
    if (last_valid && (last_queue == stage_queue)) tail_current = last_entry;
    else if (older_valid && (older_queue == stage_queue)) tail_current = older_entry;
    else tail_current = tail_read;
  end

  // Take the dequeue totals as of the start of this cycle
  always_comb begin
    if (active_valid && (active_queue == stage_queue)) totals_current = active_totals;
    else if (writeback_valid && (writeback_queue == stage_queue)) totals_current = writeback_totals;
    else if (settled_valid && (settled_queue == stage_queue)) totals_current = settled_totals;
    else if (settled_older_valid && (settled_older_queue == stage_queue))
      totals_current = settled_older_totals;
    else totals_current = totals_read;
  end

  // Admit the whole packet against its queue limit, which needs the queue occupancy of
  // the tail entry, so it stays at the packet end
  assign voq_before     = tail_current.cells - totals_current.cells;
  assign stage_cells    = ICOUNT_W'(stage_info.cells);
  assign stage_lossless = lossless[stage_info.tclass];
  assign over_voq       = (voq_before + stage_cells) > voq_limit[stage_info.tclass];

  assign refused_voq = stage_valid && admit_enable && !stage_lossless && over_voq;

  // Drop a unicast packet toward an adapter being flushed, lossless included
  assign refused_flush = stage_valid && !stage_info.multicast && flush[stage_info.dst_adapter] &&
                         !refused_voq;
  assign refused       = refused_voq || refused_flush;
  assign refused_head     = stage_info.head;
  assign refused_second   = stage_info.second;
  assign refused_third    = stage_info.third;
  assign refused_tail     = stage_info.tail;
  assign refused_cells    = stage_info.cells;
  assign refused_tclass   = stage_info.tclass;
  assign refused_lane     = stage_info.src_lane;
  assign admitted         = stage_valid && !refused;

  // Link behind the sublist tail, or start the sublist when its tail has left
  assign queued  = tail_current.packets - totals_current.packets;
  assign sublist = tail_current.sublist;

  always_comb begin
    tail_next               = tail_current;
    tail_next.tail[sublist] = stage_info.head;
    tail_next.sublist       = following_sublist(sublist);
    tail_next.packets       = tail_current.packets + 1'b1;
    tail_next.cells         = tail_current.cells + QCOUNT_W'(stage_info.cells);
  end

  always_comb begin
    append          = '0;
    append.valid    = admitted;
    append.queue_id = stage_queue;
    append.sublist  = sublist;
    append.to_first = (queued < QCOUNT_W'(SUBLISTS));
    append.packets  = tail_next.packets;
    append.info     = stage_info;
  end

  assign append_link = tail_current.tail[sublist];

  // Queue occupancy in slots after the append
  assign occupancy   = tail_next.cells - totals_current.cells;

endmodule
