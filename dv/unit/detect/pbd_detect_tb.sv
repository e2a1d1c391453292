// Detector unit testbench

module pbd_detect_tb;
  import pbd_pkg::*;
  import pbd_detect_pkg::*;

  localparam int MAX_SLOTS = 4096;
  localparam int SLOT_WORDS = 128;
  localparam int WATCHDOG_CYCLES = 4_000_000;

  typedef struct packed {
    logic [7:0]  pad;
    logic [31:0] desc_index;
    logic [15:0] tag;
    logic [15:0] noise;
    logic [15:0] metric;
    logic [7:0]  lag;
    logic [7:0]  truth;
    logic [7:0]  flags;
    logic [7:0]  uw_index;
    logic [7:0]  carrier;
  } slot_t;

  logic clk = 1'b0;
  logic rst_n;

  // Inputs and settings
  logic burst_valid;
  burst_t burst;
  logic [UW_ENTRIES-1:0][7:0] uw_length;
  logic [UW_ENTRIES-1:0][2*UW_MAX_SYMBOLS-1:0] uw_symbols;
  logic [15:0] threshold;
  logic [3:0] noise_shift;
  logic window_valid;
  logic window_ready;
  ctx_t window;
  logic read_valid;
  logic read_ready;
  pool_read_t read;
  logic data_valid;
  logic [POOL_DATA_W-1:0] data;
  logic result_valid;
  logic result_ready;
  detect_t result;
  logic release_valid;
  logic release_ready;
  pool_release_t release_;
  logic outcome_valid;
  logic outcome_ready;
  outcome_t outcome;
  logic idle;

  pbd_detect dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_burst_valid  (burst_valid),
      .i_burst        (burst),
      .i_uw_length    (uw_length),
      .i_uw_symbols   (uw_symbols),
      .i_threshold    (threshold),
      .i_noise_shift  (noise_shift),
      .i_window_valid (window_valid),
      .o_window_ready (window_ready),
      .i_window       (window),
      .o_read_valid   (read_valid),
      .i_read_ready   (read_ready),
      .o_read         (read),
      .i_data_valid   (data_valid),
      .i_data         (data),
      .o_result_valid (result_valid),
      .i_result_ready (result_ready),
      .o_result       (result),
      .o_release_valid(release_valid),
      .i_release_ready(release_ready),
      .o_release      (release_),
      .o_outcome_valid(outcome_valid),
      .i_outcome_ready(outcome_ready),
      .o_outcome      (outcome),
      .o_idle         (idle)
  );

  always #1 clk = !clk;

  // Test data
  logic [POOL_DATA_W-1:0] samples[MAX_SLOTS*SLOT_WORDS];
  slot_t slots[MAX_SLOTS];
  logic [263:0] uw_table[UW_ENTRIES];
  logic [31:0] params[3];
  string folder;
  string input_files[4] = '{"params.hex", "bursts.hex", "samples.hex", "uw.hex"};
  string cases;
  string case_name;
  int slot_count;
  int stall_percent;
  int latency_max;
  int reset_at;
  int max_misses;
  int max_false;
  int slot_of_ctx[NUM_CONTEXTS];

  longint cycle = 0;
  int verdicts = 0;
  int errors = 0;
  int misses = 0;
  int false_detections = 0;
  int bursts_present = 0;
  int empties = 0;
  longint burst_cycles_max = 0;
  longint burst_cycles_sum = 0;
  int burst_cycles_count = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Stop a hung run
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR: watchdog expired after %0d cycles with %0d verdicts", cycle, verdicts);
      $fatal(1);
    end
  end

  // Pool read model: in order, random latency, random stalls
  typedef struct {
    longint due;
    logic [POOL_DATA_W-1:0] word;
  } response_t;
  response_t pending[$];
  longint last_due = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      data_valid <= 1'b0;
      read_ready <= 1'b0;
    end else begin
      if (read_valid && read_ready) begin
        response_t response;
        int slot;
        slot = slot_of_ctx[read.ctx];
        if (read.word >= SLOT_WORDS) begin
          $display("ERROR: read past the slot, ctx %0d word %0d", read.ctx, read.word);
          errors++;
        end
        response.word = samples[slot*SLOT_WORDS+int'(read.word)];
        response.due  = cycle + 2 + (latency_max > 0 ? $urandom_range(latency_max) : 0);
        if (response.due <= last_due) response.due = last_due + 1;
        last_due = response.due;
        pending.push_back(response);
      end
      data_valid <= 1'b0;
      if (pending.size() > 0 && pending[0].due <= cycle) begin
        data_valid <= 1'b1;
        data <= pending[0].word;
        void'(pending.pop_front());
      end
      read_ready <= ($urandom_range(99) >= stall_percent);
    end
  end

  // Random backpressure on the outputs
  always @(posedge clk) begin
    result_ready  <= ($urandom_range(99) >= stall_percent);
    release_ready <= ($urandom_range(99) >= stall_percent);
    outcome_ready <= ($urandom_range(99) >= stall_percent);
  end

  // Check verdicts in burst order
  int   next_verdict = 0;
  logic release_seen;
  logic outcome_seen;

  task automatic finish_verdict(input int slot, input logic accepted, input logic [7:0] lag);
    slot_t entry;
    entry = slots[slot];
    if (entry.flags[0]) begin
      bursts_present++;
      if (!accepted || ($signed(
              lag
          ) - $signed(
              entry.truth
          ) > 1) || ($signed(
              entry.truth
          ) - $signed(
              lag
          ) > 1)) begin
        misses++;
      end
    end else begin
      empties++;
      if (accepted) false_detections++;
    end
    if (accepted != entry.flags[1]) begin
      $display("ERROR: slot %0d accept %0b, model %0b", slot, accepted, entry.flags[1]);
      errors++;
    end
    verdicts++;
    if (verdicts % 500 == 0) begin
      $display("%0d verdicts at cycle %0d, misses %0d, false detections %0d", verdicts, cycle,
               misses, false_detections);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      release_seen <= 1'b0;
      outcome_seen <= 1'b0;
    end else begin
      if (result_valid && result_ready) begin
        slot_t entry;
        entry = slots[next_verdict];
        if (result.ctx != ctx_t'(next_verdict % NUM_CONTEXTS) || result.lag != entry.lag ||
            result.metric != entry.metric || result.noise != entry.noise) begin
          $display(
              "ERROR: slot %0d result ctx %0d lag %h metric %h noise %h, model lag %h metric %h noise %h",
              next_verdict, result.ctx, result.lag, result.metric, result.noise, entry.lag,
              entry.metric, entry.noise);
          errors++;
        end
        finish_verdict(next_verdict, 1'b1, result.lag);
        next_verdict++;
      end
      if (release_valid && release_ready) begin
        if (release_.ctx != ctx_t'(next_verdict % NUM_CONTEXTS) || !release_.release_all || release_seen) begin
          $display("ERROR: slot %0d bad release ctx %0d", next_verdict, release_.ctx);
          errors++;
        end
        release_seen <= 1'b1;
      end
      if (outcome_valid && outcome_ready) begin
        slot_t entry;
        entry = slots[next_verdict];
        if (outcome.ctx != ctx_t'(next_verdict % NUM_CONTEXTS) || !outcome.has_ctx ||
            outcome.status != STATUS_NO_DETECT || outcome.carrier != carrier_t'(entry.carrier) ||
            outcome.tag != entry.tag || outcome.desc_index != entry.desc_index || outcome_seen) begin
          $display("ERROR: slot %0d bad outcome ctx %0d status %0d tag %h", next_verdict,
                   outcome.ctx, outcome.status, outcome.tag);
          errors++;
        end
        outcome_seen <= 1'b1;
      end
      if ((release_seen || (release_valid && release_ready)) &&
          (outcome_seen || (outcome_valid && outcome_ready))) begin
        finish_verdict(next_verdict, 1'b0, 8'd0);
        next_verdict++;
        release_seen <= 1'b0;
        outcome_seen <= 1'b0;
      end
    end
  end

  // Measure cycles from window to window
  longint ready_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && window_valid && window_ready) begin
      if (ready_cycle != 0) begin
        longint span;
        span = cycle - ready_cycle;
        burst_cycles_sum += span;
        burst_cycles_count++;
        if (span > burst_cycles_max) burst_cycles_max = span;
      end
      ready_cycle = cycle;
    end
  end

  // Interface checks
  a_no_output_in_reset :
  assert property (@(posedge clk) !rst_n |=> !result_valid && !release_valid && !outcome_valid && !read_valid);

  // Announce a burst, then offer its window
  task automatic send_slot(input int slot);
    slot_t entry;
    entry = slots[slot];
    slot_of_ctx[slot%NUM_CONTEXTS] = slot;

    // Drive the broadcast at once, so the first one falls in the first cycle after reset
    burst_valid <= 1'b1;
    burst <= '0;
    burst.ctx <= ctx_t'(slot % NUM_CONTEXTS);
    burst.carrier <= carrier_t'(entry.carrier);
    burst.uw_index <= UW_INDEX_W'(entry.uw_index);
    burst.tag <= entry.tag;
    burst.desc_index <= entry.desc_index;
    @(posedge clk);
    burst_valid <= 1'b0;
    window_valid <= 1'b1;
    window <= ctx_t'(slot % NUM_CONTEXTS);
    do @(posedge clk); while (!window_ready);
    window_valid <= 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("cases=%s", cases)) cases = "build/detect/data";
    if (!$value$plusargs("case=%s", case_name)) case_name = "basic";
    folder = {cases, "/", case_name};
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("latency=%d", latency_max)) latency_max = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("max_misses=%d", max_misses)) max_misses = 0;
    if (!$value$plusargs("max_false=%d", max_false)) max_false = 0;
    $display("detector test: data %s, stall %0d%%, latency up to %0d", folder, stall_percent,
             latency_max);
    // Fail when an input file is missing, since a 2-state simulator leaves no X to test
    foreach (input_files[index]) begin
      int handle;
      handle = $fopen({folder, "/", input_files[index]}, "r");
      if (handle == 0) begin
        $display("ERROR: cannot open %s/%s", folder, input_files[index]);
        $fatal(1);
      end
      $fclose(handle);
    end
    $readmemh({folder, "/params.hex"}, params);
    slot_count = params[0];
    if (slot_count <= 0 || slot_count > MAX_SLOTS) begin
      $display("ERROR: bad slot count %0d in %s/params.hex", slot_count, folder);
      $fatal(1);
    end
    $readmemh({folder, "/bursts.hex"}, slots, 0, slot_count - 1);
    $readmemh({folder, "/samples.hex"}, samples, 0, slot_count * SLOT_WORDS - 1);
    $readmemh({folder, "/uw.hex"}, uw_table);
    for (int entry = 0; entry < UW_ENTRIES; entry++) begin
      uw_length[entry]  = uw_table[entry][263:256];
      uw_symbols[entry] = uw_table[entry][255:0];
    end
    threshold   = params[1][15:0];
    noise_shift = params[2][3:0];
    $display("%0d slots, threshold %h, noise shift %0d", slot_count, threshold, noise_shift);

    rst_n = 1'b0;
    burst_valid = 1'b0;
    window_valid = 1'b0;
    window = '0;
    burst = '0;
    repeat (5) @(posedge clk);

    // Reset in the middle of the first burst, then run everything again
    if (reset_at > 0) begin
      rst_n <= 1'b1;
      send_slot(0);
      repeat (reset_at) @(posedge clk);
      $display("reset at cycle %0d, %0d cycles into slot 0", cycle, reset_at);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
    end

    // Offer the first window in the first cycle after reset
    rst_n <= 1'b1;
    next_verdict = 0;
    burst_cycles_sum = 0;
    burst_cycles_count = 0;
    burst_cycles_max = 0;
    ready_cycle = 0;
    for (int slot = 0; slot < slot_count; slot++) begin
      send_slot(slot);
    end
    while (verdicts < slot_count) @(posedge clk);
    repeat (20) @(posedge clk);
    if (verdicts != slot_count) begin
      $display("ERROR: %0d verdicts for %0d slots", verdicts, slot_count);
      errors++;
    end

    if (!idle) begin
      $display("ERROR: detector not idle at the end");
      errors++;
    end
    $display("slots %0d: bursts %0d, misses %0d; empty %0d, false detections %0d", slot_count,
             bursts_present, misses, empties, false_detections);
    if (burst_cycles_count > 0) begin
      $display("cycles per burst: mean %0d, max %0d", burst_cycles_sum / burst_cycles_count,
               burst_cycles_max);
    end
    if (misses > max_misses || false_detections > max_false) begin
      $display("ERROR: misses %0d (limit %0d), false detections %0d (limit %0d)", misses,
               max_misses, false_detections, max_false);
      errors++;
    end
    if (errors > 0) begin
      $display("ERROR: %0d mismatches", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
