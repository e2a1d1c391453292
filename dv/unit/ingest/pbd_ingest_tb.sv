// Ingest unit testbench

module pbd_ingest_tb;
  import pbd_pkg::*;

  localparam longint unsigned BASE_TICK = 64'h0000_0001_FFFF_C000;
  localparam longint unsigned FIRST_FRAME_CYCLE = 100;
  localparam int FIRST_NUMBER = 65530;
  localparam int FRAMES = 14;
  localparam int QUIET_CYCLES = 48;
  localparam int IDLE_BOUND = 64;
  localparam int DRAIN_CYCLES = 1000;
  localparam int IN_FLIGHT_MAX = 10;

  typedef struct {
    bit [2:0] carrier;
    bit [23:0] data;
    bit marker;
    bit [15:0] number;
    longint unsigned due;
  } beat_t;

  typedef struct {
    bit [2:0] carrier;
    bit [31:0] stamp;
    bit [23:0] data;
    longint unsigned accepted;
  } expect_t;

  typedef struct {
    int send_frame;
    bit [2:0] carrier;
    bit enable;
    int rate_k;
    int effective_frame;
  } change_t;

  typedef struct {
    bit enable;
    int rate_k;
    longint unsigned effective;
  } pending_t;

  // Clock, reset and DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable = 1'b0;

  logic tvalid = 1'b0;
  logic tready;
  logic [23:0] tdata = '0;
  logic [2:0] tid = '0;
  logic [16:0] tuser = '0;
  logic [63:0] sample_count = '0;
  logic frame_pulse = 1'b0;
  logic rate_valid = 1'b0;
  logic rate_ready;
  rate_change_t rate = '0;
  logic out_valid;
  logic out_ready = 1'b0;
  stamped_sample_t out_sample;
  time_t stream_time[NUM_CARRIERS];
  logic time_valid;
  time_t frame_reference;
  logic frame_mismatch;
  logic sample_dropped;
  logic idle;
  logic anchored;

  always #5 clk = ~clk;

  pbd_ingest u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_enable            (enable),
      .i_frame_period      (32'(frame_period)),
      .s_axis_sample_tvalid(tvalid),
      .s_axis_sample_tready(tready),
      .s_axis_sample_tdata (tdata),
      .s_axis_sample_tid   (tid),
      .s_axis_sample_tuser (tuser),
      .i_sample_count      (sample_count),
      .i_frame_pulse       (frame_pulse),
      .i_rate_valid        (rate_valid),
      .o_rate_ready        (rate_ready),
      .i_rate              (rate),
      .o_sample_valid      (out_valid),
      .i_sample_ready      (out_ready),
      .o_sample            (out_sample),
      .o_stream_time       (stream_time),
      .o_time_valid        (time_valid),
      .o_frame_reference   (frame_reference),
      .o_frame_mismatch    (frame_mismatch),
      .o_sample_dropped    (sample_dropped),
      .o_idle              (idle),
      .o_anchored          (anchored)
  );

  // Test settings
  string test_name;
  int frame_period = 2048;
  int channel_delay = 0;
  int channel_lead = 0;
  int stall_percent;
  int busy_percent;
  int reset_frame;
  int hold_frame;
  int held_frame;
  int disable_frame;
  int clear_frame;
  bit enable_never;
  int extra_pulse_frame;
  int missing_pulse_frame;
  int shifted_pulse_frame[2];
  int shifted_pulse_ticks[2];
  change_t changes[$];
  int rate_plan[NUM_CARRIERS][FRAMES];

  // Channelizer and driver state
  longint unsigned cycle = 0;
  beat_t channel[$];
  change_t rate_queue[$];
  bit quiet = 1'b0;
  bit force_beat = 1'b0;
  bit pool_hold = 1'b0;
  bit beat_taken = 1'b0;
  int errors = 0;
  int outputs = 0;
  int dropped_seen = 0;
  int mismatch_seen = 0;
  int mismatch_expected = 0;
  longint unsigned min_latency = 64'hFFFF_FFFF;
  longint unsigned idle_from = 0;
  int not_idle_cycles = 0;
  int idle_cycles_checked = 0;

  // Reference model state
  bit model_ref_valid;
  longint unsigned model_pulse_cycle;
  longint unsigned model_tref;
  bit model_first_done;
  longint model_uref;
  bit model_seen[NUM_CARRIERS];
  longint model_u[NUM_CARRIERS];
  bit model_newest_valid;
  longint model_newest_u;
  longint unsigned model_newest_start;
  longint unsigned model_start[NUM_CARRIERS];
  int unsigned model_index[NUM_CARRIERS];
  bit model_enabled[NUM_CARRIERS];
  int model_k[NUM_CARRIERS];
  bit model_has_sample[NUM_CARRIERS];
  longint unsigned model_last[NUM_CARRIERS];
  pending_t model_pending[NUM_CARRIERS][$];
  int model_pulses;
  int model_drops;
  expect_t expected[$];

  function automatic longint unsigned frame_tick(int frame);
    return BASE_TICK + FIRST_FRAME_CYCLE + longint'(frame) * frame_period;
  endfunction

  function automatic void model_reset();
    model_ref_valid = 0;
    model_first_done = 0;
    model_newest_valid = 0;
    model_pulses = 0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      model_seen[c] = 0;
      model_enabled[c] = 0;
      model_k[c] = 2;
      model_has_sample[c] = 0;
      model_index[c] = 0;
      model_pending[c].delete();
    end
    expected.delete();
  endfunction

  // Model one accepted beat from the rules of the time base
  function automatic void model_beat(beat_t beat, longint unsigned accept_cycle);
    int c = beat.carrier;
    bit has_marker;
    bit keep;
    longint unsigned stamp;
    if (beat.marker && model_ref_valid && accept_cycle > model_pulse_cycle) begin
      longint u;
      longint unsigned start;
      if (!model_first_done) begin
        // The first marker belongs to the latest frame start at or before the tick in which
        // the channelizer offers it, however long the stream was held
        longint since_ref = longint'(beat.due) - longint'(model_tref);
        longint frames = since_ref >= 0 ? since_ref / frame_period :
            -((frame_period - 1 - since_ref) / frame_period);
        u = beat.number;
        model_uref = u - frames;
        model_first_done = 1;
      end else begin
        longint  base_u = model_seen[c] ? model_u[c] : model_newest_u;
        shortint step = shortint'(beat.number - base_u[15:0]);
        u = base_u + longint'(step);
      end
      model_seen[c] = 1;
      model_u[c] = u;
      start = model_tref + longint'(u - model_uref) * frame_period;
      if (!model_newest_valid || u > model_newest_u) begin
        model_newest_valid = 1;
        model_newest_u = u;
        model_newest_start = start;
      end
      model_start[c] = start;
      model_index[c] = 0;
      while (model_pending[c].size() > 0 && model_pending[c][0].effective <= start) begin
        model_enabled[c] = model_pending[c][0].enable;
        model_k[c] = model_pending[c][0].rate_k;
        if (!model_enabled[c]) model_has_sample[c] = 0;
        void'(model_pending[c].pop_front());
      end
    end
    has_marker = model_ref_valid && accept_cycle > model_pulse_cycle && model_seen[c];
    keep = has_marker && model_enabled[c];
    if (keep) begin
      stamp = model_start[c] + (longint'(model_index[c]) << model_k[c]);
      expected.push_back('{carrier: beat.carrier, stamp: stamp[31:0], data: beat.data,
                         accepted: accept_cycle});
      model_has_sample[c] = 1;
      model_last[c] = stamp;
    end else begin
      model_drops++;
    end
    model_index[c]++;
  endfunction

  function automatic longint unsigned model_stream_time(int c);
    return model_has_sample[c] ? model_last[c] : model_newest_start;
  endfunction

  // Rate of carrier c in frame f as sent by the channelizer (0 when silent)
  function automatic int channel_rate(int c, int frame);
    if (frame < 0 || frame >= FRAMES) return 0;
    return rate_plan[c][frame];
  endfunction

  // Configure the tests
  task automatic plan_fill(int c, int from_frame, int to_frame, int k);
    for (int f = from_frame; f <= to_frame && f < FRAMES; f++) rate_plan[c][f] = k;
  endtask

  task automatic add_change(int send_frame, int c, bit en, int k, int effective_frame);
    changes.push_back('{send_frame, 3'(c), en, k, effective_frame});
  endtask

  task automatic configure();
    for (int c = 0; c < NUM_CARRIERS; c++) for (int f = 0; f < FRAMES; f++) rate_plan[c][f] = 0;
    stall_percent = 3;
    busy_percent = 5;
    reset_frame = -1;
    hold_frame = -1;
    held_frame = -1;
    disable_frame = -1;
    clear_frame = -1;
    enable_never = 0;
    extra_pulse_frame = -1;
    missing_pulse_frame = -1;
    shifted_pulse_frame = '{-1, -1};
    shifted_pulse_ticks = '{0, 0};
    if (test_name == "rate_change") begin
      // Four carriers fill every cycle at k=2, then all move to k=3 and carrier 4 joins
      for (int c = 0; c < 4; c++) begin
        plan_fill(c, 0, 9, 2);
        plan_fill(c, 10, FRAMES - 1, 3);
        add_change(0, c, 1, 2, 1);
        add_change(8, c, 1, 3, 10);
      end
      plan_fill(4, 10, FRAMES - 1, 3);
      add_change(8, 4, 1, 3, 10);
    end else if (test_name == "idle_disabled" || test_name == "idle_clear") begin
      // Carriers 0 to 3 fill every cycle at k=2
      for (int c = 0; c < 4; c++) plan_fill(c, 0, FRAMES - 1, 2);
      if (test_name == "idle_disabled") begin
        enable_never = 1;
      end else begin
        for (int c = 0; c < 4; c++) add_change(0, c, 1, 2, 1);
        clear_frame = 6;
      end
    end else if (test_name == "held_reenable") begin
      // The pool port is held across an enable clear and the next reference, with kept samples
      // in the output queue, and released 1.5 frames after the reference
      plan_fill(0, 0, FRAMES - 1, 2);
      plan_fill(1, 0, FRAMES - 1, 4);
      plan_fill(5, 0, FRAMES - 1, 3);
      add_change(0, 0, 1, 2, 1);
      add_change(0, 1, 1, 4, 1);
      add_change(1, 5, 1, 3, 2);
      add_change(8, 0, 1, 2, 9);
      add_change(8, 1, 1, 4, 10);
      add_change(9, 5, 1, 3, 10);
      held_frame = 4;
    end else if (test_name == "late_start") begin
      // The channelizer is silent for two frames after the reference, then starts
      plan_fill(0, 2, FRAMES - 1, 2);
      plan_fill(1, 2, FRAMES - 1, 4);
      plan_fill(2, 4, FRAMES - 1, 7);
      add_change(0, 0, 1, 2, 2);
      add_change(0, 1, 1, 4, 3);
      add_change(1, 2, 1, 7, 5);
      stall_percent = 10;
      busy_percent  = 20;
    end else begin
      plan_fill(0, 0, FRAMES - 1, 2);
      plan_fill(1, 0, FRAMES - 1, 4);
      plan_fill(2, 0, FRAMES - 1, 7);
      plan_fill(5, 0, FRAMES - 1, 3);
      plan_fill(6, 0, FRAMES - 1, 5);
      plan_fill(7, 4, FRAMES - 1, 6);
      add_change(0, 0, 1, 2, 1);
      add_change(0, 1, 1, 4, 1);
      add_change(0, 2, 1, 7, 2);
      add_change(1, 5, 1, 3, 3);
      add_change(0, 6, 1, 5, 1);
      add_change(3, 6, 0, 5, 5);
      add_change(4, 7, 1, 6, 6);
      stall_percent = 10;
      busy_percent  = 20;
      if (test_name == "mismatch") begin
        shifted_pulse_frame = '{4, 7};
        shifted_pulse_ticks = '{3, -5};
      end else if (test_name == "extra_pulse") begin
        extra_pulse_frame = 5;
      end else if (test_name == "missing_pulse") begin
        missing_pulse_frame = 5;
      end else if (test_name == "reset") begin
        reset_frame = 4;
        add_change(5, 1, 1, 4, 6);
        add_change(5, 5, 1, 3, 7);
        add_change(6, 7, 1, 6, 8);
      end else if (test_name == "gap") begin
        // No carrier sends in frames 6 to 8, so the next markers step four frames at once
        for (int c = 0; c < NUM_CARRIERS; c++) plan_fill(c, 6, 8, 0);
      end else if (test_name == "reenable") begin
        // Enable is cleared in frame 5 and set again in frame 6, so frame 7 gives the reference.
        // Carrier 3's change was pending at the clear and must never apply.
        disable_frame = 5;
        add_change(4, 3, 1, 4, 9);
        plan_fill(3, 9, FRAMES - 1, 4);
        plan_fill(0, 8, FRAMES - 1, 3);
        add_change(7, 0, 1, 3, 8);
        add_change(7, 1, 1, 4, 8);
        add_change(7, 5, 1, 3, 9);
      end else if (test_name == "hold") begin
        // The source holds the stream for two and a half frames, as a debug stop would
        hold_frame = 5;
      end else if (test_name != "late_enable") begin
        $display("ERROR: unknown test %s", test_name);
        $fatal(1);
      end
    end
  endtask

  // Generate channelizer samples for this tick. With a lead of one tick a beat can be
  // accepted in the cycle in which the count equals its own tick.
  always @(posedge clk) begin
    longint unsigned tick;
    longint unsigned since;
    int frame;
    int offset;
    int k;
    tick = BASE_TICK + cycle + channel_lead;
    if (rst_n && tick >= frame_tick(0)) begin
      since  = tick - frame_tick(0);
      frame  = int'(since / frame_period);
      offset = int'(since % frame_period);
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        k = channel_rate(c, frame);
        if (k != 0 && offset % (1 << k) == 0) begin
          channel.push_back('{carrier: 3'(c), data: 24'($urandom), marker: (offset == 0),
                            number: 16'(FIRST_NUMBER + frame), due: tick + channel_delay});
        end
      end
    end
  end

  // Accept beats, outputs and events at the clock edge
  always @(posedge clk) begin
    beat_taken <= tvalid && tready;
    if (rst_n) begin
      if (tvalid && tready) begin
        beat_t beat;
        beat.carrier = tid;
        beat.data = tdata;
        beat.marker = tuser[0];
        beat.number = tuser[16:1];
        beat.due = force_beat ? BASE_TICK + cycle : channel[0].due;
        model_beat(beat, cycle);
        if (!force_beat) void'(channel.pop_front());
      end
      if (frame_pulse && enable) begin
        if (!model_ref_valid) begin
          model_ref_valid = 1;
          model_tref = sample_count;
          model_pulse_cycle = cycle;
        end else begin
          // A later pulse must fall on some frame start after the reference
          model_pulses++;
          if ((sample_count - model_tref) % frame_period != 0) mismatch_expected++;
        end
      end
      if (rate_valid && rate_ready) begin
        pending_t entry;
        entry.enable = rate.enable;
        entry.rate_k = rate.rate_k;
        entry.effective = rate.effective_time;
        model_pending[rate.carrier].push_back(entry);
        void'(rate_queue.pop_front());
      end
      if (out_valid && out_ready) begin
        expect_t want;
        if (expected.size() == 0) begin
          $display("ERROR: unexpected output carrier %0d stamp %08h", out_sample.carrier,
                   out_sample.stamp);
          errors++;
        end else begin
          want = expected.pop_front();
          if (want.carrier != out_sample.carrier || want.stamp != out_sample.stamp ||
              want.data != out_sample.sample) begin
            $display("ERROR: output %0d carrier %0d stamp %08h data %06h, expected %0d %08h %06h",
                     outputs, out_sample.carrier, out_sample.stamp, out_sample.sample,
                     want.carrier, want.stamp, want.data);
            errors++;
          end
          if (cycle - want.accepted < min_latency) min_latency = cycle - want.accepted;
        end
        outputs++;
      end
      if (sample_dropped) dropped_seen++;
      if (frame_mismatch) mismatch_seen++;
      if (idle && out_valid) begin
        $display("ERROR: idle at cycle %0d with a sample waiting for the pool", cycle);
        errors++;
      end
      if (idle_from != 0 && cycle >= idle_from) begin
        idle_cycles_checked++;
        if (!idle) not_idle_cycles++;
      end
    end
    cycle <= cycle + 1;
  end

  // Drive inputs away from the clock edge
  always @(negedge clk) begin
    longint unsigned tick;
    longint shift;
    tick = BASE_TICK + cycle;
    sample_count <= tick;
    frame_pulse  <= 1'b0;
    for (int f = 0; f < FRAMES; f++) begin
      shift = 0;
      for (int s = 0; s < 2; s++) if (shifted_pulse_frame[s] == f) shift = shifted_pulse_ticks[s];
      if (tick == frame_tick(f) + shift && f != missing_pulse_frame) frame_pulse <= 1'b1;
      if (f == extra_pulse_frame && tick == frame_tick(f) + frame_period / 2) frame_pulse <= 1'b1;
    end
    if (!tvalid || beat_taken) begin
      if (force_beat) begin
        tvalid <= 1'b1;
        tid <= 3'd3;
        tdata <= 24'h5a5a5a;
        tuser <= '0;
      end else if (!quiet && channel.size() > 0 && channel[0].due <= tick &&
                   ($urandom % 100) >= stall_percent) begin
        tvalid <= 1'b1;
        tid <= channel[0].carrier;
        tdata <= channel[0].data;
        tuser <= {channel[0].number, channel[0].marker};
      end else begin
        tvalid <= 1'b0;
      end
    end
    out_ready <= !pool_hold && ($urandom % 100) >= busy_percent;
    if (rate_queue.size() > 0) begin
      rate_valid <= 1'b1;
      rate.carrier <= rate_queue[0].carrier;
      rate.enable <= rate_queue[0].enable;
      rate.rate_k <= 3'(rate_queue[0].rate_k);
      rate.effective_time <= frame_tick(rate_queue[0].effective_frame);
    end else begin
      rate_valid <= 1'b0;
    end
  end

  // Wait for every expected sample, and give up on the ones that never come
  task automatic wait_drained(string label);
    int waited = 0;
    while (expected.size() != 0 && waited < DRAIN_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    if (expected.size() != 0) begin
      $display("ERROR: %s: %0d expected samples missing, first carrier %0d stamp %08h", label,
               expected.size(), expected[0].carrier, expected[0].stamp);
      errors++;
      expected.delete();
    end
  endtask

  // Compare stream times once the pipeline has drained
  task automatic check_quiet(string label);
    quiet = 1'b1;
    repeat (QUIET_CYCLES) @(posedge clk);
    wait_drained(label);
    repeat (4) @(posedge clk);
    if (!idle) begin
      $display("ERROR: %s: ingest not idle after drain", label);
      errors++;
    end
    if (time_valid !== model_newest_valid) begin
      $display("ERROR: %s: time_valid %0b, expected %0b", label, time_valid, model_newest_valid);
      errors++;
    end
    if (anchored !== model_first_done) begin
      $display("ERROR: %s: anchored %0b, expected %0b", label, anchored, model_first_done);
      errors++;
    end
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (model_newest_valid && stream_time[c] != model_stream_time(c)) begin
        $display("ERROR: %s: stream time of carrier %0d is %016h, expected %016h", label, c,
                 stream_time[c], model_stream_time(c));
        errors++;
      end
    end
    if (model_ref_valid && frame_reference != model_tref) begin
      $display("ERROR: %s: frame reference %016h, expected %016h", label, frame_reference,
               model_tref);
      errors++;
    end
    $display("%s: %0d outputs, %0d drops, stream times checked", label, outputs, dropped_seen);
    @(negedge clk);
    quiet = 1'b0;
  endtask

  // Queue the rate changes due to be sent in this frame
  task automatic send_changes(int frame);
    foreach (changes[i]) begin
      if (changes[i].send_frame == frame) rate_queue.push_back(changes[i]);
    end
  endtask

  // Watchdog
  initial begin
    wait (test_name.len() != 0);
    repeat ((FRAMES + 4) * frame_period + 20000) @(posedge clk);
    $display("ERROR: watchdog expired");
    $fatal(1);
  end

  // Sequence
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "rate_change";
    void'($value$plusargs("period=%d", frame_period));
    void'($value$plusargs("delay=%d", channel_delay));
    void'($value$plusargs("lead=%d", channel_lead));
    $display("pbd_ingest_tb: test %s, frame period %0d, channel delay %0d, lead %0d", test_name,
             frame_period, channel_delay, channel_lead);
    configure();
    model_reset();
    repeat (5) @(posedge clk);
    if (tready !== 1'b0 || rate_ready !== 1'b0) begin
      $display("ERROR: ready high in reset");
      errors++;
    end
    @(negedge clk);
    rst_n = 1'b1;
    repeat (10) @(posedge clk);
    @(negedge clk);
    if (enable_never) begin
      idle_from = cycle + 4;
      $display("enable left clear, idle checked from cycle %0d", idle_from);
    end else begin
      enable = 1'b1;
    end

    for (int f = 0; f < FRAMES; f++) begin
      while (BASE_TICK + cycle < frame_tick(f) + 150) @(posedge clk);
      $display("frame %0d at cycle %0d: %0d outputs, %0d drops, %0d queued", f, cycle, outputs,
               dropped_seen, channel.size());
      if (f == reset_frame) begin
        // Reset in mid-traffic, then offer a beat in the first cycle after reset
        @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(posedge clk);
        if (tready !== 1'b0 || rate_ready !== 1'b0) begin
          $display("ERROR: ready high in reset");
          errors++;
        end
        model_reset();
        channel.delete();
        rate_queue.delete();
        outputs = 0;
        dropped_seen = 0;
        model_drops = 0;
        mismatch_seen = 0;
        mismatch_expected = 0;
        @(negedge clk);
        rst_n = 1'b1;
        force_beat = 1'b1;
        tvalid <= 1'b1;
        tid <= 3'd3;
        tdata <= 24'h5a5a5a;
        tuser <= '0;
        // Offer the first rate change in the same cycle
        rate_queue.push_back('{0, 3'd0, 1'b1, 2, 6});
        rate_valid <= 1'b1;
        rate.carrier <= 3'd0;
        rate.enable <= 1'b1;
        rate.rate_k <= 3'd2;
        rate.effective_time <= frame_tick(6);
        do @(posedge clk); while (!tready);
        @(negedge clk);
        force_beat = 1'b0;
        $display("reset done, first beat offered in the first cycle after reset and accepted");
        continue;
      end
      if (f == clear_frame) begin
        // Clear enable with the stream running. Samples kept before the clear still leave in
        // order, and the few still ahead of the rate decision may be dropped instead.
        expect_t before_clear[$];
        int lost;
        @(negedge clk);
        enable = 1'b0;
        before_clear = expected;
        model_reset();
        expected = before_clear;
        rate_queue.delete();
        idle_from = cycle + IDLE_BOUND;
        repeat (IDLE_BOUND) @(posedge clk);
        lost = expected.size();
        if (lost > IN_FLIGHT_MAX) begin
          $display("ERROR: %0d samples accepted before the clear were not passed on", lost);
          errors++;
        end
        expected.delete();
        model_drops += lost;
        $display("enable cleared at cycle %0d with the stream running, %0d in flight dropped",
                 cycle - IDLE_BOUND, lost);
      end
      if (f == disable_frame) begin
        // Drain, clear enable and wait for idle while the stream is quiet
        quiet = 1'b1;
        repeat (QUIET_CYCLES) @(posedge clk);
        wait_drained("disable");
        @(negedge clk);
        enable = 1'b0;
        model_reset();
        rate_queue.delete();
        repeat (4) @(posedge clk);
        while (!idle) @(posedge clk);
        if (time_valid !== 1'b0 || frame_reference !== '0) begin
          $display("ERROR: time valid %0b, frame reference %016h with enable clear", time_valid,
                   frame_reference);
          errors++;
        end
        $display("enable cleared at cycle %0d, ingest idle", cycle);
        @(negedge clk);
        channel.delete();
        quiet = 1'b0;
      end
      if (disable_frame >= 0 && f == disable_frame + 1) begin
        // Enable again in mid-frame, with the stream running
        while (BASE_TICK + cycle < frame_tick(f) + frame_period / 2) @(posedge clk);
        @(negedge clk);
        enable = 1'b1;
        $display("enable set again at cycle %0d", cycle);
      end
      if (f == held_frame) begin
        // Fill the output queue, let the pipeline settle into it, then clear enable
        expect_t before_clear[$];
        pool_hold = 1'b1;
        repeat (200) @(posedge clk);
        quiet = 1'b1;
        repeat (QUIET_CYCLES) @(posedge clk);
        @(negedge clk);
        enable = 1'b0;
        before_clear = expected;
        model_reset();
        expected = before_clear;
        rate_queue.delete();
        repeat (4) @(posedge clk);
        @(negedge clk);
        quiet = 1'b0;
        $display("enable cleared at cycle %0d with %0d kept samples held, tready %0b", cycle,
                 expected.size(), tready);
      end
      if (held_frame >= 0 && f == held_frame + 1) begin
        while (BASE_TICK + cycle < frame_tick(f) + frame_period / 2) @(posedge clk);
        @(negedge clk);
        enable = 1'b1;
        $display("enable set again at cycle %0d, pool port still held", cycle);
      end
      if (held_frame >= 0 && f == held_frame + 3) begin
        while (BASE_TICK + cycle < frame_tick(f) + frame_period / 2) @(posedge clk);
        @(negedge clk);
        pool_hold = 1'b0;
        $display("pool port released at cycle %0d, %0d samples waiting at the source", cycle,
                 channel.size());
      end
      send_changes(f);
      if (f == hold_frame) begin
        quiet = 1'b1;
        repeat (frame_period * 5 / 2) @(posedge clk);
        @(negedge clk);
        quiet = 1'b0;
        $display("stream held for %0d cycles, %0d samples waiting", frame_period * 5 / 2,
                 channel.size());
      end
      if (f % 4 == 3) check_quiet($sformatf("frame %0d", f));
    end

    check_quiet("end");
    if (model_drops != dropped_seen) begin
      $display("ERROR: %0d drop pulses, expected %0d", dropped_seen, model_drops);
      errors++;
    end
    if (mismatch_seen != mismatch_expected) begin
      $display("ERROR: %0d frame mismatches, expected %0d", mismatch_seen, mismatch_expected);
      errors++;
    end
    if (outputs == 0 && !enable_never) begin
      $display("ERROR: no samples ingested");
      errors++;
    end
    if (idle_from != 0) begin
      $display("idle checked in %0d cycles from cycle %0d, low in %0d", idle_cycles_checked,
               idle_from, not_idle_cycles);
      if (idle_cycles_checked < 4 * frame_period || not_idle_cycles != 0) begin
        $display("ERROR: ingest not idle with every carrier disabled");
        errors++;
      end
    end
    $display(
        "summary: %0d samples stamped, %0d dropped, %0d mismatches (expected %0d), latency %0d cycles",
        outputs, dropped_seen, mismatch_seen, mismatch_expected, min_latency);
    if (errors != 0) begin
      $display("ERROR: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
