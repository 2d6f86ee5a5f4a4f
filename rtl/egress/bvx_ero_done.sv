// Lossless multicast done reports

module bvx_ero_done
  import bvx_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   enable,
    input logic [NUM_CLASSES-1:0] lossless,

    // Up to two packets of one reassembly context finish in a cycle
    input logic                 multicast,
    input logic [ADAPTER_W-1:0] source,
    input logic [  CLASS_W-1:0] tclass,
    input logic                 old_valid,
    input logic [    SEQ_W-1:0] old_seq,
    input logic                 new_valid,
    input logic [    SEQ_W-1:0] new_seq,

           bvx_mc_done_if.reassembly mc_done,
    output logic                     space,
    output logic                     overflow
);

  localparam int unsigned DEPTH = 32;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic [ADAPTER_W-1:0] source;
    logic [CLASS_W-1:0]   tclass;
    logic [SEQ_W-1:0]     packet_seq;
  } report_t;

  report_t                entries   [DEPTH];
  logic    [INDEX_W-1:0]  write_index;
  logic    [INDEX_W-1:0]  read_index;
  logic    [COUNT_W-1:0]  count;
  logic                   reported;
  logic                   push_old;
  logic                   push_new;
  logic    [COUNT_W-1:0]  pushes;
  logic    [COUNT_W+1:0]  filled;

  assign reported = enable && multicast && lossless[tclass];
  assign push_old = reported && old_valid;
  assign push_new = reported && new_valid;
  assign pushes   = COUNT_W'(push_old) + COUNT_W'(push_new);

  // Older packet first, so reports of one context keep their order
  always_ff @(posedge clk) begin
    if (push_old) entries[write_index] <= '{source: source, tclass: tclass, packet_seq: old_seq};
    if (push_new) begin
      entries[write_index+INDEX_W'(push_old)] <= '{
          source: source,
          tclass: tclass,
          packet_seq: new_seq
      };
    end
  end

  // Pop one report a cycle, since the permit unit takes every one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
      count       <= '0;
    end else begin
      write_index <= write_index + INDEX_W'(pushes);
      if (count != '0) read_index <= read_index + 1'b1;
      count <= count + pushes - COUNT_W'(count != '0);
    end
  end

  // Releases stop while the queue lacks room for two reports of every cell between the release
  // decision and reassembly, because a cell can close a partial packet and its own in one cycle
  assign space    = count <= COUNT_W'(DEPTH - 20);
  assign filled   = (COUNT_W + 2)'(count) + (COUNT_W + 2)'(pushes) - (COUNT_W + 2)'(count != '0);
  assign overflow = filled > (COUNT_W + 2)'(DEPTH);

  assign mc_done.valid      = count != '0;
  assign mc_done.source     = entries[read_index].source;
  assign mc_done.tclass     = entries[read_index].tclass;
  assign mc_done.packet_seq = entries[read_index].packet_seq;

endmodule
