// Reorder reset for a restarted peer

module bvx_ero_restart
  import bvx_pkg::*;
  import bvx_ero_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Request from the restart handshake
    bvx_peer_reset_if.unit peer_reset,

    // Context state of the peer
    input logic [NUM_CONTEXTS-1:0] idle,
    input logic [NUM_CONTEXTS-1:0] head_valid,
    input logic                    input_held,
    input logic [   ADAPTER_W-1:0] held_source,

    // Peer whose contexts are being flushed
    output logic                    flush_active,
    output logic [   ADAPTER_W-1:0] flush_adapter,
    output logic [NUM_CONTEXTS-1:0] flushing,
    output logic                    unsync,

    // Reassembly contexts of the peer, one a cycle
    output logic               reasm_reset,
    output logic [REASM_W-1:0] reasm_reset_address,
    input  logic               reasm_reset_taken
);

  localparam int unsigned PEER_REASM = NUM_LANES * NUM_CLASSES + NUM_CLASSES;
  localparam int unsigned STEP_W = $clog2(PEER_REASM);

  // Cells released before the windows drained reach the reassembly stage up to seven cycles
  // later, so the contexts are reset only after eight more cycles
  localparam int unsigned SETTLE_CYCLES = 8;

  typedef enum logic [2:0] {
    RESTART_IDLE   = 3'd0,
    RESTART_DRAIN  = 3'd1,
    RESTART_SETTLE = 3'd2,
    RESTART_REASM  = 3'd3,
    RESTART_DONE   = 3'd4
  } restart_state_e;

  restart_state_e              state;
  logic           [STEP_W-1:0] step;
  logic                        unicast_empty;
  logic                        multicast_empty;
  logic                        peer_held;
  logic                        drained;

  // Contexts of the peer are empty once neither holds a cell, a burst or a search
  assign unicast_empty   = idle[{1'b0, flush_adapter}] && !head_valid[{1'b0, flush_adapter}];
  assign multicast_empty = idle[{1'b1, flush_adapter}] && !head_valid[{1'b1, flush_adapter}];
  assign peer_held       = input_held && held_source == flush_adapter;
  assign drained         = state == RESTART_DRAIN && unicast_empty && multicast_empty && !peer_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= RESTART_IDLE;
      step          <= '0;
      flush_adapter <= '0;
    end else begin
      case (state)
        RESTART_IDLE: begin
          if (peer_reset.request) begin
            state         <= RESTART_DRAIN;
            flush_adapter <= peer_reset.adapter;
          end
        end
        RESTART_DRAIN: begin
          if (drained) begin
            state <= RESTART_SETTLE;
            step  <= '0;
          end
        end
        RESTART_SETTLE: begin
          step <= step + 1'b1;
          if (unsync) begin
            state <= RESTART_REASM;
            step  <= '0;
          end
        end
        RESTART_REASM: begin
          if (reasm_reset_taken) begin
            step <= step + 1'b1;
            if (step == STEP_W'(PEER_REASM - 1)) state <= RESTART_DONE;
          end
        end
        default: state <= RESTART_IDLE;
      endcase
    end
  end

  assign flush_active = state != RESTART_IDLE;
  assign unsync       = state == RESTART_SETTLE && step == STEP_W'(SETTLE_CYCLES - 1);

  always_comb begin
    flushing = '0;
    flushing[{1'b0, flush_adapter}] = flush_active;
    flushing[{1'b1, flush_adapter}] = flush_active;
  end

  // Unicast contexts of every lane and class, then the multicast context of every class
  assign reasm_reset = state == RESTART_REASM;
  assign reasm_reset_address = (step < STEP_W'(NUM_LANES * NUM_CLASSES))
      ? REASM_W'(flow_index(step[CLASS_W+:LANE_W], step[CLASS_W-1:0], flush_adapter))
      : REASM_W'(UNICAST_REASM) + REASM_W'({step[CLASS_W-1:0], flush_adapter});

  // The request falls in the cycle after done
  assign peer_reset.done = state == RESTART_DONE;

endmodule
