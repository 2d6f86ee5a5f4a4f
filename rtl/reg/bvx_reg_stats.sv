// Host port and class statistics

module bvx_reg_stats
  import bvx_pkg::*;
#(
  parameter int unsigned KEEP_W = HOST_BYTES
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     clear,
  input  logic                     beat,
  input  logic [LANE_W-1:0]        lane,
  input  logic [CLASS_W-1:0]       tclass,
  input  logic [KEEP_W-1:0]        keep,
  input  logic                     last,
  input  logic                     read,
  input  logic [EQUEUE_W-1:0]      read_entry,
  output logic [2*STAT_W-1:0]      read_data
);

  localparam int unsigned ENTRIES = NUM_LANES * NUM_CLASSES;
  localparam int unsigned NEAR_BYTES_W = 16;
  localparam int unsigned NEAR_PACKETS_W = 8;
  localparam int unsigned HALF_W = STAT_W / 2;
  localparam int unsigned BEAT_BYTES_W = HOST_BYTE_W + 1;

  typedef struct packed {
    logic [STAT_W-1:0] packets;
    logic [STAT_W-1:0] bytes;
  } entry_t;

  // Packet contexts per lane
  logic [NUM_LANES-1:0]                    in_packet;
  logic [NUM_LANES-1:0][CLASS_W-1:0]       packet_class;

  // Beat stage
  logic                                    beat_valid;
  logic [EQUEUE_W-1:0]                     beat_entry;
  logic [BEAT_BYTES_W-1:0]                 beat_bytes;
  logic                                    beat_last;
  logic [3:0][HOST_BYTE_W-2:0]             quarter_bytes;
  logic [CLASS_W-1:0]                      beat_class;

  // Near accumulators in flops
  logic [ENTRIES-1:0][NEAR_BYTES_W-1:0]    near_bytes;
  logic [ENTRIES-1:0][NEAR_PACKETS_W-1:0]  near_packets;

  // Drain walker and its add pipeline
  logic [EQUEUE_W-1:0]                     walk_entry;
  logic                                    drain_valid;
  logic [EQUEUE_W-1:0]                     drain_entry;
  logic [NEAR_BYTES_W-1:0]                 drain_bytes;
  logic [NEAR_PACKETS_W-1:0]               drain_packets;
  entry_t                                  stored;
  logic                                    low_valid;
  logic [EQUEUE_W-1:0]                     low_entry;
  entry_t                                  low_sum;
  logic                                    low_bytes_carry;
  logic                                    low_packets_carry;
  logic                                    write_valid;
  logic [EQUEUE_W-1:0]                     write_entry;
  entry_t                                  write_value;

  // Count bytes of a beat in four quarters, because TKEEP is 128 bits wide
  function automatic logic [HOST_BYTE_W-2:0] count_quarter(logic [KEEP_W/4-1:0] bits);
    logic [HOST_BYTE_W-2:0] total;
    total = '0;
    for (int index = 0; index < KEEP_W / 4; index++) total += (HOST_BYTE_W - 1)'(bits[index]);
    return total;
  endfunction

  // Follow packets per lane and take the class from the first beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet    <= '0;
      packet_class <= '0;
    end else if (beat) begin
      in_packet[lane] <= !last;
      if (!in_packet[lane]) packet_class[lane] <= tclass;
    end
  end

  assign beat_class = in_packet[lane] ? packet_class[lane] : tclass;

  // Register the beat and its byte count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid    <= 1'b0;
      beat_entry    <= '0;
      beat_last     <= 1'b0;
      quarter_bytes <= '0;
    end else begin
      beat_valid <= beat;
      beat_entry <= {lane, beat_class};
      beat_last  <= last;
      for (int quarter = 0; quarter < 4; quarter++) begin
        quarter_bytes[quarter] <= count_quarter(keep[quarter*KEEP_W/4+:KEEP_W/4]);
      end
    end
  end

  assign beat_bytes = BEAT_BYTES_W'(quarter_bytes[0]) + BEAT_BYTES_W'(quarter_bytes[1])
                      + BEAT_BYTES_W'(quarter_bytes[2]) + BEAT_BYTES_W'(quarter_bytes[3]);

  // Walk every entry in turn, so one entry is drained at most once in 64 cycles
  always_ff @(posedge clk) begin
    if (!rst_n) walk_entry <= '0;
    else walk_entry <= walk_entry + 1'b1;
  end

  // Add beats and take out what the walker drains
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      near_bytes    <= '0;
      near_packets  <= '0;
      drain_valid   <= 1'b0;
      drain_entry   <= '0;
      drain_bytes   <= '0;
      drain_packets <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        logic [NEAR_BYTES_W-1:0]   bytes_add;
        logic [NEAR_PACKETS_W-1:0] packets_add;
        bytes_add   = (beat_valid && beat_entry == EQUEUE_W'(entry)) ? NEAR_BYTES_W'(beat_bytes) : '0;
        packets_add = (beat_valid && beat_entry == EQUEUE_W'(entry)) ? NEAR_PACKETS_W'(beat_last) : '0;
        if (walk_entry == EQUEUE_W'(entry)) begin
          near_bytes[entry]   <= bytes_add;
          near_packets[entry] <= packets_add;
        end else begin
          near_bytes[entry]   <= near_bytes[entry] + bytes_add;
          near_packets[entry] <= near_packets[entry] + packets_add;
        end
      end
      drain_valid   <= (near_bytes[walk_entry] != '0) || (near_packets[walk_entry] != '0);
      drain_entry   <= walk_entry;
      drain_bytes   <= near_bytes[walk_entry];
      drain_packets <= near_packets[walk_entry];
    end
  end

  // Add the low halves, then the high halves with the carries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_valid         <= 1'b0;
      low_entry         <= '0;
      low_sum           <= '0;
      low_bytes_carry   <= 1'b0;
      low_packets_carry <= 1'b0;
      write_valid       <= 1'b0;
      write_entry       <= '0;
      write_value       <= '0;
    end else if (clear) begin
      low_valid   <= 1'b0;
      write_valid <= 1'b1;
      write_entry <= walk_entry;
      write_value <= '0;
    end else begin
      low_valid <= drain_valid;
      low_entry <= drain_entry;
      low_sum.bytes[STAT_W-1:HALF_W] <= stored.bytes[STAT_W-1:HALF_W];
      low_sum.packets[STAT_W-1:HALF_W] <= stored.packets[STAT_W-1:HALF_W];
      {low_bytes_carry, low_sum.bytes[HALF_W-1:0]} <=
          (HALF_W + 1)'(stored.bytes[HALF_W-1:0]) + (HALF_W + 1)'(drain_bytes);
      {low_packets_carry, low_sum.packets[HALF_W-1:0]} <=
          (HALF_W + 1)'(stored.packets[HALF_W-1:0]) + (HALF_W + 1)'(drain_packets);

      write_valid <= low_valid;
      write_entry <= low_entry;
      write_value.bytes <= {low_sum.bytes[STAT_W-1:HALF_W] + HALF_W'(low_bytes_carry),
                            low_sum.bytes[HALF_W-1:0]};
      write_value.packets <= {low_sum.packets[STAT_W-1:HALF_W] + HALF_W'(low_packets_carry),
                              low_sum.packets[HALF_W-1:0]};
    end
  end

  // Totals for the walker, cleared by the walker during initialization
  bvx_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(entry_t)),
      .READ_LATENCY(1)
  ) u_totals (
      .clk(clk),
      .rst_n(rst_n),
      .write(write_valid),
      .write_address(write_entry),
      .write_data(write_value),
      .read(1'b1),
      .read_address(walk_entry),
      .read_data(stored)
  );

  // Copy of the totals for register reads
  bvx_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(entry_t)),
      .READ_LATENCY(1)
  ) u_readback (
      .clk(clk),
      .rst_n(rst_n),
      .write(write_valid),
      .write_address(write_entry),
      .write_data(write_value),
      .read(read),
      .read_address(read_entry),
      .read_data(read_data)
  );

endmodule
