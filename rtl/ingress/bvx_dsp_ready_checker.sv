// Dispatcher service count checker

module bvx_dsp_ready_checker
  import bvx_pkg::*;
#(
  parameter int unsigned FLIGHT_W = 5,
  parameter int unsigned FLIGHT_MAX = 17
) (
  input logic                                 clk,
  input logic                                 rst_n,
  input logic                                 pop,
  input logic                                 pop_multicast,
  input logic [CLASS_W-1:0]                   pop_class,
  input logic                                 done_valid,
  input logic [IQUEUE_W-1:0]                  done_queue,
  input logic [NUM_CLASSES-1:0][FLIGHT_W-1:0] class_flight,
  input logic [FLIGHT_W-1:0]                  unicast_flight
);

  localparam int unsigned OPEN_W = 16;

  logic [NUM_CLASSES-1:0][OPEN_W-1:0] class_open;
  logic [OPEN_W-1:0]                  unicast_open;
  logic                               done_unicast;
  logic [CLASS_W-1:0]                 done_class;

  assign done_unicast = done_valid && !done_queue[IQUEUE_W-1];
  assign done_class   = done_queue[CLASS_W-1:0];

  // Count pops less done reports, wider than the design
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_open   <= '0;
      unicast_open <= '0;
    end else begin
      unicast_open <= unicast_open + OPEN_W'(pop && !pop_multicast) - OPEN_W'(done_unicast);
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        class_open[class_index] <= class_open[class_index]
                                   + OPEN_W'(pop && !pop_multicast && pop_class == CLASS_W'(class_index))
                                   - OPEN_W'(done_unicast && done_class == CLASS_W'(class_index));
      end
    end
  end

  // No done report for a class with nothing in flight
  a_class_flight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) done_unicast |-> class_flight[done_class] != '0);

  a_unicast_flight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) done_unicast |-> unicast_flight != '0);

  // Services in flight stay within the bound the counts are sized for, and the counts never wrap
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_flight
    a_class_flight_room :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(class_open[class_index]) <= FLIGHT_MAX);

    a_class_flight_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        OPEN_W'(class_flight[class_index]) == class_open[class_index]);
  end

  a_unicast_flight_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(unicast_open) <= FLIGHT_MAX);

  a_unicast_flight_count :
  assert property (@(posedge clk) disable iff (!rst_n) OPEN_W'(unicast_flight) == unicast_open);

endmodule

bind bvx_dsp_ready bvx_dsp_ready_checker #(
  .FLIGHT_W(FLIGHT_W),
  .FLIGHT_MAX(SERVICES_IN_FLIGHT)
) u_ready_checker (
  .clk(clk),
  .rst_n(rst_n),
  .pop(pop),
  .pop_multicast(pop_multicast),
  .pop_class(pop_class),
  .done_valid(service_done.valid),
  .done_queue(service_done.queue_id),
  .class_flight(class_flight),
  .unicast_flight(unicast_flight)
);
