// Multicast backpressure source

module bvx_mc_pause
  import bvx_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  input  config_t                cfg,
  input  logic [NUM_CLASSES-1:0] congested,
  output logic                   send,
  output logic [NUM_CLASSES-1:0] classes
);

  logic [NUM_CLASSES-1:0] active;
  logic [NUM_CLASSES-1:0] reported;
  logic [           15:0] since_sent;
  logic                   due;

  // Report lossless classes only, at once for a new class and then at the refresh interval
  assign active = congested & cfg.lossless & {NUM_CLASSES{cfg.run}};
  assign due    = (active != '0) && (((active & ~reported) != '0) || (since_sent >= cfg.lnk_pause_refresh));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send       <= 1'b0;
      classes    <= '0;
      reported   <= '0;
      since_sent <= '0;
    end else begin
      send <= due;
      if (due) begin
        classes    <= active;
        reported   <= active;
        since_sent <= 16'd1;  // Counts the cycle of the send, so sends are the interval apart
      end else begin
        reported <= reported & active;
        if (since_sent != '1) since_sent <= since_sent + 1'b1;
      end
    end
  end

endmodule
