// Credit scheduler definitions

package bvx_ecs_pkg;
  import bvx_pkg::*;

  // Flow table banks, selected by the low source bits. Sparse flows of 128 sources need about
  // two operations a cycle for flow status, arrivals, grants and the walker, so two banks
  // would leave flow status waiting in the link message stores.
  localparam int unsigned FLOW_BANKS = 4;
  localparam int unsigned BANK_SEL_W = $clog2(FLOW_BANKS);
  localparam int unsigned BANK_FLOWS = NUM_FLOWS / FLOW_BANKS;
  localparam int unsigned BANK_ADDR_W = FLOW_W - BANK_SEL_W;

  // Arithmetic widths
  localparam int unsigned SLOTS_W = 16;
  localparam int unsigned DELTA_W = SLOTS_W + 1;
  localparam int unsigned TAKEN_W = 17;
  localparam int unsigned SOURCE_DEFICIT_W = 15;
  localparam int unsigned DEFICIT_W = 18;
  localparam int unsigned QUANTUM_W = 12;
  localparam int unsigned CREDIT_W = 13;
  localparam int unsigned WAITING_W = FLOW_W + 1;
  localparam int unsigned CLOCK_W = 16;

  // Doublings of a quantum in a deficit round robin, all ones for a child that sets none
  localparam int unsigned SHIFT_W = 4;
  localparam logic [SHIFT_W-1:0] SHIFT_NONE = '1;

  // Port shaper. Tokens count 1/65536 byte, and a rate scale of 256 is one lane.
  localparam int unsigned RATE_W = 12;
  localparam int unsigned SCALE_W = 15;
  localparam int unsigned TOKEN_FRACTION_W = 16;
  localparam int unsigned INCREMENT_W = 27;
  localparam int unsigned TOKEN_W = 40;

  // A lane drains an eighth of the host transmit bus, 16 bytes per cycle (68.2 Gb/s). Tokens
  // per cycle of one lane, divided by 256.
  localparam int unsigned LANE_TOKENS = 4096;

  // Global cell shaper, one cell per cycle
  localparam int unsigned CELL_TOKEN_W = 20;
  localparam int unsigned CELL_BURST = 128;

  // Steps of bytes per cell for the cell estimate of a grant, and cells per grant
  localparam int unsigned DENSITY_STEPS = 9;
  localparam int unsigned DENSITY_BYTES[DENSITY_STEPS] = '{64, 80, 96, 112, 128, 160, 192, 224, 256};
  localparam int unsigned CHARGE_W = 7;
  localparam int unsigned DENSITY_W = $clog2(DENSITY_STEPS);

  // Bytes and cells a flow is expected to bring that the shapers have already been charged
  localparam int unsigned EXPECT_W = 22;
  localparam int unsigned BYTE_CHARGE_W = EXPECT_W + 2;
  localparam int unsigned CELL_CHARGE_W = SLOTS_W + 2;

  // Bucket depth in credits. A shallow bucket loses the tokens of every short gap in demand
  // and keeps a saturated port a few percent below its rate.
  localparam int unsigned BURST_SHIFT = 5;

  // Arrival queue per bank. Cells of one flow that arrive back to back share an entry, and
  // the queue is handed to its bank ahead of other work once it is nearly full or its oldest
  // entry has waited the patience.
  localparam int unsigned ARRIVAL_DEPTH = 4;
  localparam int unsigned ARRIVAL_MERGE = 16;
  localparam int unsigned ARRIVAL_PATIENCE = 15;
  localparam int unsigned ARRIVAL_CELLS_W = $clog2(ARRIVAL_MERGE + 1);
  localparam int unsigned ARRIVAL_BYTES_W = $clog2(ARRIVAL_MERGE * SLOT_BYTES + 1);

  // Operations on the flow table
  typedef enum logic [1:0] {
    OP_WALK    = 2'd0,
    OP_ARRIVAL = 2'd1,
    OP_GRANT   = 2'd2,
    OP_STATUS  = 2'd3
  } flow_op_e;

  typedef struct packed {
    flow_op_e                kind;
    logic                    clear;
    logic [FLOW_W-1:0] flow;
    logic [ARRIVAL_BYTES_W-1:0] bytes;
    logic [ARRIVAL_CELLS_W-1:0] cells;
    logic [FPORT_W-1:0]      port;
    logic [TOTAL_W-1:0]      queued_bytes;
    logic [TOTAL_W-1:0]      queued_cells;
    logic [TOTAL_W-1:0]      sent_bytes;
    logic [TOTAL_W-1:0]      aged_bytes;
  } flow_op_t;

  // Fields written in the first compute stage
  typedef struct packed {
    logic [TOTAL_W-1:0] queued_bytes;
    logic [TOTAL_W-1:0] queued_cells;
    logic [TOTAL_W-1:0] sent_bytes;
    logic [TOTAL_W-1:0] aged_bytes;
    logic [TOTAL_W-1:0] arrived_bytes;
    logic [TOTAL_W-1:0] arrived_cells;
    logic [TOTAL_W-1:0] written_off;
    logic               mark_valid;
    logic [TOTAL_W-1:0] mark_sent;
    logic [CLOCK_W-1:0] mark_time;
    logic [FPORT_W-1:0] port;
  } flow_report_t;

  // Fields written in the second compute stage
  typedef struct packed {
    logic [TOTAL_W-1:0]          granted_bytes;
    logic [TOTAL_W-1:0]          echo_cells;
    logic [SLOTS_W-1:0]          credit_slots;
    logic [SLOTS_W-1:0]          reservation;
    logic [TAKEN_W-1:0]          taken;
    logic [SOURCE_DEFICIT_W-1:0] deficit;
    logic [DENSITY_W-1:0]        density;
    logic [EXPECT_W-1:0]         expected_bytes;
    logic [SLOTS_W-1:0]          expected_cells;
    logic                        open;
    logic                        listed;
  } flow_credit_t;

  typedef struct packed {
    flow_report_t report;
    flow_credit_t credit;
  } flow_entry_t;

  // What the active list does with its head after a grant attempt
  typedef enum logic [1:0] {
    LIST_KEEP   = 2'd0,
    LIST_ROTATE = 2'd1,
    LIST_REMOVE = 2'd2
  } list_action_e;

  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    list_action_e            action;
    logic                    refused;
    logic                    granted;
    logic [SHIFT_W-1:0]      fit;
  } list_result_t;

  // Bookkeeping change from one flow-table operation
  // A reservation grows only through a grant or an echo raise, and each comes from one bank a
  // cycle at most, so the growth of every bank is split by kind and the banks can be ORed.
  typedef struct packed {
    logic [EQUEUE_W-1:0]       out_queue;
    logic signed [DELTA_W-1:0] reservation;
    logic [SLOTS_W-1:0]        grant_growth;
    logic [SLOTS_W-1:0]        other_growth;
    logic signed [1:0]         waiting;
  } flow_delta_t;

  // Slots of one maximum packet, rounded up
  function automatic logic [SLOTS_W-1:0] packet_slots(logic [PKT_LEN_W-1:0] max_packet,
                                                      cell_size_e size);
    logic [  SLOTS_W-1:0] quarter_cells;
    logic [PKT_LEN_W+8:0] third;
    quarter_cells = (SLOTS_W'(max_packet) + SLOTS_W'(63)) >> 6;
    third = (PKT_LEN_W + 9)'(quarter_cells + SLOTS_W'(2)) * (PKT_LEN_W + 9)'(171);
    case (size)
      CELL_SIZE_192: packet_slots = SLOTS_W'(third >> 9);
      CELL_SIZE_256: packet_slots = (quarter_cells + SLOTS_W'(3)) >> 2;
      default:       packet_slots = (quarter_cells + SLOTS_W'(1)) >> 1;
    endcase
  endfunction

  // Highest set bit of a size, zero for zero
  function automatic logic [SHIFT_W-1:0] top_bit(logic [CREDIT_W-1:0] size);
    top_bit = '0;
    for (int index = 0; index < CREDIT_W; index++) begin
      if (size[index]) top_bit = SHIFT_W'(index);
    end
  endfunction

  // Doublings that lift a quantum to at least 2^target, zero for a zero quantum
  function automatic logic [SHIFT_W-1:0] quantum_shift(logic [QUANTUM_W-1:0] quantum,
                                                       logic [SHIFT_W-1:0] target);
    logic [SHIFT_W-1:0] top;
    top = top_bit(CREDIT_W'(quantum));
    quantum_shift = (quantum != '0 && target > top) ? target - top : '0;
  endfunction

  // Quantum doubled shift times, saturated
  function automatic logic [QUANTUM_W-1:0] shifted_quantum(logic [QUANTUM_W-1:0] quantum,
                                                           logic [SHIFT_W-1:0] shift);
    logic [QUANTUM_W+(1<<SHIFT_W)-1:0] wide;
    wide = (QUANTUM_W + (1 << SHIFT_W))'(quantum) << shift;
    shifted_quantum = (wide[QUANTUM_W+(1<<SHIFT_W)-1:QUANTUM_W] != '0) ? '1 : wide[QUANTUM_W-1:0];
  endfunction

  // Output queue of a flow
  function automatic logic [EQUEUE_W-1:0] flow_queue(logic [FLOW_W-1:0] flow);
    flow_queue = EQUEUE_W'(flow >> ADAPTER_W);
  endfunction

endpackage
