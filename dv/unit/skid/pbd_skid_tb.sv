// Register slice testbench

module pbd_skid_tb;

  localparam int DATA_W = 32;
  localparam int BEATS = 20000;
  localparam longint WATCHDOG_CYCLES = 400_000;

  // Clock and reset
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Reset as sampled at the previous edge
  logic rst_n_d = 1'b0;

  always @(posedge clk) rst_n_d <= rst_n;

  // Slice ports
  logic in_valid = 1'b0;
  logic in_ready;
  logic [DATA_W-1:0] in_data = '0;
  logic out_valid;
  logic out_ready = 1'b0;
  logic [DATA_W-1:0] out_data;

  pbd_skid #(
      .DATA_W(DATA_W)
  ) u_skid (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data)
  );

  // Stimulus settings of the running test
  int valid_percent = 100;
  int ready_percent = 100;
  bit check_latency = 1'b0;

  // Scoreboard
  logic [DATA_W-1:0] sent[$];
  longint sent_cycle[$];
  int accepted = 0;
  int delivered = 0;
  int ready_low_cycles = 0;
  int errors = 0;
  int sequence_number = 0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR: %s (cycle %0d)", message, cycle);
  endfunction

  // Tag each beat with its sequence number and a random upper half
  function automatic logic [DATA_W-1:0] next_beat();
    logic [DATA_W-1:0] beat;
    beat = {16'($urandom), 16'(sequence_number)};
    sequence_number++;
    return beat;
  endfunction

  // Drive the producer, holding a beat until it is taken
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        sent.push_back(in_data);
        sent_cycle.push_back(cycle);
        accepted++;
      end
      if (!in_valid || in_ready) begin
        if (($urandom % 100) < valid_percent) begin
          in_valid <= 1'b1;
          in_data  <= next_beat();
        end else begin
          in_valid <= 1'b0;
        end
      end
    end
  end

  // Drive the consumer and check every beat once, in order, unchanged
  always @(posedge clk) begin
    logic [DATA_W-1:0] expected;
    longint taken_cycle;
    if (rst_n) begin
      if (out_valid && out_ready) begin
        if (sent.size() == 0) begin
          fail($sformatf("beat %h delivered that was never sent", out_data));
        end else begin
          expected = sent.pop_front();
          taken_cycle = sent_cycle.pop_front();
          if (out_data !== expected)
            fail($sformatf("beat %0d delivered as %h, sent as %h", delivered, out_data, expected));
          if (check_latency && cycle != taken_cycle + 1)
            fail($sformatf(
                 "beat %0d delivered %0d cycles after it was taken", delivered, cycle - taken_cycle
                 ));
        end
        delivered++;
      end
      out_ready <= ($urandom % 100) < ready_percent;
    end
  end

  // Check that ready is low only with two beats held, and that both sides are quiet in every
  // cycle after an edge at which reset was low
  always @(posedge clk) begin
    if (rst_n && rst_n_d && !in_ready) begin
      ready_low_cycles++;
      if (accepted - delivered != 2)
        fail($sformatf("ready low with %0d beats held", accepted - delivered));
    end
    if (cycle > 0 && !rst_n_d && in_ready) fail("ready high after a reset edge");
    if (cycle > 0 && !rst_n_d && out_valid) fail("valid high after a reset edge");
  end

  // Stop a hung run
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR: watchdog expired after %0d cycles, %0d of %0d beats delivered", cycle,
               delivered, accepted);
      $finish;
    end
  end

  // Run until the given number of beats has left, then drain
  task automatic run_beats(string phase, int beats);
    longint start;
    int first;
    start = cycle;
    first = delivered;
    while (delivered - first < beats) @(posedge clk);
    $display("%s: %0d beats in %0d cycles, ready low in %0d cycles", phase, beats, cycle - start,
             ready_low_cycles);
  endtask

  task automatic drain();
    valid_percent = 0;
    ready_percent = 100;
    repeat (4) @(posedge clk);
    if (accepted != delivered)
      fail($sformatf("%0d beats taken, %0d delivered after the drain", accepted, delivered));
  endtask

  task automatic reset_for(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    sent.delete();
    sent_cycle.delete();
    accepted  = 0;
    delivered = 0;
    rst_n <= 1'b1;
  endtask

  // Check that ready stays low in the first cycle with reset high, whose closing edge is the
  // slice's last reset edge, and is high in the next cycle
  task automatic check_first_cycle();
    @(negedge clk);
    if (in_ready) fail("ready high in the first cycle with reset high");
    @(negedge clk);
    if (!in_ready) fail("ready low in the second cycle with reset high");
  endtask

  initial begin
    string  test_name;
    longint start;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    $display("skid test %s", test_name);
    reset_for(4);
    check_first_cycle();

    case (test_name)
      "random": begin
        valid_percent = 60;
        ready_percent = 60;
        run_beats("random valid and ready", BEATS);
      end
      "full_rate": begin
        valid_percent = 100;
        ready_percent = 100;
        check_latency = 1'b1;
        start = cycle;
        run_beats("valid and ready always", BEATS);
        if (cycle - start > BEATS + 2)
          fail($sformatf("%0d beats took %0d cycles", BEATS, cycle - start));
        if (ready_low_cycles != 0) fail($sformatf("ready low in %0d cycles", ready_low_cycles));
      end
      "random_source": begin
        valid_percent = 50;
        ready_percent = 100;
        check_latency = 1'b1;
        run_beats("random valid, ready always", BEATS);
        if (ready_low_cycles != 0) fail($sformatf("ready low in %0d cycles", ready_low_cycles));
      end
      "stalls": begin
        valid_percent = 100;
        ready_percent = 30;
        run_beats("valid always, ready 30%", BEATS / 4);
        if (ready_low_cycles == 0) fail("a stalled consumer never lowered ready");
        ready_percent = 100;
        valid_percent = 100;
        ready_low_cycles = 0;
        repeat (3) @(posedge clk);
        ready_low_cycles = 0;
        run_beats("stall released", BEATS / 4);
        if (ready_low_cycles != 0)
          fail($sformatf("ready low in %0d cycles after the stall", ready_low_cycles));
      end
      "reset_mid_traffic": begin
        for (int round = 0; round < 20; round++) begin
          valid_percent = 70;
          ready_percent = 50;
          run_beats($sformatf("round %0d", round), 200 + ($urandom % 300));
          repeat ($urandom % 3) @(posedge clk);
          reset_for(1 + ($urandom % 3));
          check_first_cycle();
        end
      end
      "reset_timing": begin
        // Reset a full slice for one to four cycles, then follow the first beat after it
        for (int length = 1; length <= 4; length++) begin
          valid_percent = 100;
          ready_percent = 100;
          run_beats($sformatf("before a reset of %0d cycles", length), 50);
          ready_percent = 0;
          repeat (4) @(posedge clk);
          @(negedge clk);
          if (in_ready || !out_valid) fail("slice not full before the reset");
          @(posedge clk);
          reset_for(length);
          check_first_cycle();
          ready_percent = 100;
          if (!in_valid) fail("producer idle in the second cycle with reset high");
          @(negedge clk);
          if (!out_valid) fail("beat taken at the first edge after reset not presented");
          if (accepted != 1) fail($sformatf("%0d beats taken at the first edge after reset", accepted));
        end
        run_beats("after the last reset", 200);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    drain();
    $display("%0d beats delivered in order, %0d errors", delivered, errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
