// Cell numbering and per-link deficit spraying

module bvx_dsp_spray
  import bvx_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,
  input  config_t               cfg,
  bvx_icell_if.sink             cells,
  bvx_table_if.reader           mc_adapter_table,
  bvx_reach_if.sprayer          reach,
  input  logic [NUM_ADAPTERS-1:0] flushed,
  input  logic [NUM_ADAPTERS-1:0] peer_open,
  input  logic                  restart,
  input  logic [ADAPTER_W-1:0]  restart_adapter,
  input  logic [NUM_CLASSES-1:0] permit_classes,
  output logic                  bind_valid,
  output logic [CLASS_W-1:0]    bind_class,
  output logic [SEQ_W-1:0]      bind_packet_seq,
  output logic [ADAPTER_W:0]    bind_members,
  output logic [NUM_ADAPTERS-1:0] bind_adapters,
  output logic                  permit_last_valid,
  output logic [CLASS_W-1:0]    permit_last_class,
  input  logic [NUM_CLASSES-1:0] permit_cut,
  input  logic [NUM_LINKS-1:0]  cell_ready,
  output logic [NUM_LINKS-1:0]  cell_valid,
  output cell_header_t          header,
  output logic [SLOT_W-1:0]     data,
  output logic                  cell_sent,
  output logic                  packet_sent,
  output logic                  multicast_dropped
);

  localparam int unsigned CELL_FIFO_DEPTH = 2;
  localparam int unsigned DEFICIT_W = 12;
  localparam int unsigned WIRE_BYTES_W = $clog2((MAX_PAYLOAD_BEATS + 2) * LINK_BYTES + 1);
  localparam int unsigned MEMBER_GROUP = 8;
  localparam int unsigned MEMBER_GROUPS = NUM_ADAPTERS / MEMBER_GROUP;
  localparam int unsigned GROUP_COUNT_W = $clog2(MEMBER_GROUP + 1);

  // One link quantum covers the longest cell with its header and trailer beats
  localparam int unsigned LINK_QUANTUM = (MAX_PAYLOAD_BEATS + 2) * LINK_BYTES;

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  // Cell as held between the buffer manager and the links
  typedef struct packed {
    ingress_cell_t     info;
    logic [SLOT_W-1:0] data;
  } held_cell_t;

  logic                                  take;
  logic                                  lookup_valid;
  logic                                  group_ready;
  logic                                  group_valid;
  logic [NUM_ADAPTERS-1:0]               group_head;
  logic                                  group_pop;
  logic                                  group_push;
  logic [NUM_ADAPTERS-1:0]               cell_adapters;
  logic [NUM_ADAPTERS-1:0]               packet_adapters;
  logic                                  staged_valid;
  held_cell_t                            staged;
  logic                                  fifo_in_ready;
  held_cell_t                            fifo_out;
  logic                                  fifo_valid;
  logic                                  fifo_pop;
  logic [NUM_ADAPTERS-1:0][SEQ_W-1:0]    unicast_seq;
  logic [SEQ_W-1:0]                      multicast_seq;
  logic [SEQ_W-1:0]                      packet_seq;
  logic [SEQ_W-1:0]                      cell_seq;
  logic                                  out_valid;
  logic                                  out_multicast;
  logic [ADAPTER_W-1:0]                  out_adapter;
  logic [WIRE_BYTES_W-1:0]               out_cost;
  logic [NUM_ADAPTERS-1:0]               out_required;
  logic [NUM_LINKS-1:0]                  covering;
  logic                                  members_open;
  logic [19:0]                           hold_count;
  logic                                  dropping;
  logic                                  uncovered;
  logic                                  drop_now;
  logic                                  discard;
  logic [NUM_LINKS-1:0]                  reaching;
  logic [NUM_LINKS-1:0]                  eligible;
  logic [NUM_LINKS-1:0]                  candidate;
  logic [NUM_LINKS-1:0]                  request;
  logic                                  refill;
  logic [NUM_LINKS-1:0]                  pick;
  logic [LINK_ID_W-1:0]                  pick_index;
  logic                                  pick_found;
  logic                                  send;
  logic                                  out_flushed;
  logic                                  out_renumber;
  logic                                  numbered_open;
  logic                                  numbered_unicast;
  logic [ADAPTER_W-1:0]                  numbered_adapter;
  deficit_t [NUM_LINKS-1:0]              deficit;
  logic                                  out_permit;
  logic                                  out_lossless;
  logic                                  first_sent;
  logic                                  cut_now;
  logic [NUM_ADAPTERS-1:0]               stage_adapters;
  logic                                  bind_stage;
  logic                                  stage_sent;
  logic [CLASS_W-1:0]                    stage_class;
  logic [SEQ_W-1:0]                      stage_packet_seq;
  logic [MEMBER_GROUPS-1:0][GROUP_COUNT_W-1:0] group_members;

  // Bytes on the link: header, payload beats and trailer
  function automatic logic [WIRE_BYTES_W-1:0] wire_bytes(logic [CELL_LEN_W-1:0] length);
    logic [CELL_LEN_W:0] beats;
    beats = ({1'b0, length} + (CELL_LEN_W + 1)'(LINK_BYTES - 1)) >> $clog2(LINK_BYTES);
    wire_bytes = WIRE_BYTES_W'((32'(beats) + 2) << $clog2(LINK_BYTES));
  endfunction

  // ---------------------------------------------------------------------------
  // Group lookup and cell buffer
  // ---------------------------------------------------------------------------

  // Look up the adapters of a multicast group as the first cell of its packet is taken. The answer
  // comes a cycle later and waits in a small FIFO of its own until that cell leaves the FIFO. Later
  // cells of the packet reuse the answer. Every cell passes one register stage first.
  assign cells.ready = !staged_valid || fifo_in_ready;
  assign take        = cells.valid && cells.ready;

  assign mc_adapter_table.read    = take && cells.info.first && cells.info.multicast;
  assign mc_adapter_table.address = cells.info.mc_group;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_valid <= 1'b0;
      lookup_valid <= 1'b0;
    end else begin
      if (cells.ready) staged_valid <= cells.valid;
      lookup_valid <= mc_adapter_table.read;
    end
  end

  always_ff @(posedge clk) begin
    if (take) staged <= '{info: cells.info, data: cells.data};
  end

  bvx_fifo #(
    .DEPTH(CELL_FIFO_DEPTH),
    .WIDTH($bits(held_cell_t))
  ) u_cells (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(staged_valid),
    .in_ready(fifo_in_ready),
    .in_data(staged),
    .out_valid(fifo_valid),
    .out_ready(fifo_pop),
    .out_data(fifo_out),
    /* verilator lint_off PINCONNECTEMPTY */
    .count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // Take the answer from the table output if its cell leaves in the cycle it arrives
  assign group_pop  = fifo_pop && fifo_out.info.multicast && fifo_out.info.first;
  assign group_push = lookup_valid && !(group_pop && !group_valid);

  bvx_fifo #(
    .DEPTH(CELL_FIFO_DEPTH + 1),
    .WIDTH(NUM_ADAPTERS)
  ) u_groups (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(group_push),
    .in_ready(group_ready),
    .in_data(mc_adapter_table.data),
    .out_valid(group_valid),
    .out_ready(group_pop),
    .out_data(group_head),
    /* verilator lint_off PINCONNECTEMPTY */
    .count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign cell_adapters = !fifo_out.info.first ? packet_adapters : group_valid ? group_head : mc_adapter_table.data;

  always_ff @(posedge clk) begin
    if (group_pop) packet_adapters <= cell_adapters;
  end

  // ---------------------------------------------------------------------------
  // Numbering into the output stage
  // ---------------------------------------------------------------------------

  // Stop the output stage for the cycle of a peer reset, so no cell is numbered or sent around it
  assign fifo_pop = fifo_valid && !restart && (!out_valid || send || discard);
  assign cell_seq = fifo_out.info.multicast ? multicast_seq : unicast_seq[fifo_out.info.dst_adapter];

  // A unicast cell for the reset peer that waits in the output stage starts the new numbering, and
  // the rest of a packet toward that peer keeps packet number zero
  assign out_renumber = restart && out_valid && !out_multicast && (out_adapter == restart_adapter);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unicast_seq      <= '0;
      multicast_seq    <= '0;
      packet_seq       <= '0;
      out_valid        <= 1'b0;
      numbered_open    <= 1'b0;
      numbered_unicast <= 1'b0;
      numbered_adapter <= '0;
    end else begin
      if (fifo_pop) begin
        numbered_open    <= !fifo_out.info.last;
        numbered_unicast <= !fifo_out.info.multicast;
        numbered_adapter <= fifo_out.info.dst_adapter;
        if (fifo_out.info.multicast) multicast_seq <= multicast_seq + 1'b1;
        else unicast_seq[fifo_out.info.dst_adapter] <= cell_seq + 1'b1;
        if (fifo_out.info.first) packet_seq <= cell_seq;
      end
      if (restart) unicast_seq[restart_adapter] <= out_renumber ? SEQ_W'(1) : '0;
      if (restart && numbered_open && numbered_unicast && numbered_adapter == restart_adapter) packet_seq <= '0;
      if (fifo_pop) out_valid <= 1'b1;
      else if (send || discard) out_valid <= 1'b0;
    end
  end

  // Build the header, leaving xoff and the check sequence to the link
  always_ff @(posedge clk) begin
    if (fifo_pop) begin
      header.cell_type   <= fifo_out.info.multicast ? CELL_MULTICAST : CELL_UNICAST;
      header.xoff        <= 1'b0;
      header.src_adapter <= cfg.adapter_id;
      header.dst_adapter <= fifo_out.info.multicast ? '0 : fifo_out.info.dst_adapter;
      header.dst_port    <= fifo_out.info.multicast ? '0 : fifo_out.info.dst_port;
      header.dst_lane    <= fifo_out.info.multicast ? '0 : fifo_out.info.dst_lane;
      header.tclass      <= fifo_out.info.tclass;
      header.mc_group    <= fifo_out.info.multicast ? fifo_out.info.mc_group : '0;
      header.seq         <= cell_seq;
      header.packet_seq  <= fifo_out.info.first ? cell_seq : packet_seq;
      header.cell_index  <= fifo_out.info.cell_index;
      header.first       <= fifo_out.info.first;
      header.last        <= fifo_out.info.last;
      header.length      <= fifo_out.info.length;
      header.reserved    <= '0;
      header.hec         <= '0;
      data               <= fifo_out.data;
      out_multicast      <= fifo_out.info.multicast;
      out_required       <= fifo_out.info.multicast ? cell_adapters & cfg.active_adapters : '0;
      out_adapter        <= fifo_out.info.dst_adapter;
      out_permit         <= fifo_out.info.multicast && fifo_out.info.first && permit_classes[fifo_out.info.tclass];
      out_lossless       <= fifo_out.info.multicast && permit_classes[fifo_out.info.tclass];
      out_cost           <= wire_bytes(fifo_out.info.length);
    end else if (out_renumber) begin
      header.seq        <= '0;
      header.packet_seq <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Link choice: deficit round robin in bytes over the links that can take the cell now
  // ---------------------------------------------------------------------------

  // A multicast cell needs a link whose plane reaches every active adapter of its group
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_reach
    assign covering[link] = (out_required & ~reach.adapters[link]) == '0;
    assign reaching[link] = out_multicast ? reach.usable[link] && covering[link]
                                          : reach.usable[link] && reach.adapters[link][out_adapter]
                                            && peer_open[out_adapter];
    assign candidate[link] = eligible[link] && (deficit[link] > 0);
  end

  // Hold a multicast cell while an adapter of its group is not open. The wait is not a lack of
  // links, so the hold-down does not count it.
  assign members_open = (out_required & ~peer_open) == '0;

  assign eligible = reaching & ~reach.peer_xoff & cell_ready & {NUM_LINKS{cfg.run && members_open}};
  assign refill   = (candidate == '0);
  assign request  = refill ? eligible : candidate;

  bvx_rr_arbiter #(
    .N(NUM_LINKS)
  ) u_link_arbiter (
    .clk(clk),
    .rst_n(rst_n),
    .request(request),
    .advance(send),
    .grant(pick),
    .grant_index(pick_index),
    .grant_valid(pick_found)
  );

  assign send        = out_valid && pick_found && !discard && !restart;
  assign cell_valid  = send ? pick : '0;
  assign cell_sent   = send;
  assign packet_sent = send && header.last;

  // Drop a multicast packet whose group no usable link has covered for the hold-down time. The
  // cell has taken its sequence number already, which receivers skip like any multicast gap. A
  // unicast cell for a flushed destination is dropped at once, because it would hold up the rest.
  assign uncovered         = out_valid && out_multicast && (reaching == '0);
  assign drop_now          = uncovered && !dropping && (hold_count >= cfg.dsp_hold_down);
  assign out_flushed       = flushed[out_adapter];
  assign cut_now           = out_lossless && permit_cut[header.tclass];
  assign discard           = out_valid && !restart && (out_multicast ? (dropping || drop_now || cut_now) : out_flushed);
  assign multicast_dropped = drop_now && !cut_now && !restart;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_count <= '0;
      dropping   <= 1'b0;
    end else begin
      if (fifo_pop || !uncovered) hold_count <= '0;
      else if (hold_count != '1) hold_count <= hold_count + 1'b1;
      if (discard && out_multicast) dropping <= !header.last;
    end
  end

  // ---------------------------------------------------------------------------
  // Permit binding
  // ---------------------------------------------------------------------------

  // Bind the permit as the first cell leaves the output stage, sent or dropped, and count the
  // receiving adapters over the next two cycles. A dropped first cell reaches nobody, so its permit
  // binds with no members and is freed at once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bind_stage <= 1'b0;
      bind_valid <= 1'b0;
    end else begin
      bind_stage <= out_valid && out_permit && (send || discard);
      bind_valid <= bind_stage;
    end
  end

  always_ff @(posedge clk) begin
    for (int group = 0; group < MEMBER_GROUPS; group++) begin
      logic [GROUP_COUNT_W-1:0] count;
      count = '0;
      for (int member = 0; member < MEMBER_GROUP; member++) begin
        count = count + GROUP_COUNT_W'(out_required[group*MEMBER_GROUP+member]);
      end
      group_members[group] <= count;
    end

    if (out_valid && out_permit && (send || discard)) begin
      stage_sent       <= send;
      stage_class      <= header.tclass;
      stage_packet_seq <= header.packet_seq;
      stage_adapters   <= out_required;
    end

    // Add the group counts as a tree
    if (bind_stage) begin
      logic [MEMBER_GROUPS-1:0][ADAPTER_W:0] partial;
      for (int group = 0; group < MEMBER_GROUPS; group++) partial[group] = (ADAPTER_W + 1)'(group_members[group]);
      for (int width = MEMBER_GROUPS >> 1; width > 0; width = width >> 1) begin
        for (int index = 0; index < width; index++) partial[index] = partial[2*index] + partial[2*index+1];
      end
      bind_class      <= stage_class;
      bind_packet_seq <= stage_packet_seq;
      bind_members    <= stage_sent ? partial[0] : '0;
      bind_adapters   <= stage_sent ? stage_adapters : '0;
    end
  end

  // Report the last cell of a permit packet a cycle after it leaves, which can be a cycle before
  // the bind of a packet of one or two cells. A packet whose first cell was dropped binds with no
  // members and returns its permit at once, so its last cell is not reported.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      permit_last_valid <= 1'b0;
      first_sent        <= 1'b0;
    end else begin
      permit_last_valid <= out_valid && out_lossless && header.last && (send || discard)
                           && (out_permit ? send : first_sent);
      if (out_valid && out_permit && (send || discard)) first_sent <= send;
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid && header.last) permit_last_class <= header.tclass;
  end

  // Refill only the links that could take this cell, so a busy or masked link banks no credit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deficit <= '0;
    end else if (send) begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        deficit_t next;
        next = deficit[link];
        if (refill && eligible[link]) next = next + deficit_t'(LINK_QUANTUM);
        if (link == int'(pick_index)) next = next - deficit_t'({1'b0, out_cost});
        deficit[link] <= next;
      end
    end
  end

endmodule
