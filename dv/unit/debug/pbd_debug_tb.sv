// Debug run control testbench

module pbd_debug_tb;
  import pbd_pkg::*;
  import pbd_debug_pkg::*;
  import pbd_apb_tb_pkg::*;

  localparam int GATES = 33;
  localparam int LATENCY = 5;
  localparam int EVENT_OUT_DELAY = 2;
  localparam int QUIET = 256;
  localparam longint WATCHDOG_CYCLES = 400_000;

  // Register map of the debug window: address, reset value, read mask after a write of ones
  localparam int MAP_ROWS = 33;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  string test_name;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    $display("ERROR: %s (cycle %0d)", message, cycle);
    errors++;
  endfunction

  // APB
  pbd_apb_if apb (
      .i_clk  (clk),
      .i_cycle(cycle)
  );

  logic irq;
  config_t config_out;
  status_t status_in = '0;

  // Register window between the register file and the debug unit
  logic [15:0] debug_address;
  logic [31:0] debug_write_data;
  logic [3:0] debug_strobe;
  logic debug_write;
  logic [31:0] debug_read_value;
  logic debug_read_defined;
  logic debug_stopped;
  logic debug_event_in = 1'b0;
  logic debug_event_out;

  // Gates and their streams
  logic [GATES-1:0] gate_stop;
  logic [GATES-1:0] gate_continue;
  logic [GATES-1:0] gate_step;
  granularity_e granularity[GATES];
  logic [GATES-1:0] gate_closed;
  logic [GATES-1:0] gate_held;
  logic [GATES-1:0] gate_waiting;
  logic [GATES-1:0] gate_passed;
  logic [GATES-1:0] gate_unit_passed;
  logic [GATES-1:0] gate_step_event;
  logic [GATES-1:0] gate_wait;
  logic [GATES-1:0] gate_hold;
  logic [GATES-1:0] producer_valid;
  logic [GATES-1:0] producer_ready;
  logic [15:0] producer_data[GATES];
  logic [GATES-1:0] producer_burst_last;
  logic [GATES-1:0] producer_chunk_last;
  logic [GATES-1:0] consumer_valid;
  logic [GATES-1:0] consumer_ready;
  logic [15:0] ungated = '0;
  logic [NUM_UNITS-1:0] unit_idle = '1;
  logic [7:0] unit_state[NUM_UNITS];

  // Monitored beats
  logic burst_valid = 1'b0;
  burst_t burst = '0;
  detect_t detect = '0;
  outcome_t detect_outcome = '0;
  coarse_metrics_t coarse = '0;
  esn0_metrics_t esn0 = '0;
  decode_job_t job = '0;
  engine_result_t result[NUM_ENGINES];
  logic report_data_valid = 1'b0;
  logic report_data_last = 1'b0;
  logic [AXI_DATA_W-1:0] report_data = '0;
  logic report_response_valid = 1'b0;
  logic [1:0] report_response = '0;
  logic [7:0] payload_keep = '1;
  logic [CARRIER_W-1:0] payload_carrier = '0;
  logic [PAYLOAD_TUSER_W-1:0] payload_user = '0;

  // Snooped state for the readout
  logic context_release_valid = 1'b0;
  ctx_t context_release = '0;
  time_t stream_time[NUM_CARRIERS];
  logic llr_grant_valid = 1'b0;
  llr_grant_t llr_grant = '0;
  logic llr_abort_valid = 1'b0;
  ctx_t llr_abort = '0;
  logic llr_release_valid[NUM_ENGINES];
  llrbuf_t llr_release_buffer[NUM_ENGINES];
  engine_job_t engine_job[NUM_ENGINES];
  logic paybuf_release_valid = 1'b0;
  paybuf_t paybuf_release = '0;

  // Unit state for the readout, page counts looked up by the read index
  logic [5:0] timeplan_model[NUM_CARRIERS];
  logic [5:0] timeplan_carrier;
  logic [3:0] ingest_carrier[NUM_CARRIERS];
  ctx_t read_index;
  logic [7:0] context_pages;
  logic [7:0] pages_model[NUM_CONTEXTS];
  logic [NUM_LLR_BUFFERS-1:0] queue_valid = '0;
  ctx_t queue_ctx[NUM_LLR_BUFFERS];

  always_ff @(posedge clk) context_pages <= pages_model[read_index];
  always_ff @(posedge clk) timeplan_carrier <= timeplan_model[read_index[CARRIER_W-1:0]];

  initial begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      result[engine] = '0;
      llr_release_valid[engine] = 1'b0;
      llr_release_buffer[engine] = '0;
      engine_job[engine] = '0;
    end
    for (int unit = 0; unit < NUM_UNITS; unit++) unit_state[unit] = '0;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      timeplan_model[carrier] = '0;
      ingest_carrier[carrier] = '0;
    end
    for (int context_index = 0; context_index < NUM_CONTEXTS; context_index++) begin
      pages_model[context_index] = 8'(3 * context_index + 1);
    end
    for (int slot = 0; slot < NUM_LLR_BUFFERS; slot++) queue_ctx[slot] = '0;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      stream_time[carrier] = {32'h1000_0000 * carrier, 32'h0ABC_0000 + carrier};
    end
  end

  // Unit reset through its pipeline register, as in pbd_top
  logic unit_rst_n;

  pbd_reset_pipe u_reset_pipe (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .o_rst_n(unit_rst_n)
  );

  // Hold the assertions off until the reset has reached the design
  pbd_tb_assert_hold #(.EDGES(2)) u_assert_hold (.i_clk(clk));

  pbd_csr u_csr (
      .i_clk               (clk),
      .i_rst_n             (unit_rst_n),
      .i_port_rst_n        (rst_n),
      .s_apb_psel          (apb.psel),
      .s_apb_penable       (apb.penable),
      .s_apb_pwrite        (apb.pwrite),
      .s_apb_paddr         (apb.paddr),
      .s_apb_pwdata        (apb.pwdata),
      .s_apb_pstrb         (apb.pstrb),
      .s_apb_pprot         (apb.pprot),
      .s_apb_pready        (apb.pready),
      .s_apb_prdata        (apb.prdata),
      .s_apb_pslverr       (apb.pslverr),
      .o_config            (config_out),
      .i_status            (status_in),
      .i_unit_idle         (unit_idle),
      .i_read_error        (1'b0),
      .i_write_error       (1'b0),
      .i_frame_mismatch    (1'b0),
      .i_sample_dropped    (1'b0),
      .i_report_valid      (1'b0),
      .i_report_status     (STATUS_CRC_PASS),
      .i_report_latency    ('0),
      .i_report_discarded  (1'b0),
      .o_irq               (irq),
      .o_debug_address     (debug_address),
      .o_debug_write_data  (debug_write_data),
      .o_debug_strobe      (debug_strobe),
      .o_debug_write       (debug_write),
      .i_debug_read_value  (debug_read_value),
      .i_debug_read_defined(debug_read_defined),
      .i_debug_stopped     (debug_stopped)
  );

  pbd_debug #(
      .UNGATED(16)
  ) dut (
      .i_clk                  (clk),
      .i_rst_n                (unit_rst_n),
      .i_port_rst_n           (rst_n),
      .i_address              (debug_address),
      .i_write_data           (debug_write_data),
      .i_strobe               (debug_strobe),
      .i_write                (debug_write),
      .o_read_value           (debug_read_value),
      .o_read_defined         (debug_read_defined),
      .o_stopped_event        (debug_stopped),
      .i_debug_event          (debug_event_in),
      .o_debug_event          (debug_event_out),
      .o_gate_stop            (gate_stop),
      .o_gate_continue        (gate_continue),
      .o_gate_step            (gate_step),
      .o_granularity          (granularity),
      .i_gate_closed          (gate_closed),
      .i_gate_held            (gate_held),
      .i_gate_waiting         (gate_waiting),
      .i_gate_passed          (gate_passed),
      .i_gate_unit_passed     (gate_unit_passed),
      .i_gate_step_event      (gate_step_event),
      .i_links_quiet          (2'b11),
      .i_ungated_valid        (ungated),
      .i_unit_idle            (unit_idle),
      .i_unit_state           (unit_state),
      .i_burst_valid          (burst_valid),
      .i_burst                (burst),
      .i_detect               (detect),
      .i_detect_outcome       (detect_outcome),
      .i_coarse               (coarse),
      .i_esn0                 (esn0),
      .i_job                  (job),
      .i_result               (result),
      .i_report_data_valid    (report_data_valid),
      .i_report_data_last     (report_data_last),
      .i_report_data          (report_data),
      .i_report_response_valid(report_response_valid),
      .i_report_response      (report_response),
      .i_payload_last         (producer_burst_last[GATE_PAYLOAD_OUT]),
      .i_payload_keep         (payload_keep),
      .i_payload_carrier      (payload_carrier),
      .i_payload_user         (payload_user),
      .i_context_release_valid(context_release_valid),
      .i_context_release      (context_release),
      .i_stream_time          (stream_time),
      .i_pages_in_use         (8'd77),
      .i_llr_grant_valid      (llr_grant_valid),
      .i_llr_grant            (llr_grant),
      .i_llr_abort_valid      (llr_abort_valid),
      .i_llr_abort            (llr_abort),
      .i_llr_release_valid    (llr_release_valid),
      .i_llr_release_buffer   (llr_release_buffer),
      .i_engine_job           (engine_job),
      .i_paybuf_release_valid (paybuf_release_valid),
      .i_paybuf_release       (paybuf_release),
      .i_timeplan_carrier     (timeplan_carrier),
      .i_ingest_carrier       (ingest_carrier),
      .o_read_index           (read_index),
      .i_context_pages        (context_pages),
      .i_queue_valid          (queue_valid),
      .i_queue_ctx            (queue_ctx)
  );

  for (genvar gate = 0; gate < GATES; gate++) begin : g_gate
    pbd_debug_gate #(
        .DATA_W   (16),
        .HAS_BURST(1'b1),
        .HAS_CHUNK(1'b1)
    ) u_gate (
        .i_clk        (clk),
        .i_rst_n      (unit_rst_n),
        .i_stop       (gate_stop[gate]),
        .i_continue   (gate_continue[gate]),
        .i_step       (gate_step[gate]),
        .i_granularity(granularity[gate]),
        .i_hold       (gate_hold[gate]),
        .i_valid      (producer_valid[gate]),
        .o_ready      (producer_ready[gate]),
        .i_data       (producer_data[gate]),
        .i_burst_last (producer_burst_last[gate]),
        .i_chunk_last (producer_chunk_last[gate]),
        .o_valid      (consumer_valid[gate]),
        .i_ready      (consumer_ready[gate]),
        .o_closed     (gate_closed[gate]),
        .o_held       (gate_held[gate]),
        .o_waiting    (gate_waiting[gate]),
        .o_passed     (gate_passed[gate]),
        .o_unit_passed(gate_unit_passed[gate]),
        .o_step_event (gate_step_event[gate]),
        .o_wait       (gate_wait[gate])
    );
  end

  // Optional holds as in pbd_top: the waiting symbol gate keeps every other gate open
  localparam int SYMBOL_GATE = GATE_DEMAP_LLR;
  localparam int SOURCE_GATE = GATE_POOL_SAMPLE;
  localparam int CREDIT_MAX = 2;
  bit hold_wiring = 1'b0;
  int credits = 0;

  always_comb begin
    gate_hold = '0;
    if (hold_wiring) begin
      gate_hold = {GATES{gate_wait[SYMBOL_GATE]}};
      gate_hold[SYMBOL_GATE] = 1'b0;
    end
  end

  // Producers: numbered beats in bursts of 1 to 8 beats and chunks inside them
  bit traffic_on = 1'b0;
  logic [GATES-1:0] consumer_hold = '0;
  int valid_percent = 70;
  int ready_percent = 70;
  int burst_left[GATES];
  int chunk_left[GATES];
  logic [15:0] expected_data[GATES];
  longint received[GATES];
  longint bursts_received[GATES];
  longint chunks_received[GATES];

  function automatic void next_markers(input int gate);
    if (burst_left[gate] == 0) begin
      burst_left[gate] = $urandom_range(1, 8);
      chunk_left[gate] = 0;
    end
    if (chunk_left[gate] == 0) chunk_left[gate] = $urandom_range(1, 3);
    producer_burst_last[gate] = (burst_left[gate] == 1);
    producer_chunk_last[gate] = (chunk_left[gate] == 1) || (burst_left[gate] == 1);
  endfunction

  function automatic void advance_markers(input int gate);
    burst_left[gate]--;
    chunk_left[gate] = producer_chunk_last[gate] ? 0 : chunk_left[gate] - 1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int gate = 0; gate < GATES; gate++) begin
        producer_valid[gate] <= 1'b0;
        producer_data[gate]  <= '0;
        burst_left[gate] = 0;
        chunk_left[gate] = 0;
        next_markers(gate);
        consumer_ready[gate] <= 1'b0;
      end
    end else begin
      // With the holds wired, the symbol stream starts a beat only on a beat of its source
      if (hold_wiring && consumer_valid[SOURCE_GATE] && consumer_ready[SOURCE_GATE] &&
          credits < CREDIT_MAX)
        credits++;
      for (int gate = 0; gate < GATES; gate++) begin
        bit start;
        start = traffic_on && ($urandom_range(0, 99) < valid_percent);
        if (hold_wiring && gate == SYMBOL_GATE) start = start && credits > 0;
        if (producer_valid[gate] && producer_ready[gate]) begin
          producer_data[gate] <= producer_data[gate] + 1'b1;
          advance_markers(gate);
          next_markers(gate);
          producer_valid[gate] <= start;
        end else if (!producer_valid[gate]) begin
          producer_valid[gate] <= start;
        end else begin
          start = 1'b0;
        end
        if (start && hold_wiring && gate == SYMBOL_GATE) credits--;
        consumer_ready[gate] <= !consumer_hold[gate] && ($urandom_range(0, 99) < ready_percent);
      end
    end
  end

  // Scoreboard: every beat arrives once, in order and unchanged
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int gate = 0; gate < GATES; gate++) begin
        expected_data[gate] = '0;
        received[gate] = 0;
        bursts_received[gate] = 0;
        chunks_received[gate] = 0;
      end
    end else begin
      for (int gate = 0; gate < GATES; gate++) begin
        if (consumer_valid[gate] && consumer_ready[gate]) begin
          if (consumer_valid[gate] && !producer_valid[gate]) fail("beat without producer");
          if (producer_data[gate] !== expected_data[gate]) begin
            fail($sformatf(
                 "gate %0d delivered beat %0d, expected %0d",
                 gate,
                 producer_data[gate],
                 expected_data[gate]
                 ));
          end
          expected_data[gate] = producer_data[gate] + 1'b1;
          received[gate]++;
          if (producer_burst_last[gate]) bursts_received[gate]++;
          if (producer_chunk_last[gate]) chunks_received[gate]++;
        end
      end
    end
  end

  // Model of the gates: record the cycle of each command and check every beat against it
  longint command_cycle = -1;
  bit command_stop = 1'b0;
  bit command_continue = 1'b0;
  bit command_step = 1'b0;
  longint stop_due = -1;
  longint continue_due = -1;
  bit model_stopping = 1'b0;
  bit model_closed[GATES];
  bit model_held[GATES];
  bit model_stepped[GATES];
  bit model_step_done = 1'b0;
  bit in_burst[GATES];
  bit in_chunk[GATES];
  bit was_presented[GATES];
  logic [1:0] model_granularity[GATES];
  int step_gate = 0;
  bit step_armed = 1'b0;
  longint step_units = 0;
  longint step_end_cycle = -1;
  longint stop_seen_cycle = -1;
  longint continue_seen_cycle = -1;
  longint event_out_cycle = -1;
  bit check_gates = 1'b1;

  // Catch the access cycle of every DBG_CTRL command write
  always @(posedge clk) begin
    if (rst_n && apb.psel && apb.penable && apb.pwrite && apb.pready && !apb.pslverr &&
        apb.paddr == 16'h0800 && apb.pstrb[0]) begin
      command_cycle = cycle;
      command_stop = apb.pwdata[0];
      command_step = apb.pwdata[2] && !apb.pwdata[0];
      command_continue = apb.pwdata[1] && !apb.pwdata[0] && !apb.pwdata[2];
      if (command_stop) stop_due = cycle + LATENCY;
      if (command_continue || command_step) continue_due = cycle + LATENCY;
    end
    if (rst_n && |gate_stop) stop_seen_cycle = cycle;
    if (rst_n && |gate_continue || |gate_step) continue_seen_cycle = cycle;
    if (rst_n && debug_event_out) event_out_cycle = cycle;
    if (rst_n && |gate_step_event) begin
      step_end_cycle = cycle;
      stop_due = cycle + LATENCY;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int gate = 0; gate < GATES; gate++) begin
        model_closed[gate] = 1'b0;
        model_held[gate] = 1'b0;
        model_stepped[gate] = 1'b0;
        in_burst[gate] = 1'b0;
        in_chunk[gate] = 1'b0;
        was_presented[gate] = 1'b0;
      end
      model_stopping = 1'b0;
    end else begin
      bit stop_now;
      bit resume_now;
      stop_now   = (cycle == stop_due);
      resume_now = (cycle == continue_due) && !stop_now;
      if (stop_now && !(&gate_stop)) fail("stop did not reach every gate in its cycle");
      if (resume_now && !((&(gate_continue | gate_step)) && (|gate_step) == step_armed)) begin
        fail("continue did not reach every gate in its cycle");
      end
      if (resume_now) begin
        for (int gate = 0; gate < GATES; gate++) begin
          model_closed[gate]  = 1'b0;
          model_held[gate]    = 1'b0;
          model_stepped[gate] = 1'b0;
        end
        model_stopping  = 1'b0;
        model_step_done = 1'b0;
      end
      if (stop_now) model_stopping = 1'b1;
      for (int gate = 0; gate < GATES; gate++) begin
        bit handshake;
        bit unit_end;
        bit unit_open;
        handshake = consumer_valid[gate] && consumer_ready[gate];
        case (model_granularity[gate])
          2'd1: unit_end = producer_burst_last[gate];
          2'd2: unit_end = producer_chunk_last[gate];
          default: unit_end = 1'b1;
        endcase
        case (model_granularity[gate])
          2'd1: unit_open = in_burst[gate];
          2'd2: unit_open = in_chunk[gate];
          default: unit_open = 1'b0;
        endcase
        // A held gate stays open, and so does a gate that closed itself at the end of a step
        if (stop_now) begin
          if (gate_hold[gate] && (!model_closed[gate] || model_stepped[gate])) begin
            model_held[gate]   = 1'b1;
            model_closed[gate] = 1'b0;
          end else if (!unit_open) begin
            model_closed[gate] = 1'b1;
          end
          model_stepped[gate] = 1'b0;
        end
        if (model_held[gate] && !gate_hold[gate]) begin
          model_held[gate] = 1'b0;
          if (!unit_open) model_closed[gate] = 1'b1;
        end
        if (check_gates && handshake && model_closed[gate] && !was_presented[gate]) begin
          fail($sformatf("gate %0d passed a new beat while closed", gate));
        end
        if (check_gates && stop_now && model_granularity[gate] == 2'd0 && consumer_valid[gate] &&
            !was_presented[gate] && !gate_hold[gate]) begin
          fail($sformatf("element gate %0d started a beat in the stop cycle", gate));
        end
        if (was_presented[gate] && producer_valid[gate] && !consumer_valid[gate]) begin
          fail($sformatf("gate %0d withdrew a presented beat", gate));
        end
        if (handshake) begin
          in_burst[gate] = !producer_burst_last[gate];
          in_chunk[gate] = !producer_chunk_last[gate];
          if (model_stopping && unit_end && !model_held[gate]) model_closed[gate] = 1'b1;
          if (step_armed && gate == step_gate && unit_end && !model_step_done) begin
            step_units++;
            model_closed[gate] = 1'b1;
            model_stepped[gate] = 1'b1;
            model_step_done = 1'b1;
          end
        end
        was_presented[gate] = consumer_valid[gate] && !consumer_ready[gate];
      end
    end
  end

  // Follow the granularity the bench wrote
  function automatic void set_model_granularity(input int gate, input logic [1:0] value);
    model_granularity[gate] = (value == 2'd3) ? 2'd0 : value;
  endfunction

  task automatic read_register(input logic [15:0] address, output logic [31:0] value);
    bit error;
    apb.transfer(1'b0, address, '0, 4'b0000, value, error);
    if (error) fail($sformatf("pslverr on read of %h", address));
  endtask

  // Check every transfer against the specified wait states, cycle by cycle
  int apb_errors;
  longint transfers_checked;
  longint window_transfers_checked;

  pbd_apb_checker #(
      .FIRST_IDLE_CYCLE (0),
      .CHECK_IDLE_ERROR (1'b1),
      .CHECK_DEBUG_WRITE(1'b0)
  ) u_apb_checker (
      .i_clk                     (clk),
      .i_rst_n                   (rst_n),
      .i_cycle                   (cycle),
      .i_psel                    (apb.psel),
      .i_penable                 (apb.penable),
      .i_pwrite                  (apb.pwrite),
      .i_paddr                   (apb.paddr),
      .i_pwdata                  (apb.pwdata),
      .i_pstrb                   (apb.pstrb),
      .i_pready                  (apb.pready),
      .i_pslverr                 (apb.pslverr),
      .i_debug_address           (debug_address),
      .i_debug_write_data        (debug_write_data),
      .i_debug_strobe            (debug_strobe),
      .i_debug_write             (debug_write),
      .i_transfer_defined        (1'b1),
      .o_transfer_address        (),
      .o_errors                  (apb_errors),
      .o_transfers_checked       (transfers_checked),
      .o_window_transfers_checked(window_transfers_checked),
      .o_debug_writes_seen       ()
  );

  task automatic write_register(input logic [15:0] address, input logic [31:0] value);
    logic [31:0] unused;
    bit error;
    apb.transfer(1'b1, address, value, 4'b1111, unused, error);
    if (error) fail($sformatf("pslverr on write of %h", address));
  endtask

  task automatic expect_register(input logic [15:0] address, input logic [31:0] expected,
                                 input string what);
    logic [31:0] value;
    read_register(address, value);
    if (value !== expected) begin
      fail($sformatf("%s: %h reads %h, expected %h", what, address, value, expected));
    end
  endtask

  task automatic set_granularity(input int gate, input logic [1:0] value);
    logic [31:0] word;
    read_register(16'h0830 + 16'(4 * (gate / 16)), word);
    word[2*(gate%16)+:2] = value;
    write_register(16'h0830 + 16'(4 * (gate / 16)), word);
    set_model_granularity(gate, value);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    traffic_on = 1'b0;
    stop_due = -1;
    continue_due = -1;
    step_armed = 1'b0;
    for (int gate = 0; gate < GATES; gate++) model_granularity[gate] = 2'd0;
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(2);
  endtask

  // Wait for DBG_STATUS.STOPPED, counting the cycles
  task automatic wait_stopped(input int limit, output int waited);
    logic [31:0] value;
    waited = 0;
    forever begin
      read_register(16'h0804, value);
      if (value[0]) break;
      waited += 4;
      if (waited > limit) begin
        fail($sformatf("STOPPED not reached after %0d cycles, DBG_STATUS %h", waited, value));
        break;
      end
    end
  endtask

  // Stop every gate after random traffic of both directions
  task automatic stop_under_traffic(output int waited);
    traffic_on = 1'b1;
    valid_percent = 80;
    ready_percent = 80;
    wait_cycles($urandom_range(20, 200));
    write_register(16'h0800, 32'h1);
    wait_stopped(5000, waited);
  endtask

  // Drain the streams with the gates open and check nothing was lost
  task automatic drain_and_check(input string what);
    traffic_on = 1'b0;
    wait_cycles(200);
    for (int gate = 0; gate < GATES; gate++) begin
      if (producer_valid[gate]) fail($sformatf("%s: gate %0d still holds a beat", what, gate));
      if (expected_data[gate] !== producer_data[gate]) begin
        fail($sformatf(
             "%s: gate %0d delivered %0d of %0d beats",
             what,
             gate,
             expected_data[gate],
             producer_data[gate]
             ));
      end
    end
  endtask

  // Stop, reach STOPPED, continue, at one granularity on every gate
  task automatic test_gates(input logic [1:0] value, input string what);
    int waited;
    logic [31:0] status;
    longint previous[GATES];
    for (int gate = 0; gate < GATES; gate++) set_model_granularity(gate, value);
    for (int word = 0; word < 3; word++) begin
      write_register(16'h0830 + 16'(4 * word), {16{value}});
    end
    for (int round = 0; round < 6; round++) begin
      valid_percent = $urandom_range(20, 100);
      ready_percent = $urandom_range(20, 100);
      traffic_on = 1'b1;
      wait_cycles($urandom_range(20, 300));
      write_register(16'h0800, 32'h1);
      wait_stopped(5000, waited);
      expect_register(16'h0820, 32'hFFFF_FFFF, "stopped gates 0 to 31");
      expect_register(16'h0824, 32'h1, "stopped gate 32");
      for (int gate = 0; gate < GATES; gate++) previous[gate] = received[gate];
      wait_cycles(300);
      for (int gate = 0; gate < GATES; gate++) begin
        if (received[gate] != previous[gate]) fail($sformatf("gate %0d moved while stopped", gate));
      end
      read_register(16'h0804, status);
      if (status[1:0] !== 2'b01 || !status[12]) begin
        fail($sformatf("%s: DBG_STATUS %h while stopped", what, status));
      end
      write_register(16'h0800, 32'h2);
      wait_cycles(10);
      read_register(16'h0804, status);
      if (status[1:0] !== 2'b00) fail($sformatf("%s: DBG_STATUS %h after continue", what, status));
      if (continue_seen_cycle != command_cycle + LATENCY) begin
        fail($sformatf(
             "continue reached the gates %0d cycles after the write",
             continue_seen_cycle - command_cycle
             ));
      end
    end
    drain_and_check(what);
    $display("%s: 6 stops and continues on %0d gates, %0d beats and %0d bursts through gate 16",
             what, GATES, received[16], bursts_received[16]);
  endtask

  // A second stop on a gate already closed in mid-burst keeps it closed
  task automatic test_restop();
    int waited;
    longint previous[GATES];
    for (int round = 0; round < 4; round++) begin
      for (int word = 0; word < 3; word++) write_register(16'h0830 + 16'(4 * word), 32'h0);
      for (int gate = 0; gate < GATES; gate++) set_model_granularity(gate, 2'd0);
      traffic_on = 1'b1;
      wait_cycles($urandom_range(50, 300));
      write_register(16'h0800, 32'h1);
      wait_stopped(5000, waited);
      for (int word = 0; word < 3; word++) begin
        write_register(16'h0830 + 16'(4 * word), (round % 2 == 0) ? 32'h5555_5555 : 32'hAAAA_AAAA);
      end
      for (int gate = 0; gate < GATES; gate++) begin
        set_model_granularity(gate, (round % 2 == 0) ? 2'd1 : 2'd2);
        previous[gate] = received[gate];
      end
      write_register(16'h0800, 32'h1);
      wait_cycles(300);
      for (int gate = 0; gate < GATES; gate++) begin
        if (received[gate] != previous[gate]) begin
          fail(
              $sformatf(
              "gate %0d passed %0d beats after a second stop", gate, received[gate] - previous[gate]
              ));
        end
      end
      write_register(16'h0800, 32'h2);
    end
    drain_and_check("restop");
    $display("restop: a second stop at a coarser granularity kept every closed gate closed");
  endtask

  // Event latency of every source and the event output
  task automatic test_latency();
    logic [31:0] value;
    write_register(16'h0808, 32'h7F);

    // APB stop and continue
    write_register(16'h0800, 32'h1);
    wait_cycles(8);
    if (stop_seen_cycle - command_cycle != LATENCY) begin
      fail($sformatf("stop latency %0d", stop_seen_cycle - command_cycle));
    end
    if (event_out_cycle - command_cycle != EVENT_OUT_DELAY) begin
      fail($sformatf("o_debug_event %0d cycles after the command", event_out_cycle - command_cycle
           ));
    end
    $display("latency: APB stop reached every gate %0d cycles after its write",
             stop_seen_cycle - command_cycle);
    write_register(16'h0800, 32'h2);
    wait_cycles(8);
    if (continue_seen_cycle - command_cycle != LATENCY) begin
      fail($sformatf("continue latency %0d", continue_seen_cycle - command_cycle));
    end

    // Stop and continue in one write: the stop wins
    continue_seen_cycle = -1;
    write_register(16'h0800, 32'h3);
    wait_cycles(8);
    if (continue_seen_cycle != -1) fail("continue acted beside a stop in the same write");
    write_register(16'h0800, 32'h2);
    wait_cycles(8);

    // External event, first ignored then enabled
    stop_seen_cycle = -1;
    @(negedge clk);
    debug_event_in = 1'b1;
    @(negedge clk);
    debug_event_in = 1'b0;
    wait_cycles(8);
    if (stop_seen_cycle != -1) fail("i_debug_event stopped the gates without EXT_STOP_ENABLE");
    write_register(16'h0800, 32'h100);
    begin
      longint source;
      @(negedge clk);
      debug_event_in = 1'b1;
      @(posedge clk);
      source = cycle;
      @(negedge clk);
      debug_event_in = 1'b0;
      wait_cycles(8);
      if (stop_seen_cycle - source != LATENCY) begin
        fail($sformatf("external stop latency %0d", stop_seen_cycle - source));
      end
      if (event_out_cycle - source != EVENT_OUT_DELAY) begin
        fail($sformatf("external event passed on after %0d cycles", event_out_cycle - source));
      end
      $display("latency: i_debug_event reached every gate %0d cycles after it was sampled",
               stop_seen_cycle - source);
    end
    read_register(16'h0804, value);
    if (value[14:8] !== 7'b0110000)
      fail($sformatf("CAUSE %b, expected command and external", value[14:8]));
    write_register(16'h0804, 32'h7F00);
    read_register(16'h0804, value);
    if (value[14:8] !== '0) fail("CAUSE not cleared by writing ones");
    write_register(16'h0800, 32'h2);
    wait_cycles(8);

    // Monitor hit on the first Es/N0 beat that passes its gate
    write_register(16'h0800, 32'h0);
    write_register(16'h0808, 32'h1);
    write_register(16'h0900, 32'h0000_1001 | (32'(MON_SOURCE_ESN0) << 4));
    monitor_handshake_cycle = -1;
    monitor_stop_cycle = -1;
    monitor_event_cycle = -1;
    watch_monitor = 1'b1;
    valid_percent = 50;
    ready_percent = 50;
    traffic_on = 1'b1;
    while (monitor_handshake_cycle < 0) @(posedge clk);
    wait_cycles(LATENCY + 4);
    traffic_on = 1'b0;
    watch_monitor = 1'b0;
    if (monitor_stop_cycle - monitor_handshake_cycle != LATENCY) begin
      fail($sformatf("monitor stop latency %0d", monitor_stop_cycle - monitor_handshake_cycle));
    end
    if (monitor_event_cycle - monitor_handshake_cycle != EVENT_OUT_DELAY) begin
      fail($sformatf(
           "monitor hit passed on after %0d cycles", monitor_event_cycle - monitor_handshake_cycle
           ));
    end
    $display("latency: a monitor hit reached every gate %0d cycles after its handshake",
             monitor_stop_cycle - monitor_handshake_cycle);
    write_register(16'h0900, 32'h0);
    write_register(16'h0800, 32'h2);
    drain_and_check("latency");
  endtask

  // First Es/N0 handshake, stop and event output while the latency test watches
  bit watch_monitor = 1'b0;
  longint monitor_handshake_cycle = -1;
  longint monitor_stop_cycle = -1;
  longint monitor_event_cycle = -1;

  always @(posedge clk) begin
    if (rst_n && watch_monitor) begin
      if (monitor_handshake_cycle < 0 && gate_passed[GATE_DEMAP_ESN0]) begin
        monitor_handshake_cycle = cycle;
      end
      if (monitor_stop_cycle < 0 && |gate_stop) monitor_stop_cycle = cycle;
      if (monitor_event_cycle < 0 && debug_event_out) monitor_event_cycle = cycle;
    end
  end

  // Single step of one burst on a chosen gate
  task automatic test_step();
    int waited;
    logic [31:0] value;
    for (int round = 0; round < 8; round++) begin
      longint previous;
      longint units_before;
      step_gate = $urandom_range(0, GATES - 1);
      set_granularity(step_gate, 2'($urandom_range(0, 2)));
      stop_under_traffic(waited);
      write_register(16'h0810, 32'h0);
      write_register(16'h0800, 32'(step_gate) << 16);
      previous = step_units;
      units_before = (model_granularity[step_gate] == 2'd1) ? bursts_received[step_gate] :
          (model_granularity[step_gate] == 2'd2) ? chunks_received[step_gate] :
          received[step_gate];
      step_armed = 1'b1;
      write_register(16'h0800, (32'(step_gate) << 16) | 32'h4);
      wait_cycles(LATENCY + 4);
      wait_stopped(5000, waited);
      step_armed = 1'b0;
      begin
        longint units_after;
        units_after = (model_granularity[step_gate] == 2'd1) ? bursts_received[step_gate] :
            (model_granularity[step_gate] == 2'd2) ? chunks_received[step_gate] :
            received[step_gate];
        if (units_after - units_before != 1) begin
          fail($sformatf("step on gate %0d passed %0d units", step_gate, units_after - units_before
               ));
        end
      end
      if (stop_seen_cycle - step_end_cycle != LATENCY) begin
        fail($sformatf(
             "step end reached the gates after %0d cycles", stop_seen_cycle - step_end_cycle));
      end
      expect_register(16'h0810, 32'h1, "DBG_PASS_COUNT after one step");
      read_register(16'h0804, value);
      if (!value[14]) fail("CAUSE_STEP not set after a step");
      write_register(16'h0800, 32'h2);
    end
    expect_register(16'h080C, 32'd8, "DBG_STEP_COUNT");
    write_register(16'h080C, 32'h0);
    expect_register(16'h080C, 32'd0, "DBG_STEP_COUNT after a write");
    drain_and_check("step");
    $display("step: 8 single steps, each let exactly one unit through its gate");
  endtask

  // A burst stop after a single step on the stream that the burst still needs. The limit is the
  // event latency, a few dozen cycles for the rest of a burst of at most 8 beats, the quiet
  // cycles and the polling.
  localparam int STEP_HOLD_LIMIT = QUIET + 200;

  task automatic test_step_hold();
    int waited;
    int attempts;
    int rounds;
    logic [31:0] value;
    hold_wiring = 1'b1;
    credits = 0;
    step_gate = SOURCE_GATE;
    rounds = 0;
    attempts = 0;
    while (rounds < 6) begin
      longint previous;
      longint units_before;
      longint stopped_at[GATES];
      attempts++;
      if (attempts > 200) begin
        fail("no stop found the symbol stream in mid-burst");
        break;
      end

      // Stop at element granularity
      set_granularity(SYMBOL_GATE, 2'd0);
      stop_under_traffic(waited);

      // Go on only where the symbol burst needs more source beats than one step gives
      if (!in_burst[SYMBOL_GATE] || burst_left[SYMBOL_GATE] <= credits + 2) begin
        write_register(16'h0800, 32'h2);
        continue;
      end
      rounds++;

      // Step one source beat with the symbol gate at burst granularity
      set_granularity(SYMBOL_GATE, 2'd1);
      write_register(16'h0810, 32'h0);
      write_register(16'h0800, 32'(step_gate) << 16);
      previous = step_units;
      units_before = received[step_gate];
      step_armed = 1'b1;
      write_register(16'h0800, (32'(step_gate) << 16) | 32'h4);
      wait_cycles(LATENCY + 4);
      wait_stopped(STEP_HOLD_LIMIT, waited);
      step_armed = 1'b0;
      $display("step_hold: round %0d stopped %0d cycles after the step ended, %0d source beats",
               rounds, cycle - step_end_cycle, received[step_gate] - units_before);
      if (cycle - step_end_cycle > STEP_HOLD_LIMIT) begin
        fail($sformatf("STOPPED read %0d cycles after the step ended", cycle - step_end_cycle));
        break;
      end

      // Check the step, the held source stream and the closed symbol burst
      if (step_units - previous != 1) begin
        fail($sformatf("step passed %0d units before its end", step_units - previous));
      end
      if (received[step_gate] - units_before < 2) begin
        fail($sformatf(
             "source gate passed %0d beats, the symbol burst needed more",
             received[step_gate] - units_before
             ));
      end
      if (in_burst[SYMBOL_GATE]) fail("symbol gate stopped inside a burst");
      if (stop_seen_cycle - step_end_cycle != LATENCY) begin
        fail($sformatf(
             "step end reached the gates after %0d cycles", stop_seen_cycle - step_end_cycle));
      end
      expect_register(16'h0810, 32'(received[step_gate] - units_before),
                      "DBG_PASS_COUNT after a held step");
      expect_register(16'h080C, 32'(rounds), "DBG_STEP_COUNT");
      expect_register(16'h0820, 32'hFFFF_FFFF, "stopped gates 0 to 31");
      expect_register(16'h0824, 32'h1, "stopped gate 32");
      read_register(16'h0804, value);
      if (value[1:0] !== 2'b01 || !value[14]) begin
        fail($sformatf("DBG_STATUS %h after a held step", value));
      end

      // Nothing moves once stopped
      for (int gate = 0; gate < GATES; gate++) stopped_at[gate] = received[gate];
      wait_cycles(300);
      for (int gate = 0; gate < GATES; gate++) begin
        if (received[gate] != stopped_at[gate])
          fail($sformatf("gate %0d moved while stopped", gate));
      end
      write_register(16'h0800, 32'h2);
    end
    set_granularity(SYMBOL_GATE, 2'd0);
    drain_and_check("step_hold");
    hold_wiring = 1'b0;
    $display("step_hold: %0d held steps in %0d stops, every stop reached STOPPED", rounds,
             attempts);
  endtask

  // STOPPED waits for ungated transfers and for an engine in mid-decode
  task automatic test_stopped();
    int waited;
    logic [31:0] value;
    traffic_on = 1'b1;
    wait_cycles(100);
    traffic_on = 1'b0;
    wait_cycles(200);
    unit_idle[11] = 1'b0;
    write_register(16'h0800, 32'h1);
    wait_cycles(QUIET + 100);
    read_register(16'h0804, value);
    if (value[1:0] !== 2'b10) fail($sformatf("DBG_STATUS %h with an engine busy", value));
    unit_idle[11] = 1'b1;
    for (int index = 0; index < 100; index++) begin
      @(negedge clk);
      ungated[index%16] = 1'b1;
      @(negedge clk);
      ungated = '0;
    end
    read_register(16'h0804, value);
    if (value[0]) fail("STOPPED while ungated transfers drain");
    for (int index = 0; index < 100; index++) begin
      @(negedge clk);
      unit_state[5] = 8'(index % 3);
      wait_cycles(3);
    end
    read_register(16'h0804, value);
    if (value[0]) fail("STOPPED while a unit state moves");
    wait_stopped(QUIET + 100, waited);

    // Move the ingest's time base bits, which keep running during a stop
    for (int index = 1; index < 16; index++) begin
      @(negedge clk);
      unit_state[0] = 8'(index % 8);
      wait_cycles(3);
    end
    read_register(16'h0804, value);
    if (!value[0]) fail("STOPPED lost when the ingest's time base bits move");
    unit_state[0] = 8'h10;
    wait_cycles(3);
    read_register(16'h0804, value);
    if (value[0]) fail("STOPPED kept when the ingest's output bit moves");
    unit_state[0] = '0;
    wait_stopped(QUIET + 100, waited);

    // A beat offered to a consumer that never takes it does not hold STOPPED off
    write_register(16'h0800, 32'h2);
    consumer_hold[7] = 1'b1;
    traffic_on = 1'b1;
    wait_cycles(100);
    traffic_on = 1'b0;
    if (!consumer_valid[7]) fail("gate 7 offers no beat to its stuck consumer");
    write_register(16'h0800, 32'h1);
    wait_stopped(QUIET + 400, waited);
    read_register(16'h0820, value);
    if (value !== 32'hFFFF_FF7F)
      fail($sformatf("DBG_GATE_STOPPED %h with gate 7 offering a beat", value));
    consumer_hold[7] = 1'b0;
    wait_cycles(10);
    read_register(16'h0804, value);
    if (value[0]) fail("STOPPED still set after the offered beat was taken");
    read_register(16'h0010, value);
    if (!value[4]) fail("IRQ_STATUS.DEBUG_STOPPED not set");
    write_register(16'h0014, 32'h10);
    wait_cycles(3);
    if (!irq) fail("irq low with DEBUG_STOPPED enabled");
    write_register(16'h0010, 32'h10);
    wait_cycles(3);
    if (irq) fail("irq high after clearing DEBUG_STOPPED");
    write_register(16'h0800, 32'h2);
    drain_and_check("stopped");
    $display("stopped: STOPPED waited for the engine and %0d quiet cycles", QUIET);
  endtask

  // Monitors: random settings and beats against a model of the matching rule
  carrier_t context_carrier[NUM_CONTEXTS];
  logic [15:0] context_tag[NUM_CONTEXTS];
  longint model_hits[4];
  bit monitor_stop_seen;
  logic [31:0] mon_ctrl[4];
  logic [31:0] mon_match[4];
  logic [31:0] mon_tag[4];
  logic [31:0] mon_threshold[4];
  longint payload_bytes = 0;

  typedef struct {
    int source;
    bit valid;
    carrier_t carrier;
    logic [15:0] tag;
    logic [3:0] status;
    logic signed [31:0] metric;
  } model_beat_t;

  function automatic bit model_match(input int monitor, input model_beat_t beat);
    logic signed [31:0] threshold;
    threshold = mon_threshold[monitor];
    if (!mon_ctrl[monitor][0] || !beat.valid || beat.source != int'(mon_ctrl[monitor][6:4]))
      return 0;
    if (((beat.carrier ^ mon_match[monitor][2:0]) & mon_match[monitor][6:4]) != 0) return 0;
    if (((beat.status ^ mon_match[monitor][11:8]) & mon_match[monitor][15:12]) != 0) return 0;
    if (((beat.tag ^ mon_tag[monitor][15:0]) & mon_tag[monitor][31:16]) != 0) return 0;
    if (mon_ctrl[monitor][9:8] == 2'd1 && !(beat.metric >= threshold)) return 0;
    if (mon_ctrl[monitor][9:8] == 2'd2 && !(beat.metric < threshold)) return 0;
    return 1;
  endfunction

  // Randomize the beat fields every cycle
  bit monitors_on = 1'b0;
  logic [15:0] report_tag_pending[$];
  logic [3:0] report_status_pending[$];
  carrier_t report_carrier_pending[$];
  logic [31:0] report_latency_pending[$];
  int report_phase = 0;

  always @(negedge clk) begin
    if (monitors_on) begin
      burst_valid = ($urandom_range(0, 9) == 0);
      burst.ctx = ctx_t'($urandom);
      burst.carrier = carrier_t'($urandom);
      burst.tag = 16'($urandom_range(0, 3));
      detect.ctx = ctx_t'($urandom);
      detect.metric = 16'($urandom);
      detect_outcome.carrier = carrier_t'($urandom);
      detect_outcome.tag = 16'($urandom_range(0, 3));
      detect_outcome.status = ($urandom_range(0, 1) == 0) ? STATUS_NO_DETECT : STATUS_OVERRUN;
      coarse.ctx = ctx_t'($urandom);
      coarse.frequency_offset = 32'($signed(16'($urandom)));
      esn0.ctx = ctx_t'($urandom);
      esn0.esn0_db = 16'($urandom);
      job.ctx = ctx_t'($urandom);
      job.carrier = carrier_t'($urandom);
      job.code.e_bits = 16'($urandom);
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        result[engine].ctx = ctx_t'($urandom);
        result[engine].iterations = 4'($urandom_range(1, 10));
        result[engine].converged = 1'($urandom);
      end
      payload_keep = producer_burst_last[GATE_PAYLOAD_OUT] ? 8'($urandom_range(1, 255)) : 8'hFF;
      payload_carrier = carrier_t'($urandom);
      payload_user = 32'($urandom_range(0, 3));

      // One report in three phases: two data beats, then the response
      report_data_valid = 1'b0;
      report_data_last = 1'b0;
      report_response_valid = 1'b0;
      if ($urandom_range(0, 3) == 0) begin
        case (report_phase)
          0: begin
            report_data = {$urandom, $urandom, $urandom, $urandom};
            report_data[47:32] = 16'($urandom_range(0, 3));
            report_data_valid = 1'b1;
            report_phase = 1;
          end
          1: begin
            report_data = {$urandom, $urandom, $urandom, $urandom};
            report_data_valid = 1'b1;
            report_data_last = 1'b1;
            report_phase = 2;
          end
          default: begin
            report_response_valid = 1'b1;
            report_response = 2'b00;
            report_phase = 0;
          end
        endcase
      end
    end else begin
      // Drop the report handshakes between rounds, so that no beat or response repeats
      report_data_valid = 1'b0;
      report_data_last = 1'b0;
      report_response_valid = 1'b0;
    end
  end

  // Count the model's hits from the beats that pass
  always @(posedge clk) begin
    if (rst_n) begin
      model_beat_t beats[9];
      for (int index = 0; index < 9; index++) beats[index].valid = 0;
      beats[0] = '{
          0,
          gate_passed[GATE_DETECT_RESULT],
          context_carrier[detect.ctx],
          context_tag[detect.ctx],
          4'd0,
          32'(detect.metric)
      };
      beats[1] = '{
          0,
          gate_passed[GATE_OUTCOME+2] && detect_outcome.status == STATUS_NO_DETECT,
          detect_outcome.carrier,
          detect_outcome.tag,
          4'd2,
          32'd0
      };
      beats[2] = '{
          1,
          gate_passed[GATE_COARSE_METRICS],
          context_carrier[coarse.ctx],
          context_tag[coarse.ctx],
          4'd0,
          coarse.frequency_offset
      };
      beats[3] = '{
          2,
          gate_passed[GATE_DEMAP_ESN0],
          context_carrier[esn0.ctx],
          context_tag[esn0.ctx],
          4'd0,
          32'(esn0.esn0_db)
      };
      beats[4] = '{
          3,
          gate_passed[GATE_DECODE_JOB],
          job.carrier,
          context_tag[job.ctx],
          4'd0,
          32'(job.code.e_bits)
      };
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        beats[5+engine] = '{
            4,
            gate_passed[GATE_RESULT+engine],
            context_carrier[result[engine].ctx],
            context_tag[result[engine].ctx],
            {3'd0, !result[engine].converged},
            32'(result[engine].iterations)
        };
      end
      if (report_response_valid) begin
        beats[7] = '{
            5,
            1,
            report_carrier_pending[0],
            report_tag_pending[0],
            report_status_pending[0],
            report_latency_pending[0]
        };
        void'(report_carrier_pending.pop_front());
        void'(report_tag_pending.pop_front());
        void'(report_status_pending.pop_front());
        void'(report_latency_pending.pop_front());
      end
      if (report_data_valid && !report_data_last) begin
        report_carrier_pending.push_back(report_data[18:16]);
        report_tag_pending.push_back(report_data[47:32]);
        report_status_pending.push_back(report_data[11:8]);
      end
      if (report_data_valid && report_data_last)
        report_latency_pending.push_back(report_data[95:64]);
      if (gate_passed[GATE_PAYLOAD_OUT]) begin
        int count;
        count = $countones(payload_keep);
        if (producer_burst_last[GATE_PAYLOAD_OUT]) begin
          beats[8] = '{6, 1, payload_carrier, payload_user[15:0], 4'd0, 32'(payload_bytes + count)};
          payload_bytes = 0;
        end else begin
          payload_bytes += count;
        end
      end
      for (int monitor = 0; monitor < 4; monitor++) begin
        for (int index = 0; index < 9; index++) begin
          if (model_match(monitor, beats[index])) begin
            model_hits[monitor]++;
            if (mon_ctrl[monitor][12]) monitor_stop_seen = 1'b1;
          end
        end
      end
      if (burst_valid) begin
        context_carrier[burst.ctx] = burst.carrier;
        context_tag[burst.ctx] = burst.tag;
      end
    end
  end

  // Hold the side signals of the monitors low after a round
  task automatic quiet_beats();
    @(negedge clk);
    burst_valid = 1'b0;
    report_data_valid = 1'b0;
    report_response_valid = 1'b0;
  endtask

  task automatic test_monitors();
    logic [31:0] value;
    for (int context_index = 0; context_index < NUM_CONTEXTS; context_index++) begin
      context_carrier[context_index] = '0;
      context_tag[context_index] = '0;
    end
    for (int round = 0; round < 12; round++) begin
      for (int monitor = 0; monitor < 4; monitor++) begin
        mon_ctrl[monitor] = {
          19'd0,
          1'b0,
          2'd0,
          2'($urandom_range(0, 2)),
          1'b0,
          3'($urandom_range(0, 6)),
          3'd0,
          1'($urandom_range(0, 7) != 0)
        };
        mon_match[monitor] = {
          16'd0, 4'($urandom), 4'($urandom), 1'b0, 3'($urandom), 1'b0, 3'($urandom)
        };
        mon_tag[monitor] = {16'($urandom_range(0, 1) ? 16'h0003 : 16'h0000), 16'($urandom)};
        mon_threshold[monitor] = ($urandom_range(0, 1) == 0) ? 32'($signed(16'($urandom))) :
            32'($urandom_range(0, 10));
        write_register(16'h0900 + 16'(32 * monitor), mon_ctrl[monitor]);
        write_register(16'h0904 + 16'(32 * monitor), mon_match[monitor]);
        write_register(16'h0908 + 16'(32 * monitor), mon_tag[monitor]);
        write_register(16'h090C + 16'(32 * monitor), mon_threshold[monitor]);
        write_register(16'h0910 + 16'(32 * monitor), 32'h0);
        model_hits[monitor] = 0;
      end
      valid_percent = 60;
      ready_percent = 60;
      traffic_on = 1'b1;
      monitors_on = 1'b1;
      wait_cycles(2000);
      monitors_on = 1'b0;
      traffic_on  = 1'b0;
      wait_cycles(20);
      for (int monitor = 0; monitor < 4; monitor++) begin
        read_register(16'h0910 + 16'(32 * monitor), value);
        if (value !== 32'(model_hits[monitor])) begin
          fail($sformatf(
               "round %0d: MON_HITS[%0d] %0d, model %0d (MON_CTRL %h)",
               round,
               monitor,
               value,
               model_hits[monitor],
               mon_ctrl[monitor]
               ));
        end
      end
      if (round == 0) begin
        $display("monitors: hits of round 0: %0d %0d %0d %0d", model_hits[0], model_hits[1],
                 model_hits[2], model_hits[3]);
      end
    end

    // A monitor with STOP set stops the instance and names itself as the cause
    monitor_stop_seen = 1'b0;
    mon_ctrl[2] = 32'h0000_1001 | (32'(MON_SOURCE_ESN0) << 4);
    mon_match[2] = '0;
    mon_tag[2] = '0;
    write_register(16'h0940, mon_ctrl[2]);
    write_register(16'h0944, 32'h0);
    write_register(16'h0948, 32'h0);
    write_register(16'h0804, 32'h7F00);
    traffic_on  = 1'b1;
    monitors_on = 1'b1;
    wait_cycles(500);
    monitors_on = 1'b0;
    traffic_on  = 1'b0;
    read_register(16'h0804, value);
    if (!value[10]) fail($sformatf("CAUSE_MONITOR bit 2 not set, DBG_STATUS %h", value));
    write_register(16'h0940, 32'h0);
    write_register(16'h0800, 32'h2);
    drain_and_check("monitors");
    $display("monitors: 12 rounds of random settings matched the model, a STOP hit stopped");
  endtask

  // Register map of the debug window from the specification
  task automatic test_register_map();
    logic [15:0] address[$];
    logic [31:0] reset_value[$];
    logic [31:0] value;
    bit error;
    debug_registers(address);

    // Reset values are zero
    foreach (address[index]) begin
      read_register(address[index], value);
      if (value !== 32'h0) fail($sformatf("reset value of %h is %h", address[index], value));
    end

    // Plain read-write fields keep what the write mask allows
    write_register(16'h0808, 32'hFFFF_FFFF);
    expect_register(16'h0808, 32'h7F, "DBG_EVENT_OUT mask");
    write_register(16'h0808, 32'h0);
    write_register(16'h0800, 32'hFFFF_FEF8);
    expect_register(16'h0800, 32'h0020_0000, "DBG_CTRL STEP_GATE clamp");
    write_register(16'h0800, 32'h0015_0100);
    expect_register(16'h0800, 32'h0015_0100, "DBG_CTRL fields");
    write_register(16'h0800, 32'h0);
    write_register(16'h0830, 32'hE4E4_E4E4);
    expect_register(16'h0830, 32'h2424_2424, "DBG_GRANULARITY with a value of 3");
    write_register(16'h0838, 32'hFFFF_FFFE);
    expect_register(16'h0838, 32'h0000_0002, "DBG_GRANULARITY of gate 32");
    for (int word = 0; word < 3; word++) write_register(16'h0830 + 16'(4 * word), 32'h0);
    write_register(16'h0900, 32'hFFFF_FFFF);
    expect_register(16'h0900, 32'h0000_1071, "MON_CTRL with METRIC_MODE 3");
    write_register(16'h0900, 32'h0000_1271);
    expect_register(16'h0900, 32'h0000_1271, "MON_CTRL");
    write_register(16'h0900, 32'h0);
    write_register(16'h0924, 32'hFFFF_FFFF);
    expect_register(16'h0924, 32'h0000_FF77, "MON_MATCH mask");
    write_register(16'h0948, 32'hA5A5_5A5A);
    expect_register(16'h0948, 32'hA5A5_5A5A, "MON_TAG");
    write_register(16'h096C, 32'h8000_0001);
    expect_register(16'h096C, 32'h8000_0001, "MON_THRESHOLD");
    write_register(16'h0A00, 32'hFFFF_FFFF);
    expect_register(16'h0A00, 32'h0000_1F07, "DBG_READ_SELECT mask");
    write_register(16'h0A00, 32'h0);

    // Read-only registers ignore writes, DBG_STATUS clears only CAUSE
    write_register(16'h0820, 32'hFFFF_FFFF);
    expect_register(16'h0820, 32'h0, "DBG_GATE_STOPPED after a write");
    write_register(16'h0804, 32'hFFFF_FFFF);
    expect_register(16'h0804, 32'h0, "DBG_STATUS after a write");

    // Undefined and unaligned addresses in the window
    for (int probe = 0; probe < 200; probe++) begin
      logic [15:0] target;
      bit defined;
      target  = 16'h0800 + 16'($urandom_range(0, 16'h07FF));
      defined = 1'b0;
      foreach (address[index]) if (address[index] == target) defined = 1'b1;
      if (defined) continue;
      apb.transfer($urandom_range(0, 1), target, $urandom, 4'b1111, value, error);
      if (!error) fail($sformatf("no pslverr at undefined debug address %h", target));
      if (value !== '0) fail($sformatf("undefined debug address %h read %h", target, value));
    end
    $display("register_map: %0d debug registers, masks, clamps and pslverr checked",
             address.size());
  endtask

  // Readout of a burst context, the buffers and the unit flags
  task automatic test_readout();
    logic [255:0] expected;
    logic [31:0] value;
    burst_t sample;
    sample = '0;
    sample.ctx = 5'd9;
    sample.carrier = 3'd5;
    sample.seq_number = 16'h1234;
    sample.tag = 16'hBEEF;
    sample.desc_index = 32'hCAFE_0042;
    sample.rate_k = 3'd6;
    sample.modulation = MOD_16APSK;
    sample.rate_index = 4'd11;
    sample.start_time = 32'h0102_0304;
    sample.end_time = 32'h0506_0708;
    sample.code.zc = 8'd192;
    sample.code.kprime = 11'd1920;
    sample.code.e_bits = 16'hABCD;
    @(negedge clk);
    burst = sample;
    burst_valid = 1'b1;
    @(negedge clk);
    burst_valid = 1'b0;
    expected = '0;
    expected[0] = 1'b1;
    expected[3:1] = 3'd5;
    expected[19:4] = 16'h1234;
    expected[35:20] = 16'hBEEF;
    expected[67:36] = 32'hCAFE_0042;
    expected[70:68] = 3'd6;
    expected[72:71] = 2'd2;
    expected[76:73] = 4'd11;
    expected[108:77] = 32'h0102_0304;
    expected[140:109] = 32'h0506_0708;
    expected[148:141] = 8'd192;
    expected[162:149] = 14'd1920;
    expected[178:163] = 16'hABCD;
    write_register(16'h0A00, 32'h0000_0900);
    wait_cycles(8);
    for (int word = 0; word < 8; word++) begin
      read_register(16'h0A20 + 16'(4 * word), value);
      if (value !== expected[32*word+:32]) begin
        fail($sformatf("CONTEXT word %0d reads %h, expected %h", word, value, expected[32*word+:32]
             ));
      end
    end

    // A released context reads as zero
    @(negedge clk);
    context_release = 5'd9;
    context_release_valid = 1'b1;
    @(negedge clk);
    context_release_valid = 1'b0;
    wait_cycles(8);
    for (int word = 0; word < 8; word++) begin
      expect_register(16'h0A20 + 16'(4 * word), 32'h0, "CONTEXT after release");
    end

    // Buffer owners from grants and releases
    @(negedge clk);
    llr_grant = '{ctx: 5'd17, buffer: 4'd3};
    llr_grant_valid = 1'b1;
    @(negedge clk);
    llr_grant_valid = 1'b0;
    write_register(16'h0A00, 32'h3);
    wait_cycles(8);
    expect_register(16'h0A20, 32'h23 << 24, "BUFFERS word 0 after a grant");
    @(negedge clk);
    llr_release_buffer[1] = 4'd3;
    llr_release_valid[1]  = 1'b1;
    @(negedge clk);
    llr_release_valid[1] = 1'b0;
    wait_cycles(8);
    expect_register(16'h0A20, 32'h22 << 24, "BUFFERS word 0 after the release");

    // Stream time of a carrier and the idle flags
    write_register(16'h0A00, 32'h0000_0301);
    wait_cycles(8);
    expect_register(16'h0A28, stream_time[3][31:0], "CARRIER stream time low");
    expect_register(16'h0A2C, stream_time[3][63:32], "CARRIER stream time high");

    // Rate state of both units in CARRIER bits 9:0
    timeplan_model[3] = {2'd2, 3'd5, 1'b1};
    ingest_carrier[3] = {3'd4, 1'b1};
    expected = '0;
    expected[0] = 1'b1;
    expected[3:1] = 3'd5;
    expected[5:4] = 2'd2;
    expected[6] = 1'b1;
    expected[9:7] = 3'd4;
    wait_cycles(8);
    expect_register(16'h0A20, expected[31:0], "CARRIER rate state");
    timeplan_model[3] = '0;
    ingest_carrier[3] = '0;

    // Pages of the indexed context in POOL bits 23:16
    write_register(16'h0A00, 32'h0000_1402);
    wait_cycles(8);
    expected = '0;
    expected[7:0] = 8'd77;
    expected[15:8] = 8'(NUM_PAGES - 77);
    expected[23:16] = pages_model[20];
    expect_register(16'h0A20, expected[31:0], "POOL pages of context 20");

    // Waiting jobs in QUEUE slot order
    queue_valid   = 16'h8005;
    queue_ctx[0]  = 5'd7;
    queue_ctx[1]  = 5'd30;
    queue_ctx[2]  = 5'd19;
    queue_ctx[15] = 5'd31;
    write_register(16'h0A00, 32'h4);
    wait_cycles(8);
    expected = '0;
    expected[8+:8] = {3'b100, 5'd7};
    expected[24+:8] = {3'b100, 5'd19};
    expected[128+:8] = {3'b100, 5'd31};
    for (int word = 0; word < 8; word++) begin
      expect_register(16'h0A20 + 16'(4 * word), expected[32*word+:32], "QUEUE waiting jobs");
    end
    queue_valid = '0;

    unit_idle = 13'h0ABC;
    unit_state[0] = 8'h5A;
    unit_state[12] = 8'h03;
    write_register(16'h0A00, 32'h5);
    wait_cycles(8);
    expect_register(16'h0A20, 32'h000B_4ABC, "UNITS idle flags and unit 0 state");
    expect_register(16'h0A2C, 32'h0000_6000, "UNITS state of unit 12");
    write_register(16'h0A00, 32'h0000_0106);
    wait_cycles(8);
    expect_register(16'h0A20, 32'h0000_6001, "ENGINE 1 busy flag and state");
    unit_idle = '1;
    unit_state[0] = '0;
    unit_state[12] = '0;
    $display("readout: context, buffer owners, rate state, pages, queue and idle flags read back");
  endtask


  // Debug registers and the value each reads after a write, from the register map
  function automatic void debug_registers(ref logic [15:0] address[$]);
    address = {
      16'h0800,
      16'h0804,
      16'h0808,
      16'h080C,
      16'h0810,
      16'h0820,
      16'h0824,
      16'h0830,
      16'h0834,
      16'h0838,
      16'h0A00
    };
    for (int monitor = 0; monitor < 4; monitor++) begin
      for (int offset = 0; offset < 20; offset += 4) begin
        address.push_back(16'h0900 + 16'(32 * monitor + offset));
      end
    end
    for (int word = 0; word < 8; word++) address.push_back(16'h0A20 + 16'(4 * word));
  endfunction

  function automatic logic [31:0] granularity_read(input logic [31:0] data, input int word);
    logic [31:0] value;
    value = '0;
    for (int field = 0; field < 16; field++) begin
      if (16 * word + field < GATES) begin
        value[2*field+:2] = (data[2*field+:2] == 2'd3) ? 2'd0 : data[2*field+:2];
      end
    end
    return value;
  endfunction

  function automatic logic [31:0] value_after_write(input logic [15:0] address,
                                                    input logic [31:0] data);
    logic [31:0] value;
    if (address == 16'h0800) begin
      value = data & 32'h003F_0100;
      if (data[21:16] > 6'd32) value[21:16] = 6'd32;
      return value;
    end
    if (address == 16'h0808) return data & 32'h7F;
    if (address >= 16'h0830 && address <= 16'h0838) begin
      return granularity_read(data, int'(address - 16'h0830) / 4);
    end
    if (address == 16'h0A00) return data & 32'h1F07;
    if (address >= 16'h0900 && address < 16'h0980) begin
      case (address[4:0])
        5'h00: begin
          value = data & 32'h1371;
          if (value[9:8] == 2'd3) value[9:8] = 2'd0;
          return value;
        end
        5'h04: return data & 32'hFF77;
        5'h08, 5'h0C: return data;
        default: return 32'h0;
      endcase
    end
    return 32'h0;
  endfunction

  // Write and read back every debug register in back-to-back transfers
  task automatic test_back_to_back();
    logic [15:0] address[$];
    transfer_t transfers[$];
    logic [31:0] expected[$];
    int checked;
    debug_registers(address);
    checked = 0;
    for (int round = 0; round < 6; round++) begin
      logic [4:0] index;
      transfers.delete();
      expected.delete();
      foreach (address[position]) begin
        logic [31:0] data;
        data = $urandom;

        // Keep the command bits clear, a stop would hold the gates
        if (address[position] == 16'h0800) data[2:0] = 3'b000;

        // Select a context that was never accepted, so that DBG_READ_DATA reads zero
        if (address[position] == 16'h0A00) data[2:0] = 3'(OBJECT_CONTEXT);
        transfers.push_back('{1'b1, address[position], data, 4'b1111, '0, 1'b0, 0});
        expected.push_back('0);
        transfers.push_back('{1'b0, address[position], '0, '0, '0, 1'b0, 0});
        expected.push_back(value_after_write(address[position], data));
      end

      // Select the pool object and read its first word at once, then an ordinary register
      index = 5'($urandom);
      transfers.push_back('{1'b1, 16'h0A00, {19'd0, index, 8'd2}, 4'b1111, '0, 1'b0, 0});
      expected.push_back('0);
      transfers.push_back('{1'b0, 16'h0A20, '0, '0, '0, 1'b0, 0});
      expected.push_back({8'd0, pages_model[index], 8'(NUM_PAGES - 77), 8'd77});
      transfers.push_back('{1'b1, 16'h0014, 32'h10, 4'b1111, '0, 1'b0, 0});
      expected.push_back('0);
      transfers.push_back('{1'b0, 16'h0014, '0, '0, '0, 1'b0, 0});
      expected.push_back(32'h10);
      transfers.push_back('{1'b1, 16'h0014, 32'h0, 4'b1111, '0, 1'b0, 0});
      expected.push_back('0);
      apb.back_to_back(transfers);
      foreach (transfers[position]) begin
        if (transfers[position].error) begin
          fail($sformatf(
               "pslverr on %s of %h",
               transfers[position].write ? "write" : "read",
               transfers[position].address
               ));
        end
        if (transfers[position].read_data !== expected[position]) begin
          fail($sformatf(
               "%s of %h gave %h, expected %h",
               transfers[position].write ? "write" : "read",
               transfers[position].address,
               transfers[position].read_data,
               expected[position]
               ));
        end
        if (position > 0 && transfers[position].setup != transfers[position-1].setup + (in_window(
                transfers[position-1].address
            ) ? WINDOW_WAIT_STATES + 2 : 2)) begin
          fail($sformatf("transfer %0d did not follow the previous one directly", position));
        end
        checked++;
      end
    end
    $display("back_to_back: %0d back-to-back transfers, %0d checked cycle by cycle, %0d in the %s",
             checked, transfers_checked, window_transfers_checked, "window");
  endtask

  // Pass count read while beats pass, against the count in the third access cycle. A unit is
  // counted at the end of the cycle after it passes, and a clearing write in that cycle wins.
  longint pass_model = 0;
  longint pass_at[longint];
  int pass_gate = 0;
  bit record_passes = 1'b0;
  bit passed_before = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_model = 0;
      passed_before = 1'b0;
    end else begin
      if (record_passes) begin
        if (debug_write && debug_address == 16'h0810) pass_model = 0;
        else if (passed_before) pass_model++;
        pass_at[cycle+1] = pass_model;
      end
      passed_before = gate_unit_passed[pass_gate];
    end
  end

  task automatic test_read_running();
    transfer_t transfers[$];
    int changed;
    logic [31:0] previous;
    pass_gate = $urandom_range(0, GATES - 1);
    record_passes = 1'b1;
    write_register(16'h0800, 32'(pass_gate) << 16);
    write_register(16'h0810, 32'h0);
    valid_percent = 90;
    ready_percent = 90;
    traffic_on = 1'b1;
    wait_cycles(50);
    for (int index = 0; index < 200; index++) begin
      transfers.push_back('{1'b0, 16'h0810, '0, '0, '0, 1'b0, 0});
    end
    apb.back_to_back(transfers);
    changed  = 0;
    previous = '0;
    foreach (transfers[position]) begin
      longint sampled;
      sampled = transfers[position].setup + 3;
      if (!pass_at.exists(sampled)) begin
        fail($sformatf("no pass count recorded for cycle %0d", sampled));
      end else if (transfers[position].read_data !== 32'(pass_at[sampled])) begin
        fail($sformatf(
             "DBG_PASS_COUNT read %0d, the count in the third access cycle is %0d",
             transfers[position].read_data,
             pass_at[sampled]
             ));
      end
      if (transfers[position].read_data != previous) changed++;
      previous = transfers[position].read_data;
    end
    if (changed < 20) begin
      fail($sformatf("the pass count changed only %0d times in 200 reads", changed));
    end
    traffic_on = 1'b0;
    drain_and_check("read_running");
    $display("read_running: 200 reads of DBG_PASS_COUNT on gate %0d matched cycle T+3, %0d changes",
             pass_gate, changed);
  endtask

  // Reset in the first cycle after a transfer, then an access in the first cycle after reset
  task automatic reset_after(input bit write, input logic [15:0] address, input logic [31:0] data,
                             input logic [15:0] first_address, input logic [31:0] first_value);
    logic [31:0] value;
    bit error;
    apb.transfer(write, address, data, 4'b1111, value, error);
    rst_n = 1'b0;
    traffic_on = 1'b0;
    stop_due = -1;
    continue_due = -1;
    for (int gate = 0; gate < GATES; gate++) model_granularity[gate] = 2'd0;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    apb.transfer(1'b0, first_address, '0, 4'b0000, value, error, 1'b1);
    if (error || value !== first_value) begin
      fail($sformatf("read of %h in the first cycle after reset gave %h", first_address, value));
    end
  endtask

  task automatic test_reset_after_transfer();
    logic [15:0] address[$];
    logic [31:0] value;
    longint write_started;
    debug_registers(address);
    write_register(16'h0808, 32'h7F);
    write_register(16'h0900, 32'h0000_1001);
    write_register(16'h0830, 32'h5555_5555);

    // A stop command whose completing cycle is the last before reset
    write_started = cycle;
    reset_after(1'b1, 16'h0800, 32'h0015_0101, 16'h0800, 32'h0);
    wait_cycles(LATENCY + 4);
    if (stop_seen_cycle >= write_started) begin
      fail("a stop written just before reset reached the gates");
    end
    if (|gate_closed) fail($sformatf("gates %h closed after reset", gate_closed));
    foreach (address[index]) expect_register(address[index], 32'h0, "after reset");

    // An ordinary register, then a read of the window
    write_register(16'h0808, 32'h7F);
    reset_after(1'b1, 16'h0014, 32'h1F, 16'h0014, 32'h0);
    write_register(16'h0808, 32'h7F);
    reset_after(1'b0, 16'h0A24, '0, 16'h0808, 32'h0);

    // Traffic passes every gate after reset
    traffic_on = 1'b1;
    wait_cycles(200);
    drain_and_check("reset_after_transfer");
    $display("reset_after_transfer: three resets after a transfer, %0d registers at reset",
             address.size());
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR: watchdog expired after %0d cycles", cycle);
      $fatal(1);
    end
  end

  initial begin
    for (int monitor = 0; monitor < 4; monitor++) begin
      mon_ctrl[monitor] = '0;
      mon_match[monitor] = '0;
      mon_tag[monitor] = '0;
      mon_threshold[monitor] = '0;
      model_hits[monitor] = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "gate_element";
    $display("debug test %s", test_name);
    reset_dut();
    case (test_name)
      "gate_element": test_gates(2'd0, "gate_element");
      "gate_burst": test_gates(2'd1, "gate_burst");
      "gate_transaction": test_gates(2'd2, "gate_transaction");
      "latency": test_latency();
      "restop": test_restop();
      "step": test_step();
      "step_hold": test_step_hold();
      "stopped": test_stopped();
      "monitors": test_monitors();
      "register_map": test_register_map();
      "readout": test_readout();
      "back_to_back": test_back_to_back();
      "read_running": test_read_running();
      "reset_after_transfer": test_reset_after_transfer();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_cycles(10);
    $display("%0d transfers checked cycle by cycle, %0d of them in the debug window",
             transfers_checked, window_transfers_checked);
    if (transfers_checked == 0) fail("no transfer was checked");
    errors += apb_errors;
    if (errors == 0) $display("TEST PASSED");
    else $display("ERROR: %0d errors", errors);
    $finish;
  end

endmodule
