// Per-source reorder statistics

module bvx_ero_stats
  import bvx_pkg::*;
  import bvx_ero_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run,

    // Events of this cycle, at most one of each kind
    input logic [SOURCE_EVENTS-1:0]                event_valid,
    input logic [SOURCE_EVENTS-1:0][ADAPTER_W-1:0] event_source,

    // Register read, entry is source and event
    bvx_table_if.owner read_port
);

  localparam int unsigned NEAR_W = 8;
  localparam int unsigned HALF_W = STAT_W / 2;

  typedef logic [SOURCE_EVENTS-1:0][STAT_W-1:0] totals_t;
  typedef logic [SOURCE_EVENTS-1:0][NEAR_W-1:0] near_t;

  // Registered events
  logic    [SOURCE_EVENTS-1:0]                 seen_valid;
  logic    [SOURCE_EVENTS-1:0][ ADAPTER_W-1:0] seen_source;

  // Near counts in flops
  near_t   [ NUM_ADAPTERS-1:0]                 near;

  // Walker and its add pipeline
  logic    [    ADAPTER_W-1:0]                 walk_source;
  logic                                        drain_valid;
  logic    [    ADAPTER_W-1:0]                 drain_source;
  near_t                                       drain_counts;
  totals_t                                     stored;
  logic                                        low_valid;
  logic    [    ADAPTER_W-1:0]                 low_source;
  totals_t                                     low_sum;
  logic    [SOURCE_EVENTS-1:0]                 low_carry;
  logic                                        write_valid;
  logic    [    ADAPTER_W-1:0]                 write_source;
  totals_t                                     write_value;

  // Read side
  totals_t                                     read_totals;
  logic    [  EVENT_INDEX_W-1:0]               read_event;

  // Register the events, which come from deep logic
  always_ff @(posedge clk) begin
    if (!rst_n) seen_valid <= '0;
    else seen_valid <= run ? event_valid : '0;
  end

  always_ff @(posedge clk) begin
    seen_source <= event_source;
  end

  // Visit one source per cycle, so a near count gathers at most 128 events of each kind
  always_ff @(posedge clk) begin
    if (!rst_n) walk_source <= '0;
    else walk_source <= walk_source + 1'b1;
  end

  // Add events and hand the visited source to the walker
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      near         <= '0;
      drain_valid  <= 1'b0;
      drain_source <= '0;
      drain_counts <= '0;
    end else begin
      for (int source = 0; source < NUM_ADAPTERS; source++) begin
        for (int kind = 0; kind < SOURCE_EVENTS; kind++) begin
          logic add;
          add = seen_valid[kind] && seen_source[kind] == ADAPTER_W'(source);
          if (walk_source == ADAPTER_W'(source)) near[source][kind] <= NEAR_W'(add);
          else near[source][kind] <= near[source][kind] + NEAR_W'(add);
        end
      end
      drain_valid  <= near[walk_source] != '0;
      drain_source <= walk_source;
      drain_counts <= near[walk_source];
    end
  end

  // Add the low halves, then the high halves with the carries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_valid    <= 1'b0;
      low_source   <= '0;
      low_sum      <= '0;
      low_carry    <= '0;
      write_valid  <= 1'b0;
      write_source <= '0;
      write_value  <= '0;
    end else if (!run) begin
      low_valid    <= 1'b0;
      write_valid  <= 1'b1;
      write_source <= walk_source;
      write_value  <= '0;
    end else begin
      low_valid  <= drain_valid;
      low_source <= drain_source;
      for (int kind = 0; kind < SOURCE_EVENTS; kind++) begin
        low_sum[kind][STAT_W-1:HALF_W] <= stored[kind][STAT_W-1:HALF_W];
        {low_carry[kind], low_sum[kind][HALF_W-1:0]} <=
            (HALF_W + 1)'(stored[kind][HALF_W-1:0]) + (HALF_W + 1)'(drain_counts[kind]);
      end

      write_valid  <= low_valid;
      write_source <= low_source;
      for (int kind = 0; kind < SOURCE_EVENTS; kind++) begin
        write_value[kind] <= {low_sum[kind][STAT_W-1:HALF_W] + HALF_W'(low_carry[kind]),
                              low_sum[kind][HALF_W-1:0]};
      end
    end
  end

  // Totals for the walker, cleared before run
  bvx_ram_1r1w #(
      .DEPTH(NUM_ADAPTERS),
      .WIDTH($bits(totals_t)),
      .READ_LATENCY(1)
  ) u_totals (
      .clk(clk),
      .rst_n(rst_n),
      .write(write_valid),
      .write_address(write_source),
      .write_data(write_value),
      .read(1'b1),
      .read_address(walk_source),
      .read_data(stored)
  );

  // Copy of the totals for register reads
  bvx_ram_1r1w #(
      .DEPTH(NUM_ADAPTERS),
      .WIDTH($bits(totals_t)),
      .READ_LATENCY(1)
  ) u_readback (
      .clk(clk),
      .rst_n(rst_n),
      .write(write_valid),
      .write_address(write_source),
      .write_data(write_value),
      .read(read_port.read),
      .read_address(read_port.address[EVENT_INDEX_W+:ADAPTER_W]),
      .read_data(read_totals)
  );

  always_ff @(posedge clk) begin
    if (read_port.read) read_event <= read_port.address[EVENT_INDEX_W-1:0];
  end

  assign read_port.data = read_totals[read_event];

endmodule
