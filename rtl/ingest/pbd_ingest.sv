// Sample ingest and time stamping

module pbd_ingest
  import pbd_pkg::*;
#(
    parameter int OUTPUT_DEPTH = 16,
    parameter int MIN_PULSE_SPACING = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,
    input logic [31:0] i_frame_period,

    input  logic                      s_axis_sample_tvalid,
    output logic                      s_axis_sample_tready,
    input  logic [    2*SAMPLE_W-1:0] s_axis_sample_tdata,
    input  logic [     CARRIER_W-1:0] s_axis_sample_tid,
    input  logic [SAMPLE_TUSER_W-1:0] s_axis_sample_tuser,
    input  logic                      i_port_idle,

    input logic [TIME_W-1:0] i_sample_count,
    input logic              i_frame_pulse,

    input  logic         i_rate_valid,
    output logic         o_rate_ready,
    input  rate_change_t i_rate,

    output logic            o_sample_valid,
    input  logic            i_sample_ready,
    output stamped_sample_t o_sample,

    output time_t o_stream_time    [NUM_CARRIERS],
    output logic  o_time_valid,
    output time_t o_frame_reference,
    output logic  o_frame_mismatch,
    output logic  o_sample_dropped,
    output logic  o_idle,
    output logic  o_anchored,

    output logic [3:0] o_debug_carrier[NUM_CARRIERS],
    output logic [7:0] o_debug_state
);

  localparam int INDEX_W = 32;
  localparam int FRAME_W = 2 * FRAME_NUMBER_W;
  localparam int DELTA_W = FRAME_NUMBER_W + 1;
  localparam int OFFSET_W = INDEX_W + RATE_K_MAX + 1;
  localparam int COUNT_W = $clog2(OUTPUT_DEPTH + 1);
  localparam int PENDING = 2;

  typedef logic [FRAME_NUMBER_W-1:0] frame_number_t;
  typedef logic [FRAME_W-1:0] frame_index_t;

  typedef struct packed {
    logic enable;
    logic [2:0] rate_k;
    time_t effective_time;
  } pending_t;

  // Sample and marker state carried down the pipeline
  typedef struct packed {
    carrier_t carrier;
    sample_t data;
    logic counted;
    logic marker;
    logic newest;
    logic referenced;
    logic has_marker;
    logic [INDEX_W-1:0] index;
    frame_index_t frame;
  } stage_t;

  // Input stage
  logic accept;
  logic tready_r;
  logic in_valid_r;
  logic in_counted_r;
  logic drop_only_r;
  carrier_t in_carrier_r;
  sample_t in_data_r;
  logic in_marker_r;
  frame_number_t in_number_r;

  // Frame reference, running frame start and pulse check
  logic pulse_r;
  time_t count_r;
  logic reference_valid_r;
  time_t reference_r;
  logic grid_valid_r;
  time_t frame_now_r;
  time_t frame_next_r;
  logic next_carry_r;
  logic advanced_r;
  logic reach_low_r;
  logic hit_low_r;
  logic reach_high_r;
  logic hit_high_r;
  logic compare_valid_r;
  logic pulse_check_r;
  logic mismatch_r;

  // Frame numbering, per carrier and newest of all
  logic seen_r[NUM_CARRIERS];
  frame_index_t frame_r[NUM_CARRIERS];
  logic [INDEX_W-1:0] index_r[NUM_CARRIERS];
  logic newest_valid_r;
  frame_index_t newest_r;

  // Numbering kept across an enable clear, and the first marker after the reference
  logic numbering_valid_r;
  logic numbering_valid_nxt;
  logic numbering_clear;
  logic placed_r;

  // Anchor: newest resolved frame and its start
  logic anchor_fresh_r;
  frame_index_t anchor_frame_r;
  time_t anchor_start_r;

  // Carrier state at the apply stage
  logic enabled_r[NUM_CARRIERS];
  logic [2:0] rate_k_r[NUM_CARRIERS];
  time_t frame_start_r[NUM_CARRIERS];
  logic has_sample_r[NUM_CARRIERS];
  time_t stream_time_r[NUM_CARRIERS];
  logic time_valid_r;

  // Pending rate changes
  logic rate_held_r;
  rate_change_t rate_held_data_r;
  logic rate_ready_r;
  pending_t pending_r[NUM_CARRIERS][PENDING];
  logic [1:0] pending_count_r[NUM_CARRIERS];

  // Output buffer and occupancy
  logic [COUNT_W-1:0] occupancy_r;
  logic fifo_push;
  logic fifo_ready;
  logic fifo_pop;
  stamped_sample_t fifo_data;
  logic dropped_r;

  assign accept = s_axis_sample_tvalid && tready_r;
  assign s_axis_sample_tready = tready_r;

  // Register the input beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      in_counted_r <= !drop_only_r;
      in_carrier_r <= s_axis_sample_tid;
      in_data_r    <= s_axis_sample_tdata;
      in_marker_r  <= s_axis_sample_tuser[0];
      in_number_r  <= s_axis_sample_tuser[SAMPLE_TUSER_W-1:1];
    end
  end

  // Register the time inputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pulse_r <= 1'b0;
    end else begin
      pulse_r <= i_frame_pulse;
    end
  end

  always_ff @(posedge i_clk) begin
    count_r <= i_sample_count;
  end

  // Register the frame period, so the frame start multiplier starts at a flop
  logic [31:0] period_r;

  always_ff @(posedge i_clk) begin
    period_r <= i_frame_period;
  end

  // Find the first cycle of an enable clear
  logic enable_r;
  logic enable_fell;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
    end else begin
      enable_r <= i_enable;
    end
  end

  assign enable_fell = enable_r && !i_enable;

  // Capture the reference and keep the running frame start
  logic take_reference;
  logic grid_clear;
  logic [32:0] next_low_sum;
  logic [32:0] restart_low_sum;
  logic reached;
  time_t arrival_start;

  assign take_reference = i_enable && pulse_r && !reference_valid_r;
  assign grid_clear = !i_enable && !numbering_valid_nxt;

  // Add the period to both candidates, so that the enable only selects a sum
  assign next_low_sum = {1'b0, frame_next_r[31:0]} + {1'b0, period_r};
  assign restart_low_sum = {1'b0, count_r[31:0]} + {1'b0, period_r};

  assign reached = compare_valid_r && !advanced_r && (reach_high_r || (hit_high_r && reach_low_r));
  assign arrival_start = reached ? frame_next_r : frame_now_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      reference_valid_r <= 1'b0;
      reference_r       <= '0;
    end else if (take_reference) begin
      reference_valid_r <= 1'b1;
      reference_r       <= count_r;
    end
  end

  // The running frame starts outlive an enable clear while the numbering is kept. A reference
  // restarts them from its own count, which on a kept grid gives the same starts a cycle early,
  // so the stale compare of that cycle must not step them again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || grid_clear) begin
      grid_valid_r <= 1'b0;
      frame_now_r  <= '0;
      frame_next_r <= '0;
      next_carry_r <= 1'b0;
      advanced_r   <= 1'b0;
    end else begin
      advanced_r <= reached || take_reference;

      // Carry into the high half of the next frame start
      if (next_carry_r) begin
        frame_next_r[63:32] <= frame_next_r[63:32] + 1'b1;
        next_carry_r        <= 1'b0;
      end

      // Step to the next frame start
      if (reached) begin
        frame_now_r        <= frame_next_r;
        frame_next_r[31:0] <= next_low_sum[31:0];
        next_carry_r       <= next_low_sum[32];
      end

      // Restart from the reference
      if (take_reference) begin
        grid_valid_r <= 1'b1;
        frame_now_r  <= count_r;
        frame_next_r <= {count_r[63:32], restart_low_sum[31:0]};
        next_carry_r <= restart_low_sum[32];
      end
    end
  end

  // Compare the count with the next frame start in halves
  always_ff @(posedge i_clk) begin
    reach_low_r  <= count_r[31:0] >= frame_next_r[31:0];
    hit_low_r    <= count_r[31:0] == frame_next_r[31:0];
    reach_high_r <= count_r[63:32] > frame_next_r[63:32];
    hit_high_r   <= count_r[63:32] == frame_next_r[63:32];
  end

  // Qualify the compare once the next start is whole
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || grid_clear) begin
      compare_valid_r <= 1'b0;
    end else begin
      compare_valid_r <= grid_valid_r && !next_carry_r;
    end
  end

  // Check a later pulse against the next frame start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      pulse_check_r <= 1'b0;
      mismatch_r    <= 1'b0;
    end else begin
      pulse_check_r <= pulse_r && reference_valid_r;
      mismatch_r    <= pulse_check_r && !(compare_valid_r && hit_high_r && hit_low_r);
    end
  end

  // Keep the frame numbering across an enable clear. A marker in the input register was taken
  // by the port before the idle cycle that i_port_idle reports in the same cycle, so it still
  // counts as the first marker after the reference. A marker that reaches the input register in
  // the first cycle with i_enable low was taken before the clearing write completed, so it sets
  // up the numbering too, and the idle port cycle reported with it already counts.
  logic placing;
  logic on_grid;
  logic period_changed;
  logic numbering_lost;

  assign placing = in_valid_r && in_marker_r && reference_valid_r;
  assign on_grid = grid_valid_r && !next_carry_r && (count_r == frame_next_r);
  assign period_changed = i_frame_period != period_r;
  assign numbering_lost = i_port_idle || period_changed || (take_reference && !on_grid);
  assign numbering_valid_nxt = (i_enable && (placed_r || placing)) ||
      ((numbering_valid_r || placing) && !numbering_lost);
  assign numbering_clear = (numbering_valid_r || !i_enable) && !numbering_valid_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      numbering_valid_r <= 1'b0;
    end else begin
      numbering_valid_r <= numbering_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      placed_r <= 1'b0;
    end else if (placing) begin
      placed_r <= 1'b1;
    end
  end

  // Unwrap the frame number of a marker
  logic marker_ok;
  logic base_seen;
  frame_index_t base_frame;
  logic signed [FRAME_NUMBER_W-1:0] number_step;
  logic [FRAME_NUMBER_W-1:0] upper_step;
  frame_index_t marker_frame;
  logic signed [FRAME_NUMBER_W-1:0] newest_step;
  logic marker_is_newest;
  logic sample_has_marker;
  logic [INDEX_W-1:0] sample_index;

  assign marker_ok   = in_valid_r && in_marker_r && (reference_valid_r || numbering_valid_r);
  assign base_seen   = seen_r[in_carrier_r] || newest_valid_r;
  assign base_frame  = seen_r[in_carrier_r] ? frame_r[in_carrier_r] : newest_r;
  assign number_step = in_number_r - base_frame[FRAME_NUMBER_W-1:0];
  assign newest_step = in_number_r - newest_r[FRAME_NUMBER_W-1:0];

  always_comb begin
    upper_step = '0;
    if (!number_step[FRAME_NUMBER_W-1] && in_number_r < base_frame[FRAME_NUMBER_W-1:0]) begin
      upper_step = 1;
    end else if (number_step[FRAME_NUMBER_W-1] && in_number_r > base_frame[FRAME_NUMBER_W-1:0]) begin
      upper_step = '1;
    end
  end

  assign marker_frame = base_seen ?
      {base_frame[FRAME_W-1:FRAME_NUMBER_W] + upper_step, in_number_r} :
      {{FRAME_NUMBER_W{1'b0}}, in_number_r};
  assign marker_is_newest = !newest_valid_r || (newest_step > 0);
  assign sample_has_marker = reference_valid_r && (marker_ok || seen_r[in_carrier_r]);
  assign sample_index = marker_ok ? '0 : index_r[in_carrier_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || numbering_clear) begin
      newest_valid_r <= 1'b0;
      newest_r       <= '0;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        frame_r[c] <= '0;
        index_r[c] <= '0;
      end
    end else if (in_valid_r) begin
      index_r[in_carrier_r] <= sample_index + 1'b1;
      if (marker_ok) begin
        frame_r[in_carrier_r] <= marker_frame;
        if (marker_is_newest) begin
          newest_valid_r <= 1'b1;
          newest_r       <= marker_frame;
        end
      end
    end
  end

  // Forget every carrier's own marker at an enable clear, including one ingested in that cycle,
  // so that the next marker of each carrier unwraps against the newest marker. A carrier silent
  // for more than 32,767 frames would otherwise be placed 65,536 frames off.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || numbering_clear || enable_fell) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        seen_r[c] <= 1'b0;
      end
    end else if (in_valid_r && marker_ok) begin
      seen_r[in_carrier_r] <= 1'b1;
    end
  end

  // Stage 1 registers
  logic   p1_valid_r;
  stage_t p1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= in_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_r <= '{
        carrier: in_carrier_r,
        data: in_data_r,
        counted: in_counted_r,
        marker: marker_ok,
        newest: marker_ok && marker_is_newest && !numbering_clear,
        referenced: reference_valid_r,
        has_marker: sample_has_marker,
        index: sample_index,
        frame: marker_frame
    };
  end

  // Measure the marker against the anchor
  logic p2_valid_r;
  stage_t p2_r;
  frame_index_t p2_delta_r;
  time_t p2_base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= 1'b0;
    end else begin
      p2_valid_r <= p1_valid_r;
    end
  end

  // Clear the newest flag of markers in flight when the numbering is dropped, so that they
  // cannot move the next anchor
  always_ff @(posedge i_clk) begin
    p2_r        <= p1_r;
    p2_r.newest <= p1_r.newest && !numbering_clear;
    p2_delta_r  <= p1_r.frame - anchor_frame_r;
    p2_base_r   <= anchor_fresh_r ? arrival_start : anchor_start_r;
  end

  // Compute the frame start over five stages
  time_t p7_start;

  pbd_ingest_frame_start u_frame_start (
      .i_clk   (i_clk),
      .i_step  (p2_delta_r[DELTA_W-1:0]),
      .i_base  (p2_base_r),
      .i_period(period_r),
      .o_start (p7_start)
  );

  // Carry the sample alongside the multiplier
  localparam int CARRY_STAGES = 5;

  logic carry_valid_r[CARRY_STAGES];
  stage_t carry_r[CARRY_STAGES];
  stage_t carry_out;
  logic carry_out_valid;

  assign carry_out = carry_r[CARRY_STAGES-1];
  assign carry_out_valid = carry_valid_r[CARRY_STAGES-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < CARRY_STAGES; s++) begin
        carry_valid_r[s] <= 1'b0;
      end
    end else begin
      carry_valid_r[0] <= p2_valid_r;
      for (int s = 1; s < CARRY_STAGES; s++) begin
        carry_valid_r[s] <= carry_valid_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    carry_r[0]        <= p2_r;
    carry_r[0].newest <= p2_r.newest && !numbering_clear;
    for (int s = 1; s < CARRY_STAGES; s++) begin
      carry_r[s]        <= carry_r[s-1];
      carry_r[s].newest <= carry_r[s-1].newest && !numbering_clear;
    end
  end

  // Compare the frame start with the pending changes (stage 8)
  logic   p8_valid_r;
  stage_t p8_r;
  time_t  p8_start_r;
  logic [PENDING-1:0] p8_low_ge_r, p8_high_gt_r, p8_high_eq_r;
  logic [1:0] p8_count_r;
  pending_t p8_pending_r[PENDING];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p8_valid_r <= 1'b0;
    end else begin
      p8_valid_r <= carry_out_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    p8_r        <= carry_out;
    p8_r.newest <= carry_out.newest && !numbering_clear;
    p8_start_r  <= p7_start;
    p8_count_r  <= pending_count_r[carry_out.carrier];
    for (int e = 0; e < PENDING; e++) begin
      p8_pending_r[e] <= pending_r[carry_out.carrier][e];
      p8_low_ge_r[e]  <= p7_start[31:0] >= pending_r[carry_out.carrier][e].effective_time[31:0];
      p8_high_gt_r[e] <= p7_start[63:32] > pending_r[carry_out.carrier][e].effective_time[63:32];
      p8_high_eq_r[e] <= p7_start[63:32] == pending_r[carry_out.carrier][e].effective_time[63:32];
    end
  end

  // Apply due changes and decide the sample (stage 9)
  logic [PENDING-1:0] due;
  logic apply;
  logic applied_enable;
  logic [2:0] applied_rate_k;
  logic [1:0] pop_count;
  logic apply_enable;
  logic [2:0] apply_rate_k;
  time_t apply_start;
  logic keep;
  logic disable_now;

  always_comb begin
    for (int e = 0; e < PENDING; e++) begin
      due[e] = p8_r.marker && (p8_count_r > 2'(e)) &&
          (p8_high_gt_r[e] || (p8_high_eq_r[e] && p8_low_ge_r[e]));
    end
    apply = due[0];
    applied_enable = due[1] ? p8_pending_r[1].enable : p8_pending_r[0].enable;
    applied_rate_k = due[1] ? p8_pending_r[1].rate_k : p8_pending_r[0].rate_k;
    pop_count = due[1] ? 2'd2 : (due[0] ? 2'd1 : 2'd0);
    apply_enable = apply ? applied_enable : enabled_r[p8_r.carrier];
    apply_rate_k = apply ? applied_rate_k : rate_k_r[p8_r.carrier];
    apply_start = p8_r.marker ? p8_start_r : frame_start_r[p8_r.carrier];
    keep = p8_valid_r && p8_r.counted && p8_r.has_marker && apply_enable;
    disable_now = p8_valid_r && apply && !applied_enable;
  end

  // Move a held rate change into its carrier's queue
  logic rate_blocked  [NUM_CARRIERS];
  logic rate_move;
  logic rate_held_nxt;

  assign rate_held_nxt = (i_rate_valid && rate_ready_r) || (rate_held_r && !rate_move);

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      rate_blocked[c] = (carry_out_valid && carry_out.marker && carry_out.carrier == carrier_t'(c)) ||
          (p8_valid_r && p8_r.marker && p8_r.carrier == carrier_t'(c));
    end
    rate_move = rate_held_r && !rate_blocked[rate_held_data_r.carrier] &&
        pending_count_r[rate_held_data_r.carrier] < 2'(PENDING);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rate_held_r  <= 1'b0;
      rate_ready_r <= 1'b0;
    end else begin
      rate_held_r  <= rate_held_nxt;
      rate_ready_r <= !rate_held_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rate_valid && rate_ready_r) begin
      rate_held_data_r <= i_rate;
    end
  end

  assign o_rate_ready = rate_ready_r;

  // Update the pending queues and carrier state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        pending_count_r[c] <= '0;
        enabled_r[c]       <= 1'b0;
        rate_k_r[c]        <= 3'(RATE_K_MIN);
        frame_start_r[c]   <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        logic [1:0] count;
        count = pending_count_r[c];
        if (p8_valid_r && p8_r.carrier == carrier_t'(c) && pop_count != 2'd0) begin
          if (pop_count == 2'd2) begin
            count = '0;
          end else begin
            pending_r[c][0] <= pending_r[c][1];
            count = count - 1'b1;
          end
        end
        if (rate_move && rate_held_data_r.carrier == carrier_t'(c)) begin
          pending_r[c][count[0]].enable <= rate_held_data_r.enable;
          pending_r[c][count[0]].rate_k <= rate_held_data_r.rate_k;
          pending_r[c][count[0]].effective_time <= rate_held_data_r.effective_time;
          count = count + 1'b1;
        end
        pending_count_r[c] <= count;
      end

      if (p8_valid_r && p8_r.marker) begin
        frame_start_r[p8_r.carrier] <= p8_start_r;
        if (apply) begin
          enabled_r[p8_r.carrier] <= applied_enable;
          rate_k_r[p8_r.carrier]  <= applied_rate_k;
        end
      end
    end
  end

  // Track the anchor from resolved newest markers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || numbering_clear) begin
      anchor_fresh_r <= 1'b0;
      anchor_frame_r <= '0;
      anchor_start_r <= '0;
    end else begin
      anchor_fresh_r <= marker_ok && !numbering_valid_r;
      if (marker_ok && !numbering_valid_r) begin
        anchor_frame_r <= marker_frame;
      end else if (p8_valid_r && p8_r.newest) begin
        anchor_frame_r <= p8_r.frame;
        anchor_start_r <= p8_start_r;
      end

      // Start the first marker's frame where it arrived, a cycle later
      if (anchor_fresh_r) begin
        anchor_start_r <= arrival_start;
      end
    end
  end

  // Validate stream times at the first marker after the reference, which with a kept
  // numbering need not be the newest
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      time_valid_r <= 1'b0;
    end else if (p8_valid_r && p8_r.marker && p8_r.referenced) begin
      time_valid_r <= 1'b1;
    end
  end

  // Form the stamp offset (stage 9 registers)
  logic p9_valid_r;
  logic p9_keep_r;
  logic p9_disable_r;
  carrier_t p9_carrier_r;
  sample_t p9_data_r;
  logic [OFFSET_W-1:0] p9_offset_r;
  time_t p9_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p9_valid_r   <= 1'b0;
      p9_keep_r    <= 1'b0;
      p9_disable_r <= 1'b0;
      dropped_r    <= 1'b0;
    end else begin
      p9_valid_r   <= p8_valid_r;
      p9_keep_r    <= keep;
      p9_disable_r <= disable_now;
      dropped_r    <= p8_valid_r && !keep;
    end
  end

  always_ff @(posedge i_clk) begin
    p9_carrier_r <= p8_r.carrier;
    p9_data_r    <= p8_r.data;
    p9_offset_r  <= OFFSET_W'(p8_r.index) << apply_rate_k;
    p9_start_r   <= apply_start;
  end

  // Add the offset in two halves (stages 10 and 11)
  logic p10_keep_r;
  logic p10_disable_r;
  carrier_t p10_carrier_r;
  sample_t p10_data_r;
  logic [32:0] p10_low_r;
  logic [31:0] p10_start_high_r;
  logic [OFFSET_W-33:0] p10_offset_high_r;
  logic p11_keep_r;
  logic p11_disable_r;
  carrier_t p11_carrier_r;
  sample_t p11_data_r;
  time_t p11_stamp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p10_keep_r    <= 1'b0;
      p10_disable_r <= 1'b0;
      p11_keep_r    <= 1'b0;
      p11_disable_r <= 1'b0;
    end else begin
      p10_keep_r    <= p9_valid_r && p9_keep_r;
      p10_disable_r <= p9_valid_r && p9_disable_r;
      p11_keep_r    <= p10_keep_r;
      p11_disable_r <= p10_disable_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p10_carrier_r      <= p9_carrier_r;
    p10_data_r         <= p9_data_r;
    p10_low_r          <= {1'b0, p9_start_r[31:0]} + {1'b0, p9_offset_r[31:0]};
    p10_start_high_r   <= p9_start_r[63:32];
    p10_offset_high_r  <= p9_offset_r[OFFSET_W-1:32];
    p11_carrier_r      <= p10_carrier_r;
    p11_data_r         <= p10_data_r;
    p11_stamp_r[31:0]  <= p10_low_r[31:0];
    p11_stamp_r[63:32] <= p10_start_high_r + 32'(p10_offset_high_r) + 32'(p10_low_r[32]);
  end

  // Update the stream times
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        has_sample_r[c]  <= 1'b0;
        stream_time_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (p11_keep_r && p11_carrier_r == carrier_t'(c)) begin
          has_sample_r[c]  <= 1'b1;
          stream_time_r[c] <= p11_stamp_r;
        end else if (p11_disable_r && p11_carrier_r == carrier_t'(c)) begin
          has_sample_r[c]  <= 1'b0;
          stream_time_r[c] <= anchor_start_r;
        end else if (!has_sample_r[c]) begin
          stream_time_r[c] <= anchor_start_r;
        end
      end
    end
  end

  // Buffer the output and keep the input credit
  stamped_sample_t fifo_input;
  logic [COUNT_W-1:0] fifo_count;

  assign fifo_push = p11_keep_r;
  assign fifo_input.carrier = p11_carrier_r;
  assign fifo_input.stamp = p11_stamp_r[STIME_W-1:0];
  assign fifo_input.sample = p11_data_r;
  assign fifo_pop = o_sample_valid && i_sample_ready;

  pbd_fifo #(
      .WIDTH($bits(stamped_sample_t)),
      .DEPTH(OUTPUT_DEPTH)
  ) u_output_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(fifo_push),
      .o_ready(fifo_ready),
      .i_data (fifo_input),
      .o_valid(o_sample_valid),
      .i_ready(i_sample_ready),
      .o_data (fifo_data),
      .o_count(fifo_count)
  );

  assign o_sample = fifo_data;

  logic [COUNT_W-1:0] occupancy_nxt;

  always_comb begin
    occupancy_nxt = occupancy_r;
    if (accept && !drop_only_r) begin
      occupancy_nxt = occupancy_nxt + 1'b1;
    end
    if (fifo_pop) begin
      occupancy_nxt = occupancy_nxt - 1'b1;
    end
    if (p8_valid_r && p8_r.counted && !keep) begin
      occupancy_nxt = occupancy_nxt - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupancy_r <= '0;
    end else begin
      occupancy_r <= occupancy_nxt;
    end
  end

  // Drive the status outputs
  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      o_stream_time[c] = stream_time_r[c];
    end
  end

  assign o_time_valid = time_valid_r;
  assign o_frame_reference = reference_r;
  assign o_frame_mismatch = mismatch_r;
  assign o_sample_dropped = dropped_r;

  // Count the kept samples from stage 9 to the pool
  logic [COUNT_W-1:0] kept_r;
  logic [COUNT_W-1:0] kept_nxt;

  always_comb begin
    kept_nxt = kept_r;
    if (keep) begin
      kept_nxt = kept_nxt + 1'b1;
    end
    if (fifo_pop) begin
      kept_nxt = kept_nxt - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_r <= '0;
    end else begin
      kept_r <= kept_nxt;
    end
  end

  // Find whether any carrier can keep a sample
  logic schedule_clear;

  always_comb begin
    schedule_clear = !rate_held_r;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      schedule_clear &= !enabled_r[c] && (pending_count_r[c] == '0);
    end
  end

  // Take samples that will be dropped without counting them. The output queue can hold kept
  // samples behind a held pool port, and a full count must not hold the stream while the
  // time base waits for its first marker.
  logic drop_only_nxt;

  assign drop_only_nxt = (schedule_clear || !i_enable) && !(i_rate_valid && rate_ready_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_only_r <= 1'b0;
      tready_r    <= 1'b0;
    end else begin
      drop_only_r <= drop_only_nxt;
      tready_r    <= occupancy_nxt < COUNT_W'(OUTPUT_DEPTH) || drop_only_nxt;
    end
  end

  // Leave out samples that will be dropped. With every carrier disabled the channelizer may
  // keep sending, and the ingest must still read idle.
  logic idle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b0;
    end else begin
      idle_r <= !rate_held_nxt && ((occupancy_nxt == '0) || (schedule_clear && (kept_nxt == '0)));
    end
  end

  assign o_idle = idle_r;
  assign o_anchored = placed_r;

  // Show the applied carrier rates
  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_debug_carrier
    assign o_debug_carrier[carrier] = {rate_k_r[carrier], enabled_r[carrier]};
  end

  // Pack the time and rate flags as the state byte
  assign o_debug_state = {
    3'd0, occupancy_r != '0, rate_held_r, placed_r, reference_valid_r, time_valid_r
  };

`ifndef SYNTHESIS
  logic [15:0] pulse_gap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pulse_gap_r <= '1;
    end else if (pulse_r) begin
      pulse_gap_r <= '0;
    end else if (pulse_gap_r != '1) begin
      pulse_gap_r <= pulse_gap_r + 1'b1;
    end
  end

  a_pulse_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pulse_r |-> pulse_gap_r >= 16'(MIN_PULSE_SPACING));

  a_occupancy_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupancy_r <= COUNT_W'(OUTPUT_DEPTH));

  a_occupancy_covers_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_count <= occupancy_r);

  a_kept_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    kept_r <= occupancy_r && fifo_count <= kept_r);

  a_running_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grid_valid_r |-> count_r - frame_now_r <= TIME_W'(period_r) + 1);

  a_reference_on_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reference_valid_r |-> grid_valid_r);

  a_placed_numbered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) placed_r |-> numbering_valid_r);

  a_numbering_on_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) numbering_valid_r |-> grid_valid_r);

  a_fresh_anchor_numbered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) anchor_fresh_r |-> numbering_valid_r);

  a_fresh_anchor_referenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    anchor_fresh_r |-> reference_valid_r || !enable_r);

  logic any_seen;

  always_comb begin
    any_seen = 1'b0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      any_seen |= seen_r[c];
    end
  end

  a_clear_forgets_carriers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enable_fell |=> !any_seen);

  a_kept_reference_on_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_reference && numbering_valid_r && numbering_valid_nxt |-> count_r == frame_next_r);

  a_idle_port_drops_numbering :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_enable && i_port_idle |=> !numbering_valid_r);

  // A change reaches the ingest at least 12 cycles ahead of its marker, and a sample reaches
  // stage 8 nine cycles after it is taken.
  a_uncounted_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p8_valid_r && !p8_r.counted |-> !(p8_r.has_marker && apply_enable));

  a_fifo_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> fifo_ready);

  a_frame_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p2_valid_r && p2_r.marker |->
      (p2_delta_r[FRAME_W-1:DELTA_W-1] == '0) || (p2_delta_r[FRAME_W-1:DELTA_W-1] == '1));

  a_rate_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_enable)
    i_rate_valid && rate_ready_r && time_valid_r |->
      i_rate.effective_time > stream_time_r[i_rate.carrier]);

  a_rate_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rate_valid && rate_ready_r && i_rate.enable |-> i_rate.rate_k >= 3'(RATE_K_MIN));

  a_rate_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rate_valid && !rate_ready_r |=> i_rate_valid && $stable(
      i_rate
  ))
  else $error("pbd_ingest: rate change withdrawn or changed before acceptance");

  a_input_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_axis_sample_tvalid && !tready_r |=> s_axis_sample_tvalid &&
      $stable(
      {s_axis_sample_tdata, s_axis_sample_tid, s_axis_sample_tuser}
  ))
  else $error("pbd_ingest: input beat withdrawn or changed before acceptance");

  a_sample_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sample_valid && !i_sample_ready |=> o_sample_valid && $stable(
      o_sample
  ));

  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !tready_r && !rate_ready_r);
`endif

endmodule
