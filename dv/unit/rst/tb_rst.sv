// Restart handshake unit testbench

`timescale 1ns / 1ps

module tb_rst;
  import bvx_pkg::*;

  localparam longint WATCHDOG_CYCLES = 400000;
  localparam int UNITS = 4;
  localparam logic [RESTART_W-1:0] OWN_NUMBER = 8'd77;

  logic                                   clk;
  logic                                   rst_n;
  config_t                                cfg;
  longint                                 cycle;
  logic [NUM_ADAPTERS-1:0][RESTART_W-1:0] peer_number;
  logic [NUM_ADAPTERS-1:0]                peer_recorded;
  logic [RESTART_STATE_W-1:0]             peer_state;
  rst_events_t                            events;

  bvx_msg_if restart_in (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_msg_if restart_out[NUM_LINKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_reach_if reach (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_peer_reset_if reset_vca (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_peer_reset_if reset_dsp (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_peer_reset_if reset_ecs (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_peer_reset_if reset_ero (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_rst u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .restart_in(restart_in.sink),
      .restart_out(restart_out),
      .reach(reach.sprayer),
      .peer_reset_vca(reset_vca.manager),
      .peer_reset_dsp(reset_dsp.manager),
      .peer_reset_ecs(reset_ecs.manager),
      .peer_reset_ero(reset_ero.manager),
      .peer_number(peer_number),
      .peer_recorded(peer_recorded),
      .peer_state(peer_state),
      .events(events)
  );

  always #1 clk = ~clk;

  // Stimulus knobs
  int                                     link_ready_percent;
  int                                     link_ready_period;
  int                                     link_ready_phase;
  logic [NUM_LINKS-1:0]                   link_usable;
  logic [NUM_LINKS-1:0][NUM_ADAPTERS-1:0] link_reach;
  int                                     done_delay_max;
  int                                     done_delay_fixed;
  logic [UNITS-1:0]                       done_blocked;
  logic [NUM_LINKS-1:0]                   link_ready;

  // Reference model of the handshake, from the restart rules of the protocol document
  logic [NUM_ADAPTERS-1:0][RESTART_W-1:0] model_number;
  logic [NUM_ADAPTERS-1:0]                model_recorded;
  logic [NUM_ADAPTERS-1:0]                model_complete;
  logic [NUM_ADAPTERS-1:0]                model_pending;
  logic [NUM_ADAPTERS-1:0]                model_answer_due;
  logic [NUM_ADAPTERS-1:0]                model_request_due;
  logic                                   model_resetting;
  logic [UNITS-1:0]                       model_done_seen;
  logic [UNITS-1:0]                       model_late;
  int                                     model_reset_age;
  logic [ADAPTER_W-1:0]                   model_reset_peer;
  int                                     model_refresh_left;
  int                                     expect_new;
  int                                     expect_stale;
  int                                     expect_in;
  int                                     expect_timeout;
  int                                     resets_of       [NUM_ADAPTERS];
  int                                     answers_out     [NUM_ADAPTERS];
  int                                     requests_out    [NUM_ADAPTERS];

  // Counts taken from the outputs
  int                                     seen_new;
  int                                     seen_stale;
  int                                     seen_in;
  int                                     seen_out;
  int                                     seen_timeout;
  int                                     last_timeout_adapter;

  int                                     test_errors;
  int                                     tests_passed;
  int                                     tests_failed;

  // Message applied in the next cycle
  logic                                   apply_valid;
  logic                                   last_new;
  logic [ADAPTER_W-1:0]                   last_new_peer;
  peer_message_t                          apply_message;

  function automatic void fail(string text);
    test_errors++;
    if (test_errors <= 10) $display("[tb_rst] cycle %0d ERROR %s", cycle, text);
  endfunction

  // Stop a hung run
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("[tb_rst] watchdog expired at cycle %0d", cycle);
        $display("%0d passed, %0d failed", tests_passed, tests_failed + 1);
        $finish;
      end
    end
  end

  // Drive the reachability and the link ready inputs
  assign reach.usable = link_usable;
  assign reach.adapters = link_reach;
  assign reach.multicast_usable = '0;
  assign reach.peer_xoff = '0;
  assign reach.unreached = '0;
  assign reach.reachable = '0;

  logic          [NUM_LINKS-1:0] out_valid;
  peer_message_t [NUM_LINKS-1:0] out_message;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    assign restart_out[link].ready = link_ready[link];
    assign out_valid[link]         = restart_out[link].valid;
    assign out_message[link]       = restart_out[link].message;
  end

  always @(posedge clk) begin
    link_ready_phase <= (link_ready_phase + 1 >= link_ready_period) ? 0 : link_ready_phase + 1;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (link_ready_period != 0) link_ready[link] <= (link_ready_phase == 0);
      else link_ready[link] <= ($urandom_range(99, 0) < link_ready_percent);
    end
  end

  // Units that answer a peer reset after a random delay, or once unblocked, even if the request
  // has fallen meanwhile
  task automatic unit_model(int index);
    int delay;
    forever begin
      @(posedge clk);
      case (index)
        0: reset_vca.done <= 1'b0;
        1: reset_dsp.done <= 1'b0;
        2: reset_ecs.done <= 1'b0;
        default: reset_ero.done <= 1'b0;
      endcase
      if (rst_n && unit_request(index)) begin
        delay = (done_delay_fixed >= 0) ? done_delay_fixed : $urandom_range(done_delay_max, 0);
        repeat (delay) @(posedge clk);
        while (done_blocked[index]) @(posedge clk);
        case (index)
          0: reset_vca.done <= 1'b1;
          1: reset_dsp.done <= 1'b1;
          2: reset_ecs.done <= 1'b1;
          default: reset_ero.done <= 1'b1;
        endcase
        @(posedge clk);
        case (index)
          0: reset_vca.done <= 1'b0;
          1: reset_dsp.done <= 1'b0;
          2: reset_ecs.done <= 1'b0;
          default: reset_ero.done <= 1'b0;
        endcase
      end
    end
  endtask

  function automatic logic unit_request(int index);
    case (index)
      0: return reset_vca.request;
      1: return reset_dsp.request;
      2: return reset_ecs.request;
      default: return reset_ero.request;
    endcase
  endfunction

  function automatic logic [UNITS-1:0] unit_done();
    return {reset_ero.done, reset_ecs.done, reset_dsp.done, reset_vca.done};
  endfunction

  function automatic logic [UNITS-1:0] unit_requests();
    return {reset_ero.request, reset_ecs.request, reset_dsp.request, reset_vca.request};
  endfunction

  function automatic int first_requested();
    for (int index = 0; index < UNITS; index++) begin
      if (unit_request(index)) return index;
    end
    return 0;
  endfunction

  // Peers that some usable link reaches, the only ones a message can go to
  function automatic logic [NUM_ADAPTERS-1:0] reached();
    reached = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (link_usable[link]) reached = reached | link_reach[link];
    end
  endfunction

  function automatic logic [ADAPTER_W-1:0] unit_adapter(int index);
    case (index)
      0: return reset_vca.adapter;
      1: return reset_dsp.adapter;
      2: return reset_ecs.adapter;
      default: return reset_ero.adapter;
    endcase
  endfunction

  initial begin
    reset_vca.done = 1'b0;
    reset_dsp.done = 1'b0;
    reset_ecs.done = 1'b0;
    reset_ero.done = 1'b0;
    fork
      unit_model(0);
      unit_model(1);
      unit_model(2);
      unit_model(3);
    join_none
  end

  // Classify a number against a record, half the range counting as new
  function automatic logic number_new(logic recorded, logic [RESTART_W-1:0] record, logic [RESTART_W-1:0] number);
    int difference;
    difference = int'(RESTART_W'(number - record));
    return !recorded || (difference >= 1 && difference <= 128);
  endfunction

  function automatic logic number_stale(logic recorded, logic [RESTART_W-1:0] record, logic [RESTART_W-1:0] number);
    int difference;
    difference = int'(RESTART_W'(number - record));
    return recorded && difference >= 129;
  endfunction

  // Step the model and check the outputs every cycle
  always @(posedge clk) begin
    restart_message_t fields;
    restart_message_t out_fields;
    int               sends;
    logic             is_new;
    logic             is_stale;
    logic [ADAPTER_W-1:0] peer;

    sends = 0;
    if (!rst_n || !cfg.restart_enable) begin
      model_recorded    <= '0;
      model_number      <= '0;
      model_complete    <= '0;
      model_pending     <= '0;
      model_answer_due  <= '0;
      model_request_due <= '0;
      apply_valid       <= 1'b0;
      last_new          <= 1'b0;
      model_refresh_left <= 0;
    end else begin
      // Refresh every active incomplete peer
      if (model_refresh_left == 0) begin
        for (int index = 0; index < NUM_ADAPTERS; index++) begin
          if (cfg.active_adapters[index] && !model_complete[index]) model_request_due[index] <= 1'b1;
        end
        model_refresh_left <= (cfg.restart_refresh == 0) ? 0 : int'(cfg.restart_refresh) - 1;
      end else begin
        model_refresh_left <= model_refresh_left - 1;
      end

      // Check what leaves, a request clearing both due bits and an answer its own
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (out_valid[link]) begin
          sends++;
          peer = out_message[link].peer;
          out_fields = restart_message_t'(out_message[link].message);
          if (!link_ready[link]) fail($sformatf("message on link %0d that was not ready", link));
          if (!link_usable[link] || !link_reach[link][peer])
            fail($sformatf("message to %0d on link %0d that does not reach it", peer, link));
          if (model_pending[peer] || (model_resetting && model_reset_peer == peer))
            fail($sformatf("message to %0d during its peer reset", peer));
          if (out_fields.msg_type != MSG_RESTART || out_fields.number != cfg.restart_number
              || out_fields.flow != '0 || out_fields.reserved != '0)
            fail($sformatf("restart message fields %h", out_message[link].message));
          if (out_fields.held_valid != model_recorded[peer]
              || out_fields.held_number != (model_recorded[peer] ? model_number[peer] : '0))
            fail($sformatf("message to %0d holds %0d/%0d, model %0d/%0d", peer, out_fields.held_valid,
                           out_fields.held_number, model_recorded[peer], model_number[peer]));
          if (out_fields.answer) begin
            if (!model_answer_due[peer]) fail($sformatf("answer to %0d that is not due", peer));
            if (model_request_due[peer]) fail($sformatf("answer to %0d while a request is due", peer));
            answers_out[peer]++;
          end else begin
            if (!model_request_due[peer]) fail($sformatf("request to %0d that is not due", peer));
            requests_out[peer]++;
            model_request_due[peer] <= 1'b0;
          end
          model_answer_due[peer] <= 1'b0;
        end
      end
      if (sends > 1) fail("more than one restart message in a cycle");
      seen_out <= seen_out + sends;

      // Follow the peer resets the units see. A unit left behind by a timeout is not asked again
      // until its late done arrives, and that done counts for no reset.
      if (!model_resetting && unit_requests() != '0) begin
        peer = unit_adapter(first_requested());
        model_resetting   <= 1'b1;
        model_reset_peer  <= peer;
        // The reset started a cycle ago, so a new number applied then stays pending
        if (!model_pending[peer]) fail($sformatf("reset of %0d that is not pending", peer));
        if (!(last_new && last_new_peer == peer)) model_pending[peer] <= 1'b0;
        if (unit_requests() != ~model_late)
          fail($sformatf("reset of %0d asks units %b, late units %b", peer, unit_requests(), model_late));
        resets_of[peer]++;
        model_reset_age = 1;
      end
      if (model_resetting || unit_requests() != '0) begin
        logic [UNITS-1:0] seen;
        seen = model_done_seen | (unit_done() & ~model_late);
        if (model_resetting && unit_requests() != (~model_done_seen & ~model_late))
          fail($sformatf("units asked %b, done %b, late %b", unit_requests(), model_done_seen, model_late));
        if (seen == '1) begin
          model_resetting <= 1'b0;
          model_done_seen <= '0;
          model_late      <= model_late & ~unit_done();
          if (events.restart_timeout) fail("timeout in the cycle the last unit is done");
        end else if (cfg.restart_limit != '0 && model_reset_age >= 16 * int'(cfg.restart_limit)) begin
          model_resetting <= 1'b0;
          model_done_seen <= '0;
          model_late      <= (model_late & ~unit_done()) | ~seen;
          expect_timeout++;
          if (!events.restart_timeout) fail($sformatf("no timeout after %0d cycles", model_reset_age));
          else if (events.timeout_adapter != model_reset_peer)
            fail($sformatf("timeout names adapter %0d, the reset is of %0d", events.timeout_adapter, model_reset_peer));
        end else begin
          model_done_seen <= seen;
          model_late      <= model_late & ~unit_done();
          if (events.restart_timeout) fail($sformatf("timeout after %0d cycles", model_reset_age));
        end
        model_reset_age++;
      end else begin
        model_late <= model_late & ~unit_done();
        if (events.restart_timeout) fail("timeout with no reset running");
      end

      // Apply the message taken in the previous cycle
      peer   = apply_message.peer;
      is_new = 1'b0;
      if (apply_valid) begin
        fields   = restart_message_t'(apply_message.message);
        is_new   = number_new(model_recorded[peer], model_number[peer], fields.number);
        is_stale = number_stale(model_recorded[peer], model_number[peer], fields.number);
        expect_in++;
        if (is_new) begin
          expect_new++;
          model_recorded[peer] <= 1'b1;
          model_number[peer]   <= fields.number;
          model_complete[peer] <= 1'b0;
          model_pending[peer]  <= 1'b1;
        end
        if (is_stale) expect_stale++;
        if (!is_stale && fields.held_valid && fields.held_number == cfg.restart_number)
          model_complete[peer] <= 1'b1;
        if (!is_stale && !fields.answer) model_answer_due[peer] <= 1'b1;
      end
      last_new      <= apply_valid && is_new;
      last_new_peer <= peer;
      apply_valid   <= restart_in.valid && restart_in.ready;
      apply_message <= restart_in.message;

    end

    // Count events
    if (rst_n) begin
      seen_in    <= seen_in + int'(events.restart_in);
      seen_new   <= seen_new + int'(events.restart_new);
      seen_stale <= seen_stale + int'(events.restart_stale);
      seen_timeout <= seen_timeout + int'(events.restart_timeout);
      if (events.restart_timeout) last_timeout_adapter <= int'(events.timeout_adapter);
      if (events.restart_out != (sends != 0)) fail("restart_out event does not match the links");
    end
  end

  // Measure how long the credit scheduler's request stays up
  int ecs_request_run;
  int ecs_request_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      ecs_request_run  <= 0;
      ecs_request_last <= 0;
    end else if (reset_ecs.request) begin
      ecs_request_run <= ecs_request_run + 1;
    end else if (ecs_request_run != 0) begin
      ecs_request_last <= ecs_request_run;
      ecs_request_run  <= 0;
    end
  end

  // Compare the open vector and the records with the model
  always @(negedge clk) begin
    logic [NUM_ADAPTERS-1:0] expect_open;
    if (rst_n && cycle > 2) begin
      for (int index = 0; index < NUM_ADAPTERS; index++) begin
        expect_open[index] = !cfg.restart_enable
                             || (model_complete[index] && !model_pending[index]
                                 && !(model_resetting && model_reset_peer == ADAPTER_W'(index)));
      end
      if (reset_vca.open != expect_open || reset_ero.open != expect_open)
        fail($sformatf("open %h, model %h", reset_vca.open, expect_open));
      if (peer_recorded != model_recorded) fail("recorded peers differ from the model");
      for (int index = 0; index < NUM_ADAPTERS; index++) begin
        if (model_recorded[index] && peer_number[index] != model_number[index])
          fail($sformatf("number of %0d is %0d, model %0d", index, peer_number[index], model_number[index]));
      end
    end
  end

  // Send one restart message from a peer
  task automatic send_restart(int peer, int number, bit held_valid, int held_number, bit answer);
    restart_message_t fields;
    fields             = '0;
    fields.msg_type    = MSG_RESTART;
    fields.number      = RESTART_W'(number);
    fields.held_valid  = held_valid;
    fields.held_number = held_valid ? RESTART_W'(held_number) : '0;
    fields.answer      = answer;
    restart_in.valid <= 1'b1;
    restart_in.message.peer <= ADAPTER_W'(peer);
    restart_in.message.message <= message_t'(fields);
    @(posedge clk);
    while (!restart_in.ready) @(posedge clk);
    restart_in.valid <= 1'b0;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Wait until no reset runs and every due message has left
  task automatic settle(int limit);
    int waited;
    waited = 0;
    wait_cycles(2);
    while (waited < limit && (model_pending != '0 || model_resetting || (model_answer_due & reached()) != '0
                              || apply_valid)) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(4);
    if (waited >= limit) begin
      fail("handshake did not settle");
      $display("[tb_rst] pending %h resetting %0d peer %0d answers due %h held %0d peer %0d requests due %h",
               model_pending, model_resetting, model_reset_peer, model_answer_due, u_dut.held_valid,
               u_dut.held_peer, model_request_due);
    end
  endtask

  task automatic start_test(string name, logic enable);
    rst_n = 1'b0;
    restart_in.valid = 1'b0;
    restart_in.message = '0;
    cfg = '0;
    cfg.run = 1'b1;
    cfg.adapter_id = ADAPTER_W'(3);
    cfg.restart_number = OWN_NUMBER;
    cfg.restart_refresh = 16'd4000;
    link_ready_percent = 100;
    link_ready_period = 0;
    link_ready_phase = 0;
    link_usable = '1;
    link_reach = '1;
    done_delay_max = 6;
    done_delay_fixed = -1;
    done_blocked = '0;
    test_errors = 0;
    expect_new = 0;
    expect_stale = 0;
    expect_in = 0;
    expect_timeout = 0;
    seen_timeout = 0;
    last_timeout_adapter = -1;
    seen_new = 0;
    seen_stale = 0;
    seen_in = 0;
    seen_out = 0;
    model_resetting = 1'b0;
    model_done_seen = '0;
    model_late = '0;
    model_reset_age = 0;
    model_reset_peer = '0;
    for (int index = 0; index < NUM_ADAPTERS; index++) begin
      resets_of[index] = 0;
      answers_out[index] = 0;
      requests_out[index] = 0;
    end
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);
    @(negedge clk);
    cfg.restart_enable = enable;
    $display("[tb_rst] cycle %0d start %s", cycle, name);
  endtask

  task automatic check(string text, bit condition);
    if (!condition) fail(text);
  endtask

  task automatic finish_test(string name);
    check($sformatf("new count %0d, model %0d", seen_new, expect_new), seen_new == expect_new);
    check($sformatf("stale count %0d, model %0d", seen_stale, expect_stale), seen_stale == expect_stale);
    check($sformatf("taken count %0d, model %0d", seen_in, expect_in), seen_in == expect_in);
    check($sformatf("timeout count %0d, model %0d", seen_timeout, expect_timeout), seen_timeout == expect_timeout);
    if (test_errors == 0) begin
      tests_passed++;
      $display("[tb_rst] cycle %0d PASS %s (%0d in, %0d new, %0d stale, %0d out)", cycle, name, seen_in,
               seen_new, seen_stale, seen_out);
    end else begin
      tests_failed++;
      $display("[tb_rst] cycle %0d FAIL %s (%0d errors)", cycle, name, test_errors);
    end
  endtask

  // A new number resets the peer, the answer follows the reset, and an answer with our number completes
  task automatic test_new();
    start_test("new number", 1'b1);
    send_restart(5, 10, 1'b0, 0, 1'b0);
    settle(500);
    check("one reset of peer 5", resets_of[5] == 1);
    check("one answer to peer 5", answers_out[5] == 1);
    check("peer 5 still incomplete", !model_complete[5] && !reset_vca.open[5]);
    send_restart(5, 10, 1'b1, int'(OWN_NUMBER), 1'b1);
    settle(500);
    check("peer 5 open after its answer", reset_vca.open[5]);
    check("answer not answered", answers_out[5] == 1);
    check("no second reset", resets_of[5] == 1);
    finish_test("new number");
  endtask

  // A number behind the record is dropped without an answer, half the range away is new
  task automatic test_stale();
    start_test("stale number", 1'b1);
    send_restart(9, 200, 1'b1, int'(OWN_NUMBER), 1'b0);
    settle(500);
    check("peer 9 open", reset_vca.open[9]);
    send_restart(9, 199, 1'b1, int'(OWN_NUMBER), 1'b0);
    send_restart(9, 73, 1'b1, int'(OWN_NUMBER), 1'b0);
    settle(500);
    check("stale messages change nothing", reset_vca.open[9] && resets_of[9] == 1 && answers_out[9] == 1);
    send_restart(9, 72, 1'b0, 0, 1'b0);
    settle(500);
    check("half the range away is new", resets_of[9] == 2 && model_number[9] == 8'd72);
    send_restart(9, 72, 1'b1, int'(OWN_NUMBER) + 1, 1'b0);
    settle(500);
    check("wrong held number does not complete", !reset_vca.open[9] && answers_out[9] == 3);
    finish_test("stale number");
  endtask

  // Answers with a new number reset the peer and are not answered
  task automatic test_answer();
    start_test("answer", 1'b1);
    send_restart(12, 4, 1'b1, int'(OWN_NUMBER), 1'b1);
    settle(500);
    check("answer with a new number resets", resets_of[12] == 1);
    check("answer completes", reset_vca.open[12]);
    check("no answer to an answer", answers_out[12] == 0);
    send_restart(12, 4, 1'b1, int'(OWN_NUMBER), 1'b0);
    send_restart(12, 4, 1'b1, int'(OWN_NUMBER), 1'b0);
    send_restart(12, 4, 1'b1, int'(OWN_NUMBER), 1'b0);
    settle(500);
    check("repeated requests answered, merged while waiting", answers_out[12] >= 1 && answers_out[12] <= 3);
    finish_test("answer");
  endtask

  // Completion needs the peer's message to carry our own number, and refreshes stop once complete
  task automatic test_completion();
    start_test("completion and refresh", 1'b1);
    @(negedge clk);
    cfg.restart_enable = 1'b0;
    cfg.restart_refresh = 16'd300;
    cfg.active_adapters = '0;
    cfg.active_adapters[1] = 1'b1;
    cfg.active_adapters[2] = 1'b1;
    cfg.active_adapters[100] = 1'b1;
    @(negedge clk);
    cfg.restart_enable = 1'b1;
    wait_cycles(1000);
    check("requests to every incomplete active peer", requests_out[1] >= 3 && requests_out[2] >= 3
          && requests_out[100] >= 3);
    check("no request to an inactive peer", requests_out[5] == 0);
    send_restart(2, 30, 1'b1, int'(OWN_NUMBER), 1'b1);
    settle(500);
    begin
      int requests_before;
      requests_before = requests_out[2];
      wait_cycles(1000);
      check("no request to a complete peer", requests_out[2] == requests_before);
      check("peer 2 open", reset_vca.open[2]);
    end
    send_restart(1, 40, 1'b1, int'(OWN_NUMBER) - 1, 1'b1);
    send_restart(100, 50, 1'b0, 0, 1'b1);
    settle(500);
    check("peers 1 and 100 still incomplete", !reset_vca.open[1] && !reset_vca.open[100]);
    finish_test("completion and refresh");
  endtask

  // Two restarts of one peer each reset it
  task automatic test_two_restarts();
    start_test("two restarts of one peer", 1'b1);
    send_restart(20, 1, 1'b1, int'(OWN_NUMBER), 1'b0);
    settle(500);
    check("first restart opens", reset_vca.open[20] && resets_of[20] == 1);
    send_restart(20, 2, 1'b0, 0, 1'b0);
    settle(500);
    check("second restart resets again", resets_of[20] == 2 && !reset_vca.open[20]);
    send_restart(20, 2, 1'b1, int'(OWN_NUMBER), 1'b1);
    settle(500);
    check("second handshake completes", reset_vca.open[20]);
    finish_test("two restarts of one peer");
  endtask

  // A new number during a running reset of the same peer makes it run once more
  task automatic test_restart_during_reset();
    start_test("restart during a peer reset", 1'b1);
    done_blocked[3] = 1'b1;
    send_restart(30, 7, 1'b0, 0, 1'b0);
    wait_cycles(20);
    check("reset of 30 running", model_resetting && model_reset_peer == 7'd30);
    send_restart(30, 8, 1'b1, int'(OWN_NUMBER), 1'b0);
    send_restart(31, 9, 1'b1, int'(OWN_NUMBER), 1'b0);
    wait_cycles(50);
    check("held by one unit", model_resetting && model_reset_peer == 7'd30 && answers_out[30] == 0);
    check("peer 31 waits its turn", resets_of[31] == 0);
    done_blocked[3] = 1'b0;
    settle(1000);
    check("peer 30 reset twice", resets_of[30] == 2);
    check("peer 31 reset once", resets_of[31] == 1);
    check("answers follow the resets", answers_out[30] >= 1 && answers_out[31] == 1);
    check("both open", reset_vca.open[30] && reset_vca.open[31]);
    finish_test("restart during a peer reset");
  endtask

  // A unit that never answers ends the reset at the limit, and is asked again only after its late done
  task automatic test_timeout();
    start_test("peer reset time limit", 1'b1);
    @(negedge clk);
    cfg.restart_limit = 16'd4;
    done_blocked[2] = 1'b1;
    send_restart(50, 1, 1'b1, int'(OWN_NUMBER), 1'b0);
    wait_cycles(100);
    check("first reset timed out", seen_timeout == 1 && resets_of[50] == 1);
    check($sformatf("time-out names adapter %0d, expected 50", last_timeout_adapter), last_timeout_adapter == 50);
    check($sformatf("request held %0d cycles, limit 64", ecs_request_last), ecs_request_last == 64);
    settle(500);
    check("peer 50 answered and open", answers_out[50] == 1 && reset_vca.open[50]);

    // The late unit is left out of the next reset, which times out again
    send_restart(51, 2, 1'b1, int'(OWN_NUMBER), 1'b0);
    wait_cycles(100);
    check("second reset timed out", seen_timeout == 2 && resets_of[51] == 1);
    check($sformatf("time-out names adapter %0d, expected 51", last_timeout_adapter), last_timeout_adapter == 51);
    check("late unit not asked", ecs_request_run == 0 && ecs_request_last == 64);
    settle(500);
    check("peer 51 open", reset_vca.open[51]);

    // Its late done in the middle of the next reset counts for nothing, and the unit is then asked
    send_restart(52, 3, 1'b1, int'(OWN_NUMBER), 1'b0);
    wait_cycles(20);
    done_blocked[2] = 1'b0;
    settle(500);
    check("third reset finished without a timeout", seen_timeout == 2 && resets_of[52] == 1);
    check($sformatf("late unit asked after its late done (%0d cycles)", ecs_request_last),
          ecs_request_last >= 1 && ecs_request_last <= 10);
    check("peer 52 open", reset_vca.open[52]);

    // A done in the last cycle of the limit finishes the reset, one cycle later it is late
    @(negedge clk);
    done_delay_fixed = 62;
    send_restart(53, 4, 1'b1, int'(OWN_NUMBER), 1'b0);
    settle(500);
    check("done in the last cycle is in time", seen_timeout == 2 && reset_vca.open[53]);
    @(negedge clk);
    done_delay_fixed = 63;
    send_restart(54, 5, 1'b1, int'(OWN_NUMBER), 1'b0);
    settle(500);
    check("done one cycle after the limit is late", seen_timeout == 3 && reset_vca.open[54]);
    check($sformatf("time-out names adapter %0d, expected 54", last_timeout_adapter), last_timeout_adapter == 54);
    @(negedge clk);
    done_delay_fixed = 2;
    send_restart(55, 6, 1'b1, int'(OWN_NUMBER), 1'b0);
    settle(500);
    check("a late done that came at once leaves no unit behind", seen_timeout == 3 && reset_vca.open[55]);

    // A limit of 0 waits for ever
    @(negedge clk);
    cfg.restart_limit = 16'd0;
    done_blocked[3] = 1'b1;
    send_restart(56, 7, 1'b1, int'(OWN_NUMBER), 1'b0);
    wait_cycles(3000);
    check("no timeout with the limit off", seen_timeout == 3 && !reset_vca.open[56] && reset_ero.request);
    done_blocked[3] = 1'b0;
    settle(500);
    check("peer 56 open", reset_vca.open[56]);
    finish_test("peer reset time limit");
  endtask

  // No link reaches the peer, then links refuse for a while
  task automatic test_reach();
    start_test("reach and link ready", 1'b1);
    @(negedge clk);
    link_reach = '0;
    send_restart(40, 3, 1'b0, 0, 1'b0);
    settle(500);
    check("unreached answer dropped", answers_out[40] == 0 && seen_out == 0);
    @(negedge clk);
    link_reach[6][41] = 1'b1;
    link_reach[9][41] = 1'b1;
    link_usable[9] = 1'b0;
    link_ready_percent = 20;
    send_restart(41, 3, 1'b0, 0, 1'b0);
    settle(500);
    check("answer on the one usable reaching link", answers_out[41] == 1);
    finish_test("reach and link ready");
  endtask

  // Every refresh reaches every incomplete active peer before the next one, with links that
  // are ready only half of the time and some peers reached by one link alone
  task automatic test_refresh_every_peer();
    int periods;
    start_test("refresh every peer", 1'b1);
    @(negedge clk);
    cfg.active_adapters = '1;
    cfg.restart_refresh = 16'd600;
    link_ready_percent = 50;
    for (int peer = 0; peer < NUM_ADAPTERS; peer += 3) begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        link_reach[link][peer] = (link == peer % NUM_LINKS);
      end
    end
    periods = 0;
    while (periods < 4) begin
      @(negedge clk);
      if (model_refresh_left == 1) begin
        check($sformatf("requests due at the refresh time: %h", model_request_due & reached()),
              (model_request_due & reached()) == '0);
        periods++;
      end
    end
    check("requests left", requests_out[0] >= 3 && requests_out[NUM_ADAPTERS-1] >= 3);
    finish_test("refresh every peer");
  endtask

  // Links that take a message in one cycle of every scan round must still carry every request.
  // The period equals the number of peer groups, so a peer that is given up after one cycle
  // and looked at again one round later would meet a refusing link at every visit.
  task automatic test_refresh_periodic_ready();
    int periods;
    start_test("refresh with periodic link ready", 1'b1);
    @(negedge clk);
    cfg.active_adapters = '1;
    cfg.restart_refresh = 16'd2000;
    link_ready_period = NUM_ADAPTERS / 16;
    periods = 0;
    while (periods < 4) begin
      @(negedge clk);
      if (model_refresh_left == 1) begin
        check($sformatf("requests due at the refresh time: %h", model_request_due & reached()),
              (model_request_due & reached()) == '0);
        periods++;
      end
    end
    for (int peer = 0; peer < NUM_ADAPTERS; peer++) begin
      check($sformatf("%0d requests to peer %0d", requests_out[peer], peer), requests_out[peer] >= 3);
    end
    finish_test("refresh with periodic link ready");
  endtask

  // With the enable off nothing is taken or sent and every peer is open
  task automatic test_enable_off();
    start_test("enable off", 1'b0);
    @(negedge clk);
    cfg.active_adapters = '1;
    cfg.restart_refresh = 16'd10;
    send_restart(5, 10, 1'b0, 0, 1'b0);
    send_restart(6, 10, 1'b1, int'(OWN_NUMBER), 1'b0);
    wait_cycles(200);
    check("no message out", seen_out == 0);
    check("no peer reset", !reset_vca.request && !reset_dsp.request && !reset_ecs.request && !reset_ero.request);
    check("all open", reset_vca.open == '1 && reset_dsp.open == '1 && reset_ecs.open == '1 && reset_ero.open == '1);
    check("nothing taken", seen_in == 0);
    expect_in = 0;
    @(negedge clk);
    cfg.restart_enable = 1'b1;
    send_restart(5, 10, 1'b1, int'(OWN_NUMBER), 1'b0);
    settle(500);
    wait_cycles(300);
    check("requests start once enabled", requests_out[7] >= 1 && requests_out[127] >= 1);
    @(negedge clk);
    cfg.restart_enable = 1'b0;
    wait_cycles(5);
    check("clearing the enable opens every peer", reset_vca.open == '1 && peer_recorded == '0);
    finish_test("enable off");
  endtask

  // Random messages from a few peers with random numbers, answers and delays
  task automatic test_random(int messages);
    start_test("random", 1'b1);
    @(negedge clk);
    cfg.restart_enable = 1'b0;
    @(negedge clk);
    cfg.restart_enable = 1'b1;
    cfg.restart_refresh = 16'd150;
    cfg.active_adapters = '0;
    for (int index = 0; index < 6; index++) cfg.active_adapters[16 * index + 3] = 1'b1;
    link_ready_percent = 60;
    done_delay_max = 20;
    for (int count = 0; count < messages; count++) begin
      int peer;
      int number;
      peer = 16 * $urandom_range(5, 0) + 3;
      number = model_recorded[peer] ? int'(model_number[peer]) + $urandom_range(4, 0) - 2 : $urandom_range(255, 0);
      if ($urandom_range(9, 0) == 0) number = $urandom_range(255, 0);
      send_restart(peer, number & 255, $urandom_range(3, 0) != 0,
                   ($urandom_range(3, 0) != 0) ? int'(OWN_NUMBER) : $urandom_range(255, 0), $urandom_range(1, 0));
      wait_cycles($urandom_range(30, 0));
      if (count % 200 == 0) $display("[tb_rst] cycle %0d random: %0d messages", cycle, count);
    end
    link_ready_percent = 100;
    settle(5000);
    finish_test("random");
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    tests_passed = 0;
    tests_failed = 0;
    $display("[tb_rst] restart handshake unit test");
    test_new();
    test_stale();
    test_answer();
    test_completion();
    test_two_restarts();
    test_restart_during_reset();
    test_reach();
    test_refresh_every_peer();
    test_refresh_periodic_ready();
    test_timeout();
    test_enable_off();
    test_random(2000);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

endmodule
