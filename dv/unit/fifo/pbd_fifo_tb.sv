// FIFO testbench

module pbd_fifo_tb;

  localparam int WIDTH = 24;
  localparam int DEPTH = 5;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int CYCLES = 40000;

  // Clock and reset
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // FIFO ports
  logic flush = 1'b0;
  logic in_valid = 1'b0;
  logic in_ready;
  logic [WIDTH-1:0] in_data = '0;
  logic out_valid;
  logic out_ready = 1'b0;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  pbd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_flush(flush),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data),
      .o_count(count)
  );

  // Settings of the running test
  int valid_percent = 60;
  int ready_percent = 60;
  int flush_percent = 0;

  // Reference queue and counts
  logic [WIDTH-1:0] held[$];
  int errors = 0;
  int pushed = 0;
  int popped = 0;
  int flushes = 0;
  int flushed_beats = 0;
  int dropped_offers = 0;
  int full_cycles = 0;
  string test_name;

  function automatic void fail(string message);
    errors++;
    $display("ERROR: %s (cycle %0d)", message, cycle);
  endfunction

  // Compare the outputs with the reference before the edge, then update both sides at it
  always @(posedge clk) begin
    if (rst_n) begin
      if (count !== COUNT_W'(held.size()))
        fail($sformatf("count %0d, reference holds %0d", count, held.size()));
      if (out_valid !== (held.size() != 0))
        fail($sformatf("valid %0d with %0d held", out_valid, held.size()));
      if (in_ready !== (held.size() != DEPTH))
        fail($sformatf("ready %0d with %0d held", in_ready, held.size()));
      if (out_valid && held.size() != 0 && out_data !== held[0])
        fail($sformatf("head %h, reference head %h", out_data, held[0]));
      if (held.size() == DEPTH) full_cycles++;

      if (flush) begin
        flushes++;
        flushed_beats += held.size();
        if (in_valid) dropped_offers++;
        held.delete();
      end else begin
        if (out_valid && out_ready) begin
          void'(held.pop_front());
          popped++;
        end
        if (in_valid && in_ready) begin
          held.push_back(in_data);
          pushed++;
        end
      end
    end else begin
      held.delete();
    end
  end

  // Drive random traffic and flushes
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      out_ready <= 1'b0;
      flush <= 1'b0;
    end else begin
      in_valid  <= ($urandom % 100) < valid_percent;
      in_data   <= WIDTH'($urandom);
      out_ready <= ($urandom % 100) < ready_percent;
      flush     <= ($urandom % 100) < flush_percent;
    end
  end

  // Check that reset empties the FIFO by the first cycle after it
  task automatic reset_for(int length);
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    if (out_valid || count != 0) fail("FIFO not empty in the first cycle after reset");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    $display("fifo tb: test %s, depth %0d", test_name, DEPTH);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    case (test_name)
      "random": begin
        repeat (CYCLES) @(posedge clk);
        if (full_cycles == 0) fail("the FIFO never filled");
      end
      "flush": begin
        flush_percent = 5;
        repeat (CYCLES) @(posedge clk);
        if (flushed_beats == 0 || dropped_offers == 0)
          fail("no flush met held beats and an offered beat");
      end
      "flush_full": begin
        // Fill the FIFO with the reader stopped, then flush it with a beat and a pop offered
        for (int round = 0; round < 200; round++) begin
          ready_percent = 0;
          valid_percent = 100;
          repeat (DEPTH + 2) @(posedge clk);
          ready_percent = 100;
          flush_percent = 100;
          @(posedge clk);
          flush_percent = 0;
          valid_percent = 50;
          repeat ($urandom % 8) @(posedge clk);
        end
        if (flushed_beats < 200 * DEPTH / 2)
          fail($sformatf("only %0d beats flushed", flushed_beats));
      end
      "reset_mid_traffic": begin
        flush_percent = 3;
        for (int round = 0; round < 50; round++) begin
          repeat (200 + $urandom % 300) @(posedge clk);
          reset_for(1 + $urandom % 3);
        end
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("%0d pushed, %0d popped, %0d flushes emptied %0d beats, %0d offers dropped by a flush",
             pushed, popped, flushes, flushed_beats, dropped_offers);
    if (pushed < 1000 || popped < 200) fail("too little traffic");
    $display("%0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
