// Coarse estimator unit testbench

module pbd_coarse_tb;
  import pbd_pkg::*;
  import pbd_detect_pkg::*;

  localparam int MAX_SLOTS = 512;
  localparam int SLOT_WORDS = 128;
  localparam int WATCHDOG_CYCLES = 1_000_000;

  typedef struct packed {
    logic [15:0] true_gain;
    logic [15:0] true_phase;
    logic [31:0] true_freq;
    logic [31:0] true_timing;
    logic [15:0] ref_gain;
    logic [15:0] ref_phase;
    logic [31:0] ref_freq;
    logic [31:0] ref_timing;
    logic [15:0] metric;
    logic [7:0]  pad;
    logic [7:0]  flags;
    logic [7:0]  lag;
    logic [7:0]  uw_index;
  } slot_t;

  logic clk = 1'b0;
  logic rst_n;

  logic burst_valid;
  burst_t burst;
  logic [UW_ENTRIES-1:0][7:0] uw_length;
  logic [UW_ENTRIES-1:0][2*UW_MAX_SYMBOLS-1:0] uw_symbols;
  logic [MF_UNIQUE_TAPS-1:0][MF_TAP_W-1:0] mf_taps;
  logic result_valid;
  logic result_ready;
  detect_t result;
  logic read_valid;
  logic read_ready;
  pool_read_t read;
  logic data_valid;
  logic [POOL_DATA_W-1:0] data;
  logic init_valid;
  logic init_ready;
  burst_init_t init;
  logic metrics_valid;
  logic metrics_ready;
  coarse_metrics_t metrics;
  logic idle;

  pbd_coarse dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_burst_valid  (burst_valid),
      .i_burst        (burst),
      .i_uw_length    (uw_length),
      .i_uw_symbols   (uw_symbols),
      .i_mf_taps      (mf_taps),
      .i_result_valid (result_valid),
      .o_result_ready (result_ready),
      .i_result       (result),
      .o_read_valid   (read_valid),
      .i_read_ready   (read_ready),
      .o_read         (read),
      .i_data_valid   (data_valid),
      .i_data         (data),
      .o_init_valid   (init_valid),
      .i_init_ready   (init_ready),
      .o_init         (init),
      .o_metrics_valid(metrics_valid),
      .i_metrics_ready(metrics_ready),
      .o_metrics      (metrics),
      .o_idle         (idle)
  );

  always #1 clk = !clk;

  logic [POOL_DATA_W-1:0] samples[MAX_SLOTS*SLOT_WORDS];
  slot_t slots[MAX_SLOTS];
  logic [263:0] uw_table[UW_ENTRIES];
  logic [15:0] tap_table[MF_UNIQUE_TAPS];
  logic [31:0] params[1];
  string folder;
  string input_files[5] = '{"params.hex", "bursts.hex", "samples.hex", "uw.hex", "taps.hex"};
  string cases;
  string case_name;
  int slot_count;
  int stall_percent;
  int latency_max;
  int reset_at;
  real freq_rms_limit;
  real timing_rms_limit;
  real freq_tolerance;
  real phase_tolerance;
  real timing_truth_sum = 0.0;
  int slot_of_ctx[NUM_CONTEXTS];

  longint cycle = 0;
  int errors = 0;
  int done_count = 0;
  real freq_error_sum = 0.0;
  real timing_error_max = 0.0;
  real freq_error_max = 0.0;
  real phase_error_max = 0.0;
  real gain_error_max = 0.0;
  longint start_cycle = 0;
  longint burst_cycles_sum = 0;
  longint burst_cycles_max = 0;
  int burst_cycles_count = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Stop a hung run
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR: watchdog expired after %0d cycles with %0d estimates", cycle, done_count);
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
        if (read.word >= SLOT_WORDS) begin
          $display("ERROR: read past the slot, ctx %0d word %0d", read.ctx, read.word);
          errors++;
        end
        response.word = samples[slot_of_ctx[read.ctx]*SLOT_WORDS+int'(read.word)];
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

  always @(posedge clk) begin
    init_ready <= ($urandom_range(99) >= stall_percent);
    metrics_ready <= ($urandom_range(99) >= stall_percent);
  end

  // Compare with the reference and, at high level, with the impairments
  function automatic real angle_error(input logic [15:0] a, input logic [15:0] b);
    logic signed [15:0] difference;
    difference = a - b;
    return real'(difference) * 360.0 / 65536.0;
  endfunction

  function automatic real abs_real(input real value);
    return value < 0.0 ? -value : value;
  endfunction

  task automatic check_estimate(input int slot, input burst_init_t got,
                                input coarse_metrics_t report);
    slot_t entry;
    real   timing;
    real   timing_error;
    real   freq_error;
    real   phase_error;
    real   gain_error;
    entry  = slots[slot];
    timing = real'($signed(report.timing_offset)) / 256.0;

    // Self-consistency of the two records
    if (int'(got.start_sample) * 256 + int'(got.timing_fraction) != (NOMINAL_START * 256) + $signed(
            report.timing_offset
        )) begin
      $display("ERROR: slot %0d start %0d fraction %0d disagree with timing offset %0d", slot,
               got.start_sample, got.timing_fraction, $signed(report.timing_offset));
      errors++;
    end
    if ($signed(
            report.frequency_offset
        ) != 2 * $signed(
            got.frequency
        ) || got.uw_metric != entry.metric || report.uw_metric != entry.metric || got.ctx !=
            ctx_t'(slot % NUM_CONTEXTS) || report.ctx != ctx_t'(slot % NUM_CONTEXTS)) begin
      $display("ERROR: slot %0d records disagree", slot);
      errors++;
    end

    // Reference estimates
    timing_error = real'($signed(report.timing_offset) - $signed(entry.ref_timing)) / 256.0;
    freq_error   = real'($signed(report.frequency_offset) - $signed(entry.ref_freq)) / 16777216.0;
    phase_error  = angle_error(got.phase, entry.ref_phase);
    gain_error   = (real'(got.gain) - real'(entry.ref_gain)) / real'(entry.ref_gain);
    if (abs_real(
            timing_error
        ) > 0.02 || abs_real(
            freq_error
        ) > freq_tolerance || abs_real(
            phase_error
        ) > phase_tolerance || abs_real(
            gain_error
        ) > 0.02) begin
      $display(
          "ERROR: slot %0d against reference: timing %f samples, frequency %e, phase %f deg, gain %f",
          slot, timing_error, freq_error, phase_error, gain_error);
      errors++;
    end
    if (abs_real(timing_error) > timing_error_max) timing_error_max = abs_real(timing_error);
    if (abs_real(phase_error) > phase_error_max) phase_error_max = abs_real(phase_error);
    if (abs_real(gain_error) > gain_error_max) gain_error_max = abs_real(gain_error);

    // Impairments themselves
    freq_error = real'($signed(report.frequency_offset) - $signed(entry.true_freq)) / 16777216.0;
    freq_error_sum += freq_error * freq_error;
    timing_error = real'($signed(report.timing_offset) - $signed(entry.true_timing)) / 256.0;
    timing_truth_sum += timing_error * timing_error;
    if (abs_real(freq_error) > freq_error_max) freq_error_max = abs_real(freq_error);
    if (entry.flags[0]) begin
      timing_error = real'($signed(report.timing_offset) - $signed(entry.true_timing)) / 256.0;
      phase_error  = angle_error(got.phase, entry.true_phase);
      gain_error   = (real'(got.gain) - real'(entry.true_gain)) / real'(entry.true_gain);
      if (abs_real(
              timing_error
          ) > 0.1 || abs_real(
              freq_error
          ) > 5.0e-4 || abs_real(
              phase_error
          ) > 5.0 || abs_real(
              gain_error
          ) > 0.08) begin
        $display(
            "ERROR: slot %0d against truth: timing %f samples, frequency %e, phase %f deg, gain %f",
            slot, timing_error, freq_error, phase_error, gain_error);
        errors++;
      end
    end
  endtask

  // Take both records of each burst in order
  logic init_seen;
  logic metrics_seen;
  burst_init_t init_held;
  coarse_metrics_t metrics_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_seen <= 1'b0;
      metrics_seen <= 1'b0;
    end else begin
      burst_init_t got_init;
      coarse_metrics_t got_metrics;
      logic have_init;
      logic have_metrics;
      have_init = init_seen || (init_valid && init_ready);
      have_metrics = metrics_seen || (metrics_valid && metrics_ready);
      got_init = init_seen ? init_held : init;
      got_metrics = metrics_seen ? metrics_held : metrics;
      if (init_valid && init_ready) begin
        if (init_seen) begin
          $display("ERROR: second init before the metrics");
          errors++;
        end
        init_held <= init;
        init_seen <= 1'b1;
      end
      if (metrics_valid && metrics_ready) begin
        if (metrics_seen) begin
          $display("ERROR: second metrics record before the init");
          errors++;
        end
        metrics_held <= metrics;
        metrics_seen <= 1'b1;
      end
      if (have_init && have_metrics) begin
        check_estimate(done_count, got_init, got_metrics);
        done_count++;
        init_seen <= 1'b0;
        metrics_seen <= 1'b0;
        if (done_count % 50 == 0) $display("%0d estimates at cycle %0d", done_count, cycle);
      end
    end
  end

  // Measure cycles from detection to detection
  always @(posedge clk) begin
    if (rst_n && result_valid && result_ready) begin
      if (start_cycle != 0) begin
        longint span;
        span = cycle - start_cycle;
        burst_cycles_sum += span;
        burst_cycles_count++;
        if (span > burst_cycles_max) burst_cycles_max = span;
      end
      start_cycle = cycle;
    end
  end

  a_no_output_in_reset :
  assert property (@(posedge clk) !rst_n |=> !init_valid && !metrics_valid && !read_valid);

  // Announce a burst, then hand over its detection
  task automatic send_slot(input int slot);
    slot_t entry;
    entry = slots[slot];
    slot_of_ctx[slot%NUM_CONTEXTS] = slot;

    // Drive the broadcast at once, so the first one falls in the first cycle after reset
    burst_valid <= 1'b1;
    burst <= '0;
    burst.ctx <= ctx_t'(slot % NUM_CONTEXTS);
    burst.uw_index <= UW_INDEX_W'(entry.uw_index);
    @(posedge clk);
    burst_valid <= 1'b0;
    result_valid <= 1'b1;
    result.ctx <= ctx_t'(slot % NUM_CONTEXTS);
    result.lag <= entry.lag;
    result.metric <= entry.metric;
    result.noise <= 16'h0100;
    do @(posedge clk); while (!result_ready);
    result_valid <= 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("cases=%s", cases)) cases = "build/detect/coarse_data";
    if (!$value$plusargs("case=%s", case_name)) case_name = "basic";
    folder = {cases, "/", case_name};
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("latency=%d", latency_max)) latency_max = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("freq_rms_limit=%f", freq_rms_limit)) freq_rms_limit = 0.0;
    if (!$value$plusargs("timing_rms_limit=%f", timing_rms_limit)) timing_rms_limit = 0.0;
    if (!$value$plusargs("freq_tolerance=%f", freq_tolerance)) freq_tolerance = 5.0e-5;
    if (!$value$plusargs("phase_tolerance=%f", phase_tolerance)) phase_tolerance = 2.0;
    $display("coarse estimator test: data %s, stall %0d%%, latency up to %0d", folder,
             stall_percent, latency_max);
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
    $readmemh({folder, "/taps.hex"}, tap_table);
    for (int entry = 0; entry < UW_ENTRIES; entry++) begin
      uw_length[entry]  = uw_table[entry][263:256];
      uw_symbols[entry] = uw_table[entry][255:0];
    end
    for (int tap = 0; tap < MF_UNIQUE_TAPS; tap++) mf_taps[tap] = tap_table[tap];
    $display("%0d bursts", slot_count);

    rst_n = 1'b0;
    burst_valid = 1'b0;
    result_valid = 1'b0;
    burst = '0;
    result = '0;
    repeat (5) @(posedge clk);

    // Reset in the middle of the first burst, then run everything again
    if (reset_at > 0) begin
      rst_n <= 1'b1;
      send_slot(0);
      repeat (reset_at) @(posedge clk);
      $display("reset at cycle %0d, %0d cycles into burst 0", cycle, reset_at);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
    end

    rst_n <= 1'b1;
    start_cycle = 0;
    for (int slot = 0; slot < slot_count; slot++) begin
      send_slot(slot);
    end
    while (done_count < slot_count) @(posedge clk);
    repeat (20) @(posedge clk);
    if (done_count != slot_count) begin
      $display("ERROR: %0d estimates for %0d slots", done_count, slot_count);
      errors++;
    end

    if (!idle) begin
      $display("ERROR: estimator not idle at the end");
      errors++;
    end
    $display("largest difference from reference: timing %f samples, phase %f deg, gain %f",
             timing_error_max, phase_error_max, gain_error_max);
    $display("frequency error against truth: rms %e, max %e cycles per symbol",
             $sqrt(freq_error_sum / slot_count), freq_error_max);
    $display("timing error against truth: rms %f samples", $sqrt(timing_truth_sum / slot_count));

    // Hold the rms error under its limit where the test sets one
    if (freq_rms_limit > 0.0 && $sqrt(freq_error_sum / slot_count) > freq_rms_limit) begin
      $display("ERROR: frequency error rms above its limit of %e", freq_rms_limit);
      errors++;
    end
    if (timing_rms_limit > 0.0 && $sqrt(timing_truth_sum / slot_count) > timing_rms_limit) begin
      $display("ERROR: timing error rms above its limit of %f samples", timing_rms_limit);
      errors++;
    end
    if (burst_cycles_count > 0) begin
      $display("cycles per burst: mean %0d, max %0d", burst_cycles_sum / burst_cycles_count,
               burst_cycles_max);
    end
    if (errors > 0) begin
      $display("ERROR: %0d mismatches", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
