// Packet reassembly

module bvx_ero_reasm
  import bvx_pkg::*;
  import bvx_ero_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    output logic                    init_done,
    input  logic                    run,
    input  logic [      TIME_W-1:0] now,
    input  logic [REASM_TIME_W-1:0] timeout,
    output logic                    timeout_claim,
    input  logic                    expire_space,

    // Contexts of a restarted peer
    input  logic                    restart_valid,
    input  logic [     REASM_W-1:0] restart_address,
    output logic                    restart_taken,

    // Released cells
    input logic          cell_valid,
    input release_cell_t released_cell,

    // Chain links, whole packets and chains to free
    output logic                            link_valid,
    output logic           [   ESLOT_W-1:0] link_from,
    output logic           [   ESLOT_W-1:0] link_to,
    output logic                            packet_valid,
    output egress_packet_t                  packet,
    output logic                            free_valid,
    output logic           [   ESLOT_W-1:0] free_head,
    output logic           [CELL_INDEX_W:0] free_cells,
    output logic                            packet_dropped,

    // Packets finished or dropped, the older one first
    output logic                            done_multicast,
    output logic           [ ADAPTER_W-1:0] done_source,
    output logic           [   CLASS_W-1:0] done_class,
    output logic                            done_old_valid,
    output logic           [     SEQ_W-1:0] done_old_seq,
    output logic                            done_new_valid,
    output logic           [     SEQ_W-1:0] done_new_seq
);

  typedef enum logic [1:0] {
    PACKET_IDLE    = 2'd0,
    PACKET_BUSY    = 2'd1,
    PACKET_DISCARD = 2'd2
  } packet_state_e;

  typedef struct packed {
    packet_state_e           state;
    logic [SEQ_W-1:0]        packet_seq;
    logic [CELL_INDEX_W-1:0] next_index;
    logic [ESLOT_W-1:0]      head;
    logic [ESLOT_W-1:0]      tail;
    logic [CELL_INDEX_W:0]   cells;
    logic [PKT_LEN_W-1:0]    bytes;
    logic [TIME_W-1:0]       stamp;
  } reassembly_t;

  typedef struct packed {
    logic              busy;
    logic [TIME_W-1:0] stamp;
  } age_t;

  logic                        init_active;
  logic                        input_valid;
  release_cell_t               input_cell;
  logic          [REASM_W-1:0] init_address;
  logic                        wait_valid;
  logic                        wait_expire;
  logic                        wait_restart;
  release_cell_t               wait_cell;
  logic          [REASM_W-1:0] wait_address;
  logic                        stage_valid;
  logic                        stage_expire;
  logic                        stage_restart;
  release_cell_t               stage_cell;
  logic          [REASM_W-1:0] stage_address;
  logic                        last_write;
  logic          [REASM_W-1:0] last_address;
  reassembly_t                 last_state;
  logic                        older_write;
  logic          [REASM_W-1:0] older_address;
  reassembly_t                 older_state;
  reassembly_t                 read_state;
  reassembly_t                 current;
  reassembly_t                 updated;
  logic          [REASM_W-1:0] read_address;
  logic                        write;
  logic          [REASM_W-1:0] write_address;
  reassembly_t                 write_data;
  logic                        context_read;
  logic                        take_expire;
  logic                        take_restart;
  logic                        expired;
  logic [ADAPTER_W+CLASS_W-1:0] multicast_index;

  // Timeout walker
  logic                        walk_read;
  logic          [REASM_W-1:0] walk_address;
  age_t                        walk_data;
  logic                        visit_valid;
  logic          [REASM_W-1:0] visit_address;
  logic                        arrive_valid;
  logic          [REASM_W-1:0] arrive_address;
  logic                        check_valid;
  logic          [REASM_W-1:0] check_address;
  age_t                        check_age;
  logic                        found;
  logic                        pending;
  logic          [REASM_W-1:0] pending_address;

  // Clear every context after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_active  <= 1'b1;
      init_address <= '0;
    end else if (init_active) begin
      init_address <= init_address + 1'b1;
      if (init_address == REASM_W'(REASM_CONTEXTS - 1)) init_active <= 1'b0;
    end
  end

  assign init_done = !init_active;

  // Register each released cell before it addresses the context table, since the cell comes
  // straight from the descriptor macros
  always_ff @(posedge clk) begin
    if (!rst_n) input_valid <= 1'b0;
    else input_valid <= cell_valid;
  end

  always_ff @(posedge clk) begin
    if (cell_valid) input_cell <= released_cell;
  end

  // Read the context of each released cell, or of a restart or timeout in a cycle without one
  assign take_restart  = restart_valid && !input_valid && expire_space;
  assign take_expire   = pending && !input_valid && expire_space && !restart_valid;
  assign restart_taken = take_restart;
  assign context_read  = input_valid || take_restart || take_expire;
  assign read_address = take_restart ? restart_address : take_expire ? pending_address : input_cell.multicast ?
      REASM_W'(UNICAST_REASM) + REASM_W'({input_cell.tclass, input_cell.src_adapter}) :
      REASM_W'(flow_index(
      input_cell.dst_lane, input_cell.tclass, input_cell.src_adapter
  ));

  bvx_ram_1r1w #(
      .DEPTH(REASM_CONTEXTS),
      .WIDTH($bits(reassembly_t)),
      .READ_LATENCY(1),
      .PIN_FLOPS(1'b1)
  ) u_contexts (
      .clk(clk),
      .rst_n(rst_n),
      .write(write),
      .write_address(write_address),
      .write_data(write_data),
      .read(context_read),
      .read_address(read_address),
      .read_data(read_state)
  );

  // Copy the busy flag and stamp of every write for the walker
  bvx_ram_1r1w #(
      .DEPTH(REASM_CONTEXTS),
      .WIDTH($bits(age_t)),
      .READ_LATENCY(1),
      .PIN_FLOPS(1'b1)
  ) u_ages (
      .clk(clk),
      .rst_n(rst_n),
      .write(write),
      .write_address(write_address),
      .write_data({write_data.state == PACKET_BUSY, write_data.stamp}),
      .read(walk_read),
      .read_address(walk_address),
      .read_data(walk_data)
  );

  // Step to the next context, wrapping at the table depth
  function automatic logic [REASM_W-1:0] following(logic [REASM_W-1:0] address);
    following = (address == REASM_W'(REASM_CONTEXTS - 1)) ? '0 : address + 1'b1;
  endfunction

  // Visit one context a cycle, and stop on a candidate until the pipeline has checked it.
  // The age arrives two cycles after its read, because the table pins are registered.
  assign walk_read = run && timeout != '0 && !pending && !found;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_address <= '0;
      visit_valid  <= 1'b0;
      arrive_valid <= 1'b0;
      check_valid  <= 1'b0;
      pending      <= 1'b0;
    end else begin
      visit_valid  <= walk_read;
      arrive_valid <= visit_valid && !found && !pending;
      check_valid  <= arrive_valid && !found && !pending;
      if (found) walk_address <= following(check_address);
      else if (walk_read) walk_address <= following(walk_address);
      if (found) pending <= 1'b1;
      else if (take_expire) pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    visit_address  <= walk_address;
    arrive_address <= visit_address;
    check_address  <= arrive_address;
    check_age     <= walk_data;
    if (found) pending_address <= check_address;
  end

  assign found = check_valid && check_age.busy && (now - check_age.stamp) >= TIME_W'(timeout);

  // Ask the release engine for a free cycle while a timeout or restart waits
  assign timeout_claim = pending || restart_valid;

  // Hold each operation for the context read, which answers two cycles later because the
  // table pins are registered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_valid    <= 1'b0;
      wait_expire   <= 1'b0;
      wait_restart  <= 1'b0;
      stage_valid   <= 1'b0;
      stage_expire  <= 1'b0;
      stage_restart <= 1'b0;
      last_write    <= 1'b0;
      older_write   <= 1'b0;
    end else begin
      wait_valid    <= input_valid;
      wait_expire   <= take_expire;
      wait_restart  <= take_restart;
      stage_valid   <= wait_valid;
      stage_expire  <= wait_expire;
      stage_restart <= wait_restart;
      last_write    <= stage_valid || stage_expire || stage_restart;
      older_write   <= last_write;
    end
  end

  always_ff @(posedge clk) begin
    if (context_read) wait_address <= read_address;
    if (input_valid) wait_cell <= input_cell;
    if (wait_valid || wait_expire || wait_restart) stage_address <= wait_address;
    if (wait_valid) stage_cell <= wait_cell;
    last_address  <= stage_address;
    last_state    <= updated;
    older_address <= last_address;
    older_state   <= last_state;
  end

  // Forward the contexts written in the two cycles that the read missed, the later first
  always_comb begin
    if (last_write && last_address == stage_address) current = last_state;
    else if (older_write && older_address == stage_address) current = older_state;
    else current = read_state;
  end
  assign expired = current.state == PACKET_BUSY && timeout != '0
                   && (now - current.stamp) >= TIME_W'(timeout);

  // Check packet number and cell index, then chain, deliver or drop
  always_comb begin
    updated            = current;
    link_valid         = 1'b0;
    link_from          = current.tail;
    link_to            = stage_cell.slot;
    packet_valid       = 1'b0;
    free_valid         = 1'b0;
    free_head          = stage_cell.slot;
    free_cells         = (CELL_INDEX_W + 1)'(1);
    packet_dropped     = 1'b0;
    done_old_valid     = 1'b0;
    done_new_valid     = 1'b0;

    packet.head        = current.head;
    packet.tail        = stage_cell.slot;
    packet.cells       = current.cells + 1'b1;
    packet.bytes       = current.bytes + PKT_LEN_W'(stage_cell.length);
    packet.src_adapter = stage_cell.src_adapter;
    packet.dst_lane    = stage_cell.dst_lane;
    packet.tclass      = stage_cell.tclass;
    packet.multicast   = stage_cell.multicast;
    packet.mc_group    = stage_cell.mc_group;

    if (stage_restart) begin
      // Drop the partial packet of a restarted peer and start the context afresh
      if (current.state == PACKET_BUSY) begin
        free_valid     = 1'b1;
        free_head      = current.head;
        free_cells     = current.cells;
        packet_dropped = 1'b1;
        done_old_valid = 1'b1;
      end
      updated.state = PACKET_IDLE;
    end else if (stage_valid && stage_cell.flushed) begin
      // Free a cell that the flush of a restarted peer took out of its window, without touching
      // its context. A cell released before the flush began is reassembled as usual, and the
      // reset of the context frees it with its packet if it stays partial.
      free_valid = 1'b1;
    end else if (stage_expire) begin
      // Drop a partial packet that made no progress within the timeout, and free the rest of it
      // as it comes
      if (expired) begin
        free_valid     = 1'b1;
        free_head      = current.head;
        free_cells     = current.cells;
        packet_dropped = 1'b1;
        done_old_valid = 1'b1;
        updated.state  = PACKET_DISCARD;
      end
    end else if (stage_valid) begin
      updated.stamp = now;
      if (stage_cell.first) begin
        // Drop an unfinished packet and start a new one
        if (current.state == PACKET_BUSY) begin
          free_valid     = 1'b1;
          free_head      = current.head;
          free_cells     = current.cells;
          packet_dropped = 1'b1;
          done_old_valid = 1'b1;
        end
        updated.state      = stage_cell.last ? PACKET_IDLE : PACKET_BUSY;
        updated.packet_seq = stage_cell.packet_seq;
        updated.next_index = CELL_INDEX_W'(1);
        updated.head       = stage_cell.slot;
        updated.tail       = stage_cell.slot;
        updated.cells      = (CELL_INDEX_W + 1)'(1);
        updated.bytes      = PKT_LEN_W'(stage_cell.length);
        if (stage_cell.last) begin
          packet_valid   = 1'b1;
          done_new_valid = 1'b1;
          packet.head    = stage_cell.slot;
          packet.cells = (CELL_INDEX_W + 1)'(1);
          packet.bytes = PKT_LEN_W'(stage_cell.length);
        end
      end else if (current.state == PACKET_BUSY && stage_cell.packet_seq == current.packet_seq
                   && stage_cell.cell_index == current.next_index) begin
        // Chain the next cell
        link_valid         = 1'b1;
        updated.tail       = stage_cell.slot;
        updated.cells      = current.cells + 1'b1;
        updated.bytes      = current.bytes + PKT_LEN_W'(stage_cell.length);
        updated.next_index = current.next_index + 1'b1;
        if (stage_cell.last) begin
          packet_valid   = 1'b1;
          done_new_valid = 1'b1;
          updated.state  = PACKET_IDLE;
        end
      end else if (current.state == PACKET_BUSY) begin
        // Free the broken packet with this cell on its chain
        link_valid         = 1'b1;
        free_valid         = 1'b1;
        free_head          = current.head;
        free_cells         = current.cells + 1'b1;
        packet_dropped     = 1'b1;
        done_old_valid     = 1'b1;
        done_new_valid     = stage_cell.packet_seq != current.packet_seq;
        updated.state      = stage_cell.last ? PACKET_IDLE : PACKET_DISCARD;
        updated.packet_seq = stage_cell.packet_seq;
      end else if (current.state == PACKET_DISCARD && stage_cell.packet_seq == current.packet_seq) begin
        // Free the rest of a dropped packet
        free_valid = 1'b1;
        if (stage_cell.last) updated.state = PACKET_IDLE;
      end else begin
        // Free a cell whose packet lost its first cell
        free_valid         = 1'b1;
        packet_dropped     = 1'b1;
        done_new_valid     = 1'b1;
        updated.state      = stage_cell.last ? PACKET_IDLE : PACKET_DISCARD;
        updated.packet_seq = stage_cell.packet_seq;
      end
    end
  end

  // Name the packets that left the context. A timeout or restart has no cell, so its source and
  // class come from the context address.
  assign multicast_index = (ADAPTER_W + CLASS_W)'(stage_address - REASM_W'(UNICAST_REASM));

  always_comb begin
    done_old_seq = current.packet_seq;
    done_new_seq = stage_cell.packet_seq;
    if (stage_valid) begin
      done_multicast = stage_cell.multicast;
      done_source    = stage_cell.src_adapter;
      done_class     = stage_cell.tclass;
    end else begin
      done_multicast = stage_address >= REASM_W'(UNICAST_REASM);
      done_source    = multicast_index[ADAPTER_W-1:0];
      done_class     = multicast_index[ADAPTER_W+:CLASS_W];
    end
  end

  assign write         = init_active || stage_valid || stage_expire || stage_restart;
  assign write_address = init_active ? init_address : stage_address;
  assign write_data    = init_active ? '0 : updated;

endmodule
