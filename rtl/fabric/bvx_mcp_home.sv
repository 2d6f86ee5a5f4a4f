// Permit pool at the home

module bvx_mcp_home
  import bvx_pkg::*;
(
  input  logic                                      clk,
  input  logic                                      rst_n,
  input  config_t                                   cfg,
  input  logic                                      tick,
  input  logic [NUM_ADAPTERS-1:0]                   flushed,
  input  logic                                      release_valid,
  input  logic [ADAPTER_W-1:0]                      release_adapter,
  input  logic                                      ask_valid,
  input  logic                                      free_valid,
  input  logic [CLASS_W-1:0]                        input_class,
  input  logic [ADAPTER_W-1:0]                      input_peer,
  input  logic [PERMIT_ID_W-1:0]                    input_permit,
  input  logic [GENERATION_W-1:0]                   input_generation,
  output logic                                      ask_taken,
  output logic                                      free_taken,
  output logic                                      give_waiting,
  input  logic                                      give_pop,
  output peer_message_t                             give_message,
  output logic                                      given,
  output logic                                      taken_back,
  output logic [NUM_CLASSES-1:0][PERMIT_POOL_W-1:0] free_count,
  output logic                                      reset_wait
);

  localparam int unsigned PERMITS = (1 << PERMIT_ID_W) - 1;
  localparam int unsigned GIVE_DEPTH = 4;
  localparam int unsigned GIVE_COUNT_W = $clog2(GIVE_DEPTH + 1);
  localparam int unsigned GROUP_SIZE = 16;
  localparam int unsigned GROUPS = NUM_ADAPTERS / GROUP_SIZE;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned MEMBER_W = $clog2(GROUP_SIZE);
  localparam int unsigned LEASE_W = 16;
  localparam int unsigned OWED_W = 8;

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

  // Settings
  logic               home_here;
  logic [PERMITS-1:0] pool_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      home_here <= 1'b0;
      pool_mask <= '0;
    end else begin
      home_here <= cfg.mc_permit_enable && (cfg.mc_permit_home == cfg.adapter_id);
      for (int number = 0; number < PERMITS; number++) begin
        pool_mask[number] <= number < int'(cfg.mc_permit_pool);
      end
    end
  end

  // Wait one home lease after reset, so that permits given before it have expired
  logic [LEASE_W-1:0] wait_ticks;

  always_ff @(posedge clk) begin
    if (!rst_n) wait_ticks <= '0;
    else if (tick && wait_ticks != '1) wait_ticks <= wait_ticks + 1'b1;
  end

  assign reset_wait = !cfg.mc_permit_no_wait && (cfg.mcp_home_lease != '0)
                      && (wait_ticks <= cfg.mcp_home_lease);

  // Permit table
  logic [NUM_CLASSES-1:0][PERMITS-1:0]                   permit_out;
  logic [NUM_CLASSES-1:0][PERMITS-1:0][ADAPTER_W-1:0]    holder;
  logic [NUM_CLASSES-1:0][PERMITS-1:0][GENERATION_W-1:0] generation;
  logic [NUM_CLASSES-1:0][PERMITS-1:0][LEASE_W-1:0]      lease;
  logic [NUM_CLASSES-1:0][PERMITS-1:0]                   lease_on;
  logic [NUM_CLASSES-1:0][PERMITS-1:0]                   free_hit;
  logic [NUM_CLASSES-1:0][PERMITS-1:0]                   lease_end;
  logic [NUM_CLASSES-1:0][PERMITS-1:0]                   release_hit;
  logic [NUM_CLASSES-1:0][PERMITS-1:0]                   free_map;
  logic [NUM_CLASSES-1:0]                                free_any;

  // Asks waiting at the home
  logic [NUM_CLASSES-1:0][NUM_ADAPTERS-1:0] asked;
  logic [NUM_CLASSES-1:0][NUM_ADAPTERS-1:0] servable;
  logic [NUM_CLASSES-1:0][   ADAPTER_W-1:0] last_given;
  logic [NUM_CLASSES-1:0]                   give_busy;

  // Give stages
  logic                                     scan_valid;
  logic [             CLASS_W-1:0]          scan_class;
  logic [        NUM_ADAPTERS-1:0]          scan_row;
  logic [        NUM_ADAPTERS-1:0]          scan_upper;
  logic                                     pick_valid;
  logic [             CLASS_W-1:0]          pick_class;
  logic [           ADAPTER_W-1:0]          pick_source;
  logic [         PERMIT_ID_W-1:0]          pick_number;
  logic                                     pick_found;
  logic                                     commit;

  for (genvar tclass = 0; tclass < NUM_CLASSES; tclass++) begin : g_map
    assign free_map[tclass] = ~permit_out[tclass] & pool_mask;
    assign free_any[tclass] = free_map[tclass] != '0;
    assign servable[tclass] = asked[tclass] & ~flushed;

    for (genvar number = 0; number < PERMITS; number++) begin : g_permit
      assign free_hit[tclass][number] = free_valid && home_here && cfg.lossless[tclass]
                                        && (input_class == CLASS_W'(tclass))
                                        && (input_permit == PERMIT_ID_W'(number))
                                        && permit_out[tclass][number] && pool_mask[number]
                                        && (holder[tclass][number] == input_peer)
                                        && (generation[tclass][number] == input_generation);
      assign lease_end[tclass][number] = tick && permit_out[tclass][number] && lease_on[tclass][number]
                                         && (lease[tclass][number] == '0);
      assign release_hit[tclass][number] = release_valid && permit_out[tclass][number]
                                           && (holder[tclass][number] == release_adapter);
    end
  end

  assign ask_taken  = ask_valid && home_here && cfg.lossless[input_class];
  assign free_taken = free_hit != '0;

  // Launch a give for a class with a free permit and a source that can be served
  logic [NUM_CLASSES-1:0]                   give_request;
  logic [    CLASS_W-1:0]                   give_class;
  logic                                     give_found;
  logic                                     give_launch;
  logic [GIVE_COUNT_W-1:0]                  give_count;
  logic [NUM_CLASSES-1:0][NUM_ADAPTERS-1:0] upper_rows;

  for (genvar tclass = 0; tclass < NUM_CLASSES; tclass++) begin : g_give_request
    assign give_request[tclass] = home_here && !reset_wait && free_any[tclass]
                                  && (servable[tclass] != '0) && !give_busy[tclass];
    assign upper_rows[tclass] = servable[tclass] & ((~NUM_ADAPTERS'(1'b0) << last_given[tclass]) << 1);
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
      scan_row   <= servable[give_class];
      scan_upper <= upper_rows[give_class];
    end
    if (scan_valid) begin
      pick_class  <= scan_class;
      pick_source <= (scan_upper != '0) ? lowest_adapter(scan_upper) : lowest_adapter(scan_row);
    end
  end

  // Take the lowest free permit of the class
  always_comb begin
    pick_number = '0;
    pick_found  = 1'b0;
    for (int number = PERMITS - 1; number >= 0; number--) begin
      if (free_map[pick_class][number]) begin
        pick_number = PERMIT_ID_W'(number);
        pick_found  = 1'b1;
      end
    end
  end

  assign commit = pick_valid && pick_found;

  // Update the table and the asks
  always_ff @(posedge clk) begin
    if (!rst_n || !home_here) begin
      asked      <= '0;
      give_busy  <= '0;
      last_given <= '0;
      permit_out <= '0;
      lease_on   <= '0;
      generation <= '0;
    end else begin
      if (give_launch) give_busy[give_class] <= 1'b1;
      if (pick_valid) begin
        give_busy[pick_class] <= 1'b0;
        if (pick_found) begin
          asked[pick_class][pick_source] <= 1'b0;
          last_given[pick_class]         <= pick_source;
        end
      end
      if (ask_taken) asked[input_class][input_peer] <= 1'b1;
      if (release_valid) begin
        for (int tclass = 0; tclass < NUM_CLASSES; tclass++) asked[tclass][release_adapter] <= 1'b0;
      end

      for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
        for (int number = 0; number < PERMITS; number++) begin
          if (free_hit[tclass][number] || lease_end[tclass][number]) begin
            permit_out[tclass][number] <= 1'b0;
            lease_on[tclass][number]   <= 1'b0;
          end else if (release_hit[tclass][number] && (cfg.mcp_lease != '0)
                       && (!lease_on[tclass][number] || (lease[tclass][number] > cfg.mcp_lease))) begin
            lease_on[tclass][number] <= 1'b1;
          end
        end
      end

      if (commit) begin
        permit_out[pick_class][pick_number] <= 1'b1;
        generation[pick_class][pick_number] <= generation[pick_class][pick_number] + 1'b1;
        lease_on[pick_class][pick_number]   <= cfg.mcp_home_lease != '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      for (int number = 0; number < PERMITS; number++) begin
        if (release_hit[tclass][number] && (cfg.mcp_lease != '0)
            && (!lease_on[tclass][number] || (lease[tclass][number] > cfg.mcp_lease))) begin
          lease[tclass][number] <= cfg.mcp_lease;
        end else if (tick && lease[tclass][number] != '0) begin
          lease[tclass][number] <= lease[tclass][number] - 1'b1;
        end
      end
    end
    if (commit) begin
      holder[pick_class][pick_number] <= pick_source;
      lease[pick_class][pick_number]  <= cfg.mcp_home_lease;
    end
  end

  // Queue gives for the output
  logic          give_room;
  permit_message_t give_fields;

  always_comb begin
    give_fields            = '0;
    give_fields.msg_type   = MSG_PERMIT_GIVE;
    give_fields.tclass     = pick_class;
    give_fields.permit     = pick_number;
    give_fields.generation = generation[pick_class][pick_number] + 1'b1;
  end

  bvx_fifo #(
      .DEPTH(GIVE_DEPTH),
      .WIDTH($bits(peer_message_t))
  ) u_give_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(commit && home_here),
      .in_ready(give_room),
      .in_data({pick_source, message_t'(give_fields)}),
      .out_valid(give_waiting),
      .out_ready(give_pop),
      .out_data(give_message),
      .count(give_count)
  );

  // Count free permits per class
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count <= '0;
    end else begin
      for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
        free_count[tclass] <= home_here ? PERMIT_POOL_W'($countones(free_map[tclass])) : cfg.mc_permit_pool;
      end
    end
  end

  // Count take-backs one a cycle, since one tick can end many leases
  logic [NUM_CLASSES-1:0][PERMIT_POOL_W-1:0] ended_count;
  logic                                      ended_valid;
  logic [OWED_W-1:0]                         ended_sum;
  logic [OWED_W-1:0]                         owed;

  always_comb begin
    ended_sum = '0;
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) ended_sum = ended_sum + OWED_W'(ended_count[tclass]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ended_valid <= 1'b0;
      owed        <= '0;
      taken_back  <= 1'b0;
    end else begin
      ended_valid <= tick && home_here;
      owed        <= owed + (ended_valid ? ended_sum : '0) - OWED_W'(owed != '0);
      taken_back  <= owed != '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      ended_count[tclass] <= PERMIT_POOL_W'($countones(lease_end[tclass] & ~free_hit[tclass]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) given <= 1'b0;
    else given <= commit && home_here;
  end

endmodule
