// Ingest unit testbench

module pbd_ingest_tb;
  import pbd_pkg::*;

  localparam longint unsigned BASE_TICK = 64'h0000_0001_FFFF_C000;
  localparam longint unsigned FIRST_FRAME_CYCLE = 100;
  localparam int FIRST_NUMBER = 65530;
  localparam int DEFAULT_FRAMES = 14;
  localparam int LONG_DISABLE_FRAMES = 65600;
  localparam int SILENT_FRAMES = 33000;
  localparam int RENUMBER_STEP = 1000;
  localparam int GAP_CYCLES = 64;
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
    longint unsigned offered;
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

  // An enable clear and the next set, with what happens while the bit is clear
  typedef enum {
    CLEAR_ONLY,
    CLEAR_GAP,
    CLEAR_PERIOD,
    CLEAR_RESET,
    CLEAR_HOLD
  } clear_action_e;

  typedef struct {
    int frame;
    int clear_offset;
    int set_frame;
    int set_offset;
    clear_action_e action;
    bit at_first_marker;
  } clear_event_t;

  // Clock, reset and DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable = 1'b0;

  logic tvalid = 1'b0;
  logic tready;
  logic [23:0] tdata = '0;
  logic [2:0] tid = '0;
  logic [16:0] tuser = '0;
  logic port_idle = 1'b1;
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
      .i_port_idle         (port_idle),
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
  int hold_cycles;
  int held_frame;
  int disable_frame;
  int clear_frame;
  bit enable_never;
  int extra_pulse_frame;
  int missing_pulse_frame;
  int shifted_pulse_frame[2];
  int shifted_pulse_ticks[2];
  int check_every;
  int renumber_frame;
  int period_change_frame;
  int new_period;
  int timeline_shift_frame;
  int timeline_shift_ticks;
  bit idle_edges;
  change_t changes[$];
  clear_event_t clear_events[$];
  int frames;
  int rate_plan[NUM_CARRIERS][];

  // Frame timeline: the starts seen by the instance (pulses and effective times), the starts
  // and numbers of the channelizer's frames, and the pulse ticks in order
  longint unsigned system_start[];
  longint unsigned channel_start[];
  int frame_number[];
  longint unsigned pulse_ticks[$];

  // Channelizer and driver state
  longint unsigned cycle = 0;
  beat_t channel[$];
  change_t rate_queue[$];
  bit quiet = 1'b0;
  bit force_beat = 1'b0;
  bit pool_hold = 1'b0;
  bit beat_taken = 1'b0;
  longint unsigned silent_until = 0;
  int generated_frame = 0;
  int next_pulse = 0;
  int errors = 0;
  int outputs = 0;
  int dropped_seen = 0;
  int mismatch_seen = 0;
  int mismatch_expected = 0;
  longint unsigned min_latency = 64'hFFFF_FFFF;
  longint unsigned idle_from = 0;
  longint unsigned set_cycle = 0;
  int outputs_at_set = 0;
  longint unsigned idle_cycle = 0;
  longint unsigned placed_cycle = 0;
  int idle_edges_driven = 0;
  int not_idle_cycles = 0;
  int idle_cycles_checked = 0;

  // Reference model state
  bit model_ref_valid;
  longint unsigned model_pulse_cycle;
  longint unsigned model_tref;
  bit model_placed;
  bit model_numbered;
  longint unsigned model_grid_tref;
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
    return system_start[frame];
  endfunction

  function automatic int period_of(int frame);
    return int'(system_start[frame+1] - system_start[frame]);
  endfunction

  // Drop the frame numbering, as after reset
  function automatic void model_drop_numbering(string reason);
    if (model_numbered) $display("model: frame numbering dropped at cycle %0d, %s", cycle, reason);
    model_numbered = 0;
    model_newest_valid = 0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      model_seen[c]  = 0;
      model_index[c] = 0;
    end
  endfunction

  // Clear the enable: the reference, the carriers and the pending changes go, and the
  // numbering stays. Every carrier's own last marker is forgotten, so that its next marker
  // is unwrapped against the newest marker of any carrier.
  function automatic void model_clear_enable();
    model_ref_valid = 0;
    model_placed = 0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      model_seen[c] = 0;
      model_enabled[c] = 0;
      model_k[c] = 2;
      model_has_sample[c] = 0;
      model_pending[c].delete();
    end
  endfunction

  function automatic void model_reset();
    model_clear_enable();
    model_drop_numbering("reset");
    model_pulses = 0;
    expected.delete();
  endfunction

  // The numbering can be dropped while the enable is clear, and after the bit is set again
  // until the first marker after the reference
  function automatic bit model_keeping();
    return model_numbered && !(enable && model_placed);
  endfunction

  // Model one accepted beat from the rules of the time base
  function automatic void model_beat(beat_t beat, longint unsigned accept_cycle);
    int c = beat.carrier;
    bit after_reference;
    bit has_marker;
    bit keep;
    longint unsigned stamp;
    after_reference = model_ref_valid && accept_cycle > model_pulse_cycle;
    if (beat.marker && (after_reference || model_numbered)) begin
      longint u;
      longint unsigned start;
      if (!model_numbered) begin
        // Without a kept numbering the first marker belongs to the latest frame start at or
        // before the tick in which the channelizer first offers it, however long it waited in
        // the channelizer's own queue
        longint since_ref = longint'(beat.offered) - longint'(model_tref);
        longint frames_since = since_ref >= 0 ? since_ref / frame_period :
            -((frame_period - 1 - since_ref) / frame_period);
        u = beat.number;
        model_uref = u - frames_since;
        model_grid_tref = model_tref;
        model_numbered = 1;
      end else begin
        longint  base_u = model_seen[c] ? model_u[c] : model_newest_u;
        shortint step = shortint'(beat.number - base_u[15:0]);
        u = base_u + longint'(step);
      end
      if (after_reference && !model_placed) begin
        model_placed = 1;
        placed_cycle = accept_cycle;
      end
      model_seen[c] = 1;
      model_u[c] = u;
      start = model_grid_tref + longint'(u - model_uref) * frame_period;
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
    has_marker = after_reference && model_seen[c];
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
    if (frame < 0 || frame >= frames) return 0;
    return rate_plan[c][frame];
  endfunction

  // Configure the tests
  task automatic plan_fill(int c, int from_frame, int to_frame, int k);
    for (int f = from_frame; f <= to_frame && f < frames; f++) rate_plan[c][f] = k;
  endtask

  task automatic add_change(int send_frame, int c, bit en, int k, int effective_frame);
    changes.push_back('{send_frame, 3'(c), en, k, effective_frame});
  endtask

  // Carriers 0 to 3 at k = 2 fill every cycle and are enabled from frame 1
  task automatic plan_full_rate();
    for (int c = 0; c < 4; c++) begin
      plan_fill(c, 0, frames - 1, 2);
      add_change(0, c, 1, 2, 1);
    end
    stall_percent = 0;
    busy_percent  = 0;
  endtask

  // Enable carriers 0 to 3 again after a new reference
  task automatic add_full_rate_changes(int send_frame, int effective_frame);
    for (int c = 0; c < 4; c++) add_change(send_frame, c, 1, 2, effective_frame);
  endtask

  task automatic add_clear(int frame, int clear_offset, int set_frame, int set_offset,
                           clear_action_e action, bit at_first_marker = 1'b0);
    clear_events.push_back('{frame, clear_offset, set_frame, set_offset, action, at_first_marker});
  endtask

  // Hold the port for two frames and 500 cycles while anchored, then clear the enable in a
  // later frame and set it again half a frame on, so that the next pulse is the reference
  task automatic plan_kept_clear(int hold_at, int clear_at);
    hold_frame  = hold_at;
    hold_cycles = 2 * frame_period + 500;
    add_clear(clear_at, 150, clear_at, frame_period / 2, CLEAR_ONLY);
    add_full_rate_changes(clear_at + 2, clear_at + 3);
  endtask

  task automatic configure();
    frames = DEFAULT_FRAMES;
    if (test_name == "keep_queue") frames = 13;
    else if (test_name == "keep_gap") frames = 19;
    else if (test_name == "keep_reset") frames = 20;
    else if (test_name == "keep_period") frames = 21;
    else if (test_name == "keep_off_grid") frames = 18;
    else if (test_name == "keep_unplaced") frames = 15;
    else if (test_name == "keep_long") frames = LONG_DISABLE_FRAMES + 26;
    else if (test_name == "keep_silent") frames = SILENT_FRAMES + 14;
    else if (test_name == "keep_first_marker") frames = 10;
    else if (test_name == "keep_idle_edges") frames = 13;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      rate_plan[c] = new[frames];
      for (int f = 0; f < frames; f++) rate_plan[c][f] = 0;
    end
    stall_percent = 3;
    busy_percent = 5;
    reset_frame = -1;
    hold_frame = -1;
    hold_cycles = frame_period * 5 / 2;
    held_frame = -1;
    disable_frame = -1;
    clear_frame = -1;
    enable_never = 0;
    extra_pulse_frame = -1;
    missing_pulse_frame = -1;
    shifted_pulse_frame = '{-1, -1};
    shifted_pulse_ticks = '{0, 0};
    check_every = 4;
    renumber_frame = -1;
    period_change_frame = -1;
    new_period = frame_period;
    timeline_shift_frame = -1;
    timeline_shift_ticks = 0;
    idle_edges = 0;
    if (test_name == "rate_change") begin
      // Four carriers fill every cycle at k=2, then all move to k=3 and carrier 4 joins
      for (int c = 0; c < 4; c++) begin
        plan_fill(c, 0, 9, 2);
        plan_fill(c, 10, frames - 1, 3);
        add_change(0, c, 1, 2, 1);
        add_change(8, c, 1, 3, 10);
      end
      plan_fill(4, 10, frames - 1, 3);
      add_change(8, 4, 1, 3, 10);
    end else if (test_name == "idle_disabled" || test_name == "idle_clear") begin
      // Carriers 0 to 3 fill every cycle at k=2
      for (int c = 0; c < 4; c++) plan_fill(c, 0, frames - 1, 2);
      if (test_name == "idle_disabled") begin
        enable_never = 1;
      end else begin
        for (int c = 0; c < 4; c++) add_change(0, c, 1, 2, 1);
        clear_frame = 6;
      end
    end else if (test_name == "keep_queue") begin
      // The queue left by a hold stays across the clear, and so does the numbering
      plan_full_rate();
      plan_kept_clear(2, 5);
    end else if (test_name == "keep_gap") begin
      // As keep_queue, then a second clear in which the channelizer drops its queue, pauses
      // and starts a new numbering, so the next first marker is placed by its cycle
      plan_full_rate();
      plan_kept_clear(2, 5);
      add_clear(12, 150, 12, frame_period / 2, CLEAR_GAP);
      renumber_frame = 13;
      add_full_rate_changes(14, 15);
    end else if (test_name == "keep_reset") begin
      // As keep_queue, then a reset while the enable is clear. The queue survives the reset,
      // so the next first marker is placed by its cycle, whole frames late.
      plan_full_rate();
      plan_kept_clear(2, 5);
      add_clear(12, 150, 12, frame_period / 2, CLEAR_RESET);
      add_full_rate_changes(14, 17);
    end else if (test_name == "keep_period") begin
      // FRAME_PERIOD is halved while the enable is clear, and the next reference falls on a
      // frame start of the old numbering. Then keep_queue at the new period.
      plan_full_rate();
      period_change_frame = 4;
      new_period = frame_period / 2;
      add_clear(2, 150, 5, new_period / 2, CLEAR_PERIOD);
      add_full_rate_changes(7, 8);
      hold_frame  = 9;
      hold_cycles = 2 * new_period + 500;
      add_clear(13, 150, 13, new_period / 2, CLEAR_ONLY);
      add_full_rate_changes(15, 16);
    end else if (test_name == "keep_off_grid") begin
      // From frame 4 on the pulses come 320 ticks ahead of the channelizer's frame starts, so
      // the reference after the first clear is off the kept frame starts. Then keep_queue.
      plan_full_rate();
      timeline_shift_frame = 4;
      timeline_shift_ticks = -320;
      add_clear(2, 150, 3, frame_period / 2, CLEAR_ONLY);
      add_full_rate_changes(5, 6);
      hold_frame  = 7;
      hold_cycles = 2 * frame_period + 500;
      add_clear(11, 150, 11, frame_period / 2, CLEAR_ONLY);
      add_full_rate_changes(13, 14);
    end else if (test_name == "keep_unplaced") begin
      // Markers come 1,000 ticks after their frame starts. The first clear falls before the
      // first marker after the reference, so there is nothing to keep. After keep_queue's hold
      // and clear, a second clear falls between the reference and the first marker after it,
      // and the numbering is still kept.
      plan_full_rate();
      channel_delay = 1000;
      add_clear(0, 500, 0, 1500, CLEAR_ONLY);
      add_full_rate_changes(1, 2);
      hold_frame  = 3;
      hold_cycles = 2 * frame_period + 500;
      add_clear(6, 150, 6, frame_period / 2, CLEAR_ONLY);
      add_clear(7, 300, 7, 1000, CLEAR_ONLY);
      add_full_rate_changes(9, 10);
    end else if (test_name == "keep_long") begin
      // The enable stays clear for more than 65,536 frames with the queue kept, so the 16-bit
      // numbers wrap and only markers followed all along name the right frames
      plan_full_rate();
      hold_frame  = 2;
      hold_cycles = 2 * frame_period + 500;
      add_clear(12, 64, 12 + LONG_DISABLE_FRAMES, 64, CLEAR_ONLY);
      add_full_rate_changes(LONG_DISABLE_FRAMES + 14, LONG_DISABLE_FRAMES + 16);
      check_every = 0;
    end else if (test_name == "keep_silent") begin
      // Carrier 3 falls silent after frame 3 and carrier 4 takes its share of the input for
      // 33,000 frames. The enable is cleared and set again with the numbering kept, and then
      // carrier 3 sends again, so its own last marker is more than 32,767 frames old.
      plan_full_rate();
      plan_fill(3, 4, SILENT_FRAMES + 7, 0);
      plan_fill(4, 4, SILENT_FRAMES + 7, 2);
      add_clear(SILENT_FRAMES + 4, 64, SILENT_FRAMES + 5, 64, CLEAR_ONLY);
      add_full_rate_changes(SILENT_FRAMES + 6, SILENT_FRAMES + 7);
      check_every = 0;
    end else if (test_name == "keep_first_marker") begin
      // Markers come 1,000 ticks after their frame starts. The enable is cleared in the cycle
      // after the first marker after the reference is taken, so that marker reaches the input
      // register with the enable low and still sets up the numbering. The input is then held
      // for two frames and 500 cycles with the bit clear, and the queue must not move the next
      // first marker.
      for (int c = 0; c < 4; c++) plan_fill(c, 0, frames - 1, 2);
      stall_percent = 0;
      busy_percent  = 0;
      channel_delay = 1000;
      hold_cycles   = 2 * frame_period + 500;
      add_clear(0, 0, 3, frame_period / 2, CLEAR_HOLD, 1'b1);
      add_full_rate_changes(5, 6);
    end else if (test_name == "keep_idle_edges") begin
      // keep_queue with the port left idle in the last cycle before the enable clear and in
      // the cycle after the first marker after the next reference is taken. Both lie outside
      // the window in which an idle cycle drops the numbering.
      plan_full_rate();
      plan_kept_clear(2, 5);
      idle_edges = 1;
    end else if (test_name == "held_reenable") begin
      // The pool port is held across an enable clear and the next reference, with kept samples
      // in the output queue, and released 1.5 frames after the reference
      plan_fill(0, 0, frames - 1, 2);
      plan_fill(1, 0, frames - 1, 4);
      plan_fill(5, 0, frames - 1, 3);
      add_change(0, 0, 1, 2, 1);
      add_change(0, 1, 1, 4, 1);
      add_change(1, 5, 1, 3, 2);
      add_change(8, 0, 1, 2, 9);
      add_change(8, 1, 1, 4, 10);
      add_change(9, 5, 1, 3, 10);
      held_frame = 4;
    end else if (test_name == "late_start") begin
      // The channelizer is silent for two frames after the reference, then starts
      plan_fill(0, 2, frames - 1, 2);
      plan_fill(1, 2, frames - 1, 4);
      plan_fill(2, 4, frames - 1, 7);
      add_change(0, 0, 1, 2, 2);
      add_change(0, 1, 1, 4, 3);
      add_change(1, 2, 1, 7, 5);
      stall_percent = 10;
      busy_percent  = 20;
    end else begin
      plan_fill(0, 0, frames - 1, 2);
      plan_fill(1, 0, frames - 1, 4);
      plan_fill(2, 0, frames - 1, 7);
      plan_fill(5, 0, frames - 1, 3);
      plan_fill(6, 0, frames - 1, 5);
      plan_fill(7, 4, frames - 1, 6);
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
        plan_fill(3, 9, frames - 1, 4);
        plan_fill(0, 8, frames - 1, 3);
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

  // Lay out the frame starts, the channelizer's frame numbers and the pulses
  task automatic build_timeline();
    longint unsigned tick = BASE_TICK + FIRST_FRAME_CYCLE;
    system_start  = new[frames + 1];
    channel_start = new[frames + 1];
    frame_number  = new[frames];
    for (int f = 0; f <= frames; f++) begin
      channel_start[f] = tick;
      system_start[f]  = tick;
      if (timeline_shift_frame >= 0 && f >= timeline_shift_frame) begin
        system_start[f] = tick + longint'(timeline_shift_ticks);
      end
      if (f < frames) begin
        frame_number[f] = FIRST_NUMBER + f;
        if (renumber_frame >= 0 && f >= renumber_frame) frame_number[f] += RENUMBER_STEP;
      end
      tick += (period_change_frame >= 0 && f >= period_change_frame) ? new_period : frame_period;
    end
    pulse_ticks.delete();
    for (int f = 0; f < frames; f++) begin
      longint shift = 0;
      for (int s = 0; s < 2; s++) if (shifted_pulse_frame[s] == f) shift = shifted_pulse_ticks[s];
      if (f != missing_pulse_frame) pulse_ticks.push_back(frame_tick(f) + shift);
      if (f == extra_pulse_frame) pulse_ticks.push_back(frame_tick(f) + period_of(f) / 2);
    end
    pulse_ticks.sort();
  endtask

  // Generate channelizer samples for this tick. With a lead of one tick a beat can be
  // accepted in the cycle in which the count equals its own tick.
  always @(posedge clk) begin
    longint unsigned tick;
    int offset;
    int k;
    tick = BASE_TICK + cycle + channel_lead;
    if (rst_n && frames > 0 && tick >= channel_start[0] && tick >= silent_until) begin
      while (generated_frame < frames && tick >= channel_start[generated_frame+1]) begin
        generated_frame++;
      end
      if (generated_frame < frames) begin
        offset = int'(tick - channel_start[generated_frame]);
        for (int c = 0; c < NUM_CARRIERS; c++) begin
          k = channel_rate(c, generated_frame);
          if (k != 0 && offset % (1 << k) == 0) begin
            channel.push_back('{carrier: 3'(c), data: 24'($urandom), marker: (offset == 0),
                              number: 16'(frame_number[generated_frame]),
                              due: tick + channel_delay, offered: 0});
          end
        end
      end
    end
  end

  // Accept beats, outputs and events at the clock edge. A pulse is modelled ahead of a beat
  // taken at the same edge, which belongs to the time before it.
  always @(posedge clk) begin
    beat_taken <= tvalid && tready;
    if (rst_n) begin
      if (port_idle && model_keeping()) model_drop_numbering("port idle");
      if (frame_pulse && enable) begin
        if (!model_ref_valid) begin
          model_ref_valid = 1;
          model_tref = sample_count;
          model_pulse_cycle = cycle;
          if (model_numbered && (sample_count - model_grid_tref) % frame_period != 0) begin
            model_drop_numbering("reference off the kept frame starts");
          end
        end else begin
          // A later pulse must fall on some frame start after the reference
          model_pulses++;
          if ((sample_count - model_tref) % frame_period != 0) mismatch_expected++;
        end
      end
      if (tvalid && tready) begin
        beat_t beat;
        beat.carrier = tid;
        beat.data = tdata;
        beat.marker = tuser[0];
        beat.number = tuser[16:1];
        beat.due = force_beat ? BASE_TICK + cycle : channel[0].due;
        beat.offered = force_beat ? BASE_TICK + cycle : channel[0].offered;
        model_beat(beat, cycle);
        if (!force_beat) void'(channel.pop_front());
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

  // Drive inputs away from the clock edge. The channelizer offers a beat at the port whenever
  // one is due, also while the testbench holds the input as a stop or the pool would, and
  // only a random stall, an empty queue or an idle cycle placed by the test leaves the port
  // idle.
  always @(negedge clk) begin
    longint unsigned tick;
    bit due_now;
    bit idle_now;
    tick = BASE_TICK + cycle;
    sample_count <= tick;
    while (next_pulse < pulse_ticks.size() && pulse_ticks[next_pulse] < tick) next_pulse++;
    frame_pulse <= next_pulse < pulse_ticks.size() && pulse_ticks[next_pulse] == tick;
    due_now = channel.size() > 0 && channel[0].due <= tick;
    idle_now = (idle_cycle != 0 && cycle == idle_cycle) ||
        (idle_edges && placed_cycle != 0 && cycle == placed_cycle + 1 && set_cycle != 0);
    if (!tvalid || beat_taken) begin
      if (idle_now && !force_beat) begin
        tvalid <= 1'b0;
        port_idle <= 1'b1;
        idle_edges_driven++;
        $display("port left idle in cycle %0d with %0d samples queued", cycle, channel.size());
      end else if (force_beat) begin
        tvalid <= 1'b1;
        tid <= 3'd3;
        tdata <= 24'h5a5a5a;
        tuser <= '0;
        port_idle <= 1'b0;
      end else if (!quiet && due_now && ($urandom % 100) >= stall_percent) begin
        tvalid <= 1'b1;
        tid <= channel[0].carrier;
        tdata <= channel[0].data;
        tuser <= {channel[0].number, channel[0].marker};
        if (channel[0].offered == 0) channel[0].offered = tick;
        port_idle <= 1'b0;
      end else begin
        tvalid <= 1'b0;
        port_idle <= !(quiet && due_now);
      end
    end else begin
      port_idle <= 1'b0;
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
    longint unsigned reference_wanted;
    quiet = 1'b1;
    repeat (QUIET_CYCLES) @(posedge clk);
    wait_drained(label);
    repeat (4) @(posedge clk);
    if (!idle) begin
      $display("ERROR: %s: ingest not idle after drain", label);
      errors++;
    end
    if (time_valid !== model_placed) begin
      $display("ERROR: %s: time_valid %0b, expected %0b", label, time_valid, model_placed);
      errors++;
    end
    if (anchored !== model_placed) begin
      $display("ERROR: %s: anchored %0b, expected %0b", label, anchored, model_placed);
      errors++;
    end
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (model_placed && stream_time[c] != model_stream_time(c)) begin
        $display("ERROR: %s: stream time of carrier %0d is %016h, expected %016h", label, c,
                 stream_time[c], model_stream_time(c));
        errors++;
      end
    end
    reference_wanted = model_ref_valid ? model_tref : 0;
    if (frame_reference != reference_wanted) begin
      $display("ERROR: %s: frame reference %016h, expected %016h", label, frame_reference,
               reference_wanted);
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

  // Clear the enable with the stream running, and set it again. Samples kept before the clear
  // still leave in order, and the few still ahead of the rate decision may be dropped instead.
  task automatic clear_and_set(clear_event_t clear);
    int lost;
    int waited = 0;
    if (clear.at_first_marker) begin
      wait (model_placed);
    end else begin
      while (BASE_TICK + cycle < frame_tick(clear.frame) + clear.clear_offset) @(posedge clk);
    end
    check_part_stamped();
    if (idle_edges) begin
      // Leave the port idle in the last cycle with the enable set
      @(negedge clk);
      idle_cycle = cycle + 1;
      @(negedge clk);
    end
    @(negedge clk);
    enable = 1'b0;
    model_clear_enable();
    rate_queue.delete();
    if (clear.at_first_marker) begin
      if (cycle != placed_cycle + 1) begin
        $display(
            "ERROR: enable cleared in cycle %0d, not in the cycle after the first marker (%0d)",
            cycle, placed_cycle);
        errors++;
      end else begin
        $display("enable cleared in cycle %0d, after the first marker taken in cycle %0d", cycle,
                 placed_cycle);
      end
    end
    repeat (IDLE_BOUND) @(posedge clk);
    lost = expected.size();
    if (lost > IN_FLIGHT_MAX) begin
      $display("ERROR: %0d samples accepted before the clear were not passed on", lost);
      errors++;
    end
    expected.delete();
    model_drops += lost;
    while (!idle && waited < DRAIN_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    if (!idle) begin
      $display("ERROR: ingest not idle %0d cycles after the clear", IDLE_BOUND + DRAIN_CYCLES);
      errors++;
    end
    $display("enable cleared at cycle %0d, idle, %0d in flight dropped, %0d samples queued",
             cycle - IDLE_BOUND - waited, lost, channel.size());

    if (clear.action == CLEAR_GAP) begin
      // The channelizer drops its queue and pauses, and starts a new numbering later
      @(negedge clk);
      channel.delete();
      silent_until = BASE_TICK + cycle + GAP_CYCLES;
      $display("channelizer queue dropped at cycle %0d, silent for %0d cycles", cycle, GAP_CYCLES);
    end else if (clear.action == CLEAR_PERIOD) begin
      @(negedge clk);
      frame_period = new_period;
      if (model_keeping()) model_drop_numbering("frame period written");
      $display("frame period set to %0d at cycle %0d", frame_period, cycle);
    end else if (clear.action == CLEAR_HOLD) begin
      // Hold the input with the bit clear, so that the channelizer builds a queue
      quiet = 1'b1;
      repeat (hold_cycles) @(posedge clk);
      @(negedge clk);
      quiet = 1'b0;
      $display("stream held for %0d cycles with the enable clear, %0d samples waiting",
               hold_cycles, channel.size());
    end else if (clear.action == CLEAR_RESET) begin
      // Reset with the channelizer's queue left in place
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(posedge clk);
      model_reset();
      rate_queue.delete();
      dropped_seen = 0;
      model_drops = 0;
      mismatch_seen = 0;
      mismatch_expected = 0;
      @(negedge clk);
      rst_n = 1'b1;
      $display("reset with the enable clear at cycle %0d, %0d samples queued", cycle,
               channel.size());
    end

    while (BASE_TICK + cycle < frame_tick(clear.set_frame) + clear.set_offset) @(posedge clk);
    @(negedge clk);
    enable = 1'b1;
    set_cycle = cycle;
    outputs_at_set = outputs;
    $display("enable set again at cycle %0d", cycle);
  endtask

  // Check that samples were stamped since the last enable set, unless no marker after the
  // reference has been taken since
  task automatic check_part_stamped();
    if (set_cycle != 0) begin
      $display("%0d samples stamped after the enable set at cycle %0d", outputs - outputs_at_set,
               set_cycle);
      if (outputs == outputs_at_set && model_placed) begin
        $display("ERROR: no sample stamped after the enable set at cycle %0d", set_cycle);
        errors++;
      end
    end
  endtask

  // Watchdog
  initial begin
    longint unsigned limit;
    wait (test_name.len() != 0 && system_start.size() != 0);
    limit = system_start[frames] - BASE_TICK + 4 * frame_period + hold_cycles + 20000;
    repeat (limit) @(posedge clk);
    $display("ERROR: watchdog expired");
    $fatal(1);
  end

  // Sequence
  initial begin
    int hook_offset;
    if (!$value$plusargs("test=%s", test_name)) test_name = "rate_change";
    void'($value$plusargs("period=%d", frame_period));
    void'($value$plusargs("delay=%d", channel_delay));
    void'($value$plusargs("lead=%d", channel_lead));
    configure();
    build_timeline();
    $display("pbd_ingest_tb: test %s, frame period %0d, channel delay %0d, lead %0d, %0d frames",
             test_name, frame_period, channel_delay, channel_lead, frames);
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

    for (int f = 0; f < frames; f++) begin
      hook_offset = period_of(f) >= 300 ? 150 : period_of(f) / 2;
      while (BASE_TICK + cycle < frame_tick(f) + hook_offset) @(posedge clk);
      if (frames <= 100 || f % 8192 == 0 || f >= frames - 24) begin
        $display("frame %0d at cycle %0d: %0d outputs, %0d drops, %0d queued", f, cycle, outputs,
                 dropped_seen, channel.size());
      end
      foreach (clear_events[i]) begin
        if (clear_events[i].frame == f) clear_and_set(clear_events[i]);
      end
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
        int lost;
        @(negedge clk);
        enable = 1'b0;
        model_clear_enable();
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
        model_clear_enable();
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
        pool_hold = 1'b1;
        repeat (200) @(posedge clk);
        quiet = 1'b1;
        repeat (QUIET_CYCLES) @(posedge clk);
        @(negedge clk);
        enable = 1'b0;
        model_clear_enable();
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
        repeat (hold_cycles) @(posedge clk);
        @(negedge clk);
        quiet = 1'b0;
        $display("stream held for %0d cycles, %0d samples waiting", hold_cycles, channel.size());
      end
      if (check_every > 0 && f % check_every == check_every - 1) begin
        check_quiet($sformatf("frame %0d", f));
      end
    end

    check_quiet("end");
    check_part_stamped();
    if (model_drops != dropped_seen) begin
      $display("ERROR: %0d drop pulses, expected %0d", dropped_seen, model_drops);
      errors++;
    end
    if (mismatch_seen != mismatch_expected) begin
      $display("ERROR: %0d frame mismatches, expected %0d", mismatch_seen, mismatch_expected);
      errors++;
    end
    if (idle_edges && idle_edges_driven != 2) begin
      $display("ERROR: %0d idle port cycles driven at the window edges, expected 2",
               idle_edges_driven);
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
