// Unreachable destination flush detector

module bvx_dsp_flush
  import bvx_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  input  config_t                 cfg,
  input  logic [NUM_ADAPTERS-1:0] reachable,
  output logic [NUM_ADAPTERS-1:0] flush,
  output logic                    flush_event
);

  localparam int unsigned TICK_W = 8;
  localparam int unsigned WAIT_W = 17;

  logic [TICK_W-1:0]                   prescale;
  logic                                tick;
  logic [NUM_ADAPTERS-1:0][WAIT_W-1:0] waited;
  logic [NUM_ADAPTERS-1:0]             unreached;
  logic [NUM_ADAPTERS-1:0]             entering;
  logic [NUM_ADAPTERS-1:0]             owed;
  logic [ADAPTER_W-1:0]                visit;
  logic                                enabled;
  logic [WAIT_W-1:0]                   hold_steps;

  assign enabled    = (cfg.dsp_flush_hold != '0);
  assign hold_steps = WAIT_W'(cfg.dsp_flush_hold[23:TICK_W]) + WAIT_W'(cfg.dsp_flush_hold[TICK_W-1:0] != '0);
  assign unreached  = cfg.active_adapters & ~reachable & {NUM_ADAPTERS{enabled && cfg.run}};

  // Count the time in steps of 256 cycles, and round the hold-down up to whole steps
  always_ff @(posedge clk) begin
    if (!rst_n) prescale <= '0;
    else prescale <= prescale + 1'b1;
  end

  assign tick = (prescale == '1);

  // Time each active adapter that no usable link reaches, and flush it once the hold-down is over.
  // A count above the setting waits a whole step, so the flush never comes early.
  for (genvar adapter = 0; adapter < NUM_ADAPTERS; adapter++) begin : g_entering
    assign entering[adapter] = unreached[adapter] && !flush[adapter] && (waited[adapter] > hold_steps);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited <= '0;
      flush  <= '0;
    end else begin
      for (int adapter = 0; adapter < NUM_ADAPTERS; adapter++) begin
        if (!unreached[adapter]) waited[adapter] <= '0;
        else if (tick && waited[adapter] != '1) waited[adapter] <= waited[adapter] + 1'b1;
        flush[adapter] <= unreached[adapter] && (flush[adapter] || entering[adapter]);
      end
    end
  end

  // Report each adapter that starts a flush as one event, found by a pointer that visits one adapter a
  // cycle, because many adapters can start in one cycle when a plane fails
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed        <= '0;
      visit       <= '0;
      flush_event <= 1'b0;
    end else begin
      visit       <= visit + 1'b1;
      flush_event <= owed[visit];
      owed        <= (owed & ~(NUM_ADAPTERS'(1'b1) << visit)) | entering;
    end
  end

endmodule
