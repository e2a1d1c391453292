// Chunk scheduler and per-burst flags

module pbd_symdp_sched
  import pbd_pkg::*;
  import pbd_symdp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Burst acceptance and initial state
    input logic i_burst_valid,
    // Only the layout and the end time of the burst matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input burst_t i_burst,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_init,
    input ctx_t i_init_ctx,
    input logic [15:0] i_init_start_sample,
    output logic o_init_busy,

    // Fixed need of a first chunk that ends its burst
    output logic        o_first_tail_valid,
    output ctx_t        o_first_tail_ctx,
    output logic [15:0] o_first_tail_need,

    // Pool fill and abort notices
    input logic                          i_fill,
    input pool_fill_t                    i_fill_data,
    input logic       [NUM_CONTEXTS-1:0] i_aborted,

    // LLR buffer ownership
    output logic       o_llr_request_valid,
    input  logic       i_llr_request_ready,
    output ctx_t       o_llr_request,
    input  logic       i_llr_grant_valid,
    // The buffer number belongs to rate recovery
    /* verilator lint_off UNUSEDSIGNAL */
    input  llr_grant_t i_llr_grant,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       i_chunk_done_valid,
    input  ctx_t       i_chunk_done,

    // Chunks saved by tracking and by the demapper
    input logic i_track_saved_valid,
    input ctx_t i_track_saved,
    input logic i_demap_saved_valid,
    input ctx_t i_demap_saved,

    // Dispatch of the earliest ready burst
    output logic o_pick_valid,
    output ctx_t o_pick,
    output logic o_pick_started,
    input  logic i_dispatch,

    // Running burst
    input  ctx_t        i_active_ctx,
    output logic [15:0] o_active_fill_count,
    output logic        o_active_fill_complete,
    output logic        o_active_abort,

    // Chunk end
    input logic        i_save,
    input ctx_t        i_save_ctx,
    input logic [15:0] i_save_need_count,
    input logic        i_save_burst_done,

    // Exact need of a last segment
    input logic        i_relief_valid,
    input ctx_t        i_relief_ctx,
    input logic [15:0] i_relief_need,

    // Aborted bursts ready to be closed
    output logic o_abort_valid,
    output ctx_t o_abort_ctx,
    output logic o_abort_llr,
    input  logic i_abort_taken,

    output logic o_any_owned
);

  localparam int LEVELS = CTX_W;

  typedef enum logic [1:0] {
    LLR_NONE,
    LLR_REQUESTED,
    LLR_GRANTED
  } llr_state_e;

  // Per-burst registers
  stime_t end_time_r[NUM_CONTEXTS];
  logic [15:0] need_symbol_r[NUM_CONTEXTS];
  logic [15:0] need_count_r[NUM_CONTEXTS];
  logic [15:0] fill_count_r[NUM_CONTEXTS];
  logic [NUM_CONTEXTS-1:0] fill_complete_r;
  logic [NUM_CONTEXTS-1:0] owned_r;
  logic [NUM_CONTEXTS-1:0] started_r;
  gen_t gen_r[NUM_CONTEXTS];
  gen_t fill_gen;
  logic fill_current;
  logic [NUM_CONTEXTS-1:0] in_flight_r;
  logic [NUM_CONTEXTS-1:0] two_periods_r;
  logic [NUM_CONTEXTS-1:0] uw_chunk_r;
  logic [NUM_CONTEXTS-1:0] uw_track_saved_r;
  logic [NUM_CONTEXTS-1:0] uw_demap_saved_r;
  logic [NUM_CONTEXTS-1:0] uw_track_saved;
  logic [NUM_CONTEXTS-1:0] uw_demap_saved;
  logic [NUM_CONTEXTS-1:0] abort_seen_r;
  llr_state_e llr_state_r[NUM_CONTEXTS];
  logic [NUM_CONTEXTS-1:0] ready;
  logic [NUM_CONTEXTS-1:0] ready_r;
  logic [NUM_CONTEXTS-1:0] request_candidate;
  logic [NUM_CONTEXTS-1:0] abort_candidate;
  logic request_any;
  ctx_t request_pick;
  logic request_send;
  logic abort_any;
  ctx_t abort_pick;
  logic [NUM_CONTEXTS-1:0] abort_clear;

  // Acceptance pipeline
  logic [1:0] accept_r;
  ctx_t accept_ctx_r[2];
  logic [8:0] accept_data_r;
  logic [13:0] accept_rest_r;
  logic [8:0] accept_pitch_r;
  logic [3:0] accept_pilots_r;
  logic [15:0] accept_fixed_r;
  logic [15:0] accept_first_r;
  logic [15:0] accept_second_r;
  logic accept_last_r;
  logic accept_two_r;
  logic [NUM_CONTEXTS-1:0] first_last_r;

  // Init pipeline
  logic init_stage_r;
  ctx_t init_ctx_r;
  logic [16:0] init_sum_r;

  // Request and abort selection
  logic request_valid_r;
  ctx_t request_r;
  logic [NUM_CONTEXTS-1:0] request_candidate_r;
  logic request_changed;
  logic [$clog2(LEVELS+1)-1:0] request_settle_r;
  logic abort_valid_r;
  ctx_t abort_ctx_r;
  logic abort_llr_r;

  // Earliest ready chunk
  logic pick_valid;
  ctx_t pick_ctx;

  // Earliest burst waiting for a buffer
  logic request_root_valid;
  ctx_t request_root_ctx;

  // Take a fill notice only for the burst that the context holds now
  assign fill_gen = (i_burst_valid && i_burst.ctx == i_fill_data.ctx) ? i_burst.gen :
      gen_r[i_fill_data.ctx];
  assign fill_current = i_fill && i_fill_data.gen == fill_gen;

  // A burst is ready when it owns a buffer, has no chunk in flight and its next period has arrived
  always_comb begin
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      ready[c] = owned_r[c] && (llr_state_r[c] == LLR_GRANTED) && !in_flight_r[c] && !abort_seen_r[c]
          && (fill_complete_r[c] || fill_count_r[c] >= need_count_r[c]);
      request_candidate[c] = owned_r[c] && (llr_state_r[c] == LLR_NONE) && !abort_seen_r[c];
      abort_candidate[c] = owned_r[c] && abort_seen_r[c] && !in_flight_r[c]
          && (llr_state_r[c] != LLR_REQUESTED);
    end
  end

  assign abort_clear = i_burst_valid ? NUM_CONTEXTS'(1) << i_burst.ctx : '0;

  // Find the lowest aborted candidate
  always_comb begin
    abort_any  = 1'b0;
    abort_pick = '0;
    for (int c = NUM_CONTEXTS - 1; c >= 0; c--) begin
      if (abort_candidate[c]) begin
        abort_any  = 1'b1;
        abort_pick = CTX_W'(c);
      end
    end
  end

  // Take the earliest end time among bursts that wait for a buffer, lower context on a tie
  pbd_symdp_earliest u_request_earliest (
      .i_clk  (i_clk),
      .i_valid(request_candidate),
      .i_time (end_time_r),
      .o_valid(request_root_valid),
      .o_ctx  (request_root_ctx)
  );

  // Use the root only once it has seen the waiting set of this cycle. An older root can still
  // name the burst just requested, or miss a burst that began waiting with an earlier end time.
  assign request_changed = request_candidate != request_candidate_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_candidate_r <= '0;
      request_settle_r    <= ($bits(request_settle_r))'(LEVELS);
    end else begin
      request_candidate_r <= request_candidate;
      if (request_changed) begin
        request_settle_r <= ($bits(request_settle_r))'(LEVELS);
      end else if (request_settle_r != '0) begin
        request_settle_r <= request_settle_r - 1'b1;
      end
    end
  end

  assign request_pick = request_root_ctx;
  assign request_any  = request_root_valid && !request_changed && request_settle_r == '0;
  assign request_send = !request_valid_r && request_any;

  // Take the earliest end time among ready chunks, lower context on a tie
  pbd_symdp_earliest u_pick_earliest (
      .i_clk  (i_clk),
      .i_valid(ready),
      .i_time (end_time_r),
      .o_valid(pick_valid),
      .o_ctx  (pick_ctx)
  );

  assign o_pick = pick_ctx;
  assign o_pick_valid = pick_valid && ready_r[pick_ctx] && !abort_seen_r[pick_ctx];
  assign o_pick_started = started_r[pick_ctx];

  // Work out at acceptance where the first chunk ends. It waits for the closing block of the
  // second period, or for the end of the first when that is the only one. A burst of two periods
  // reads its UW alone in the first chunk, which waits only for the first period.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_r <= '0;
    end else begin
      accept_r <= {accept_r[0], i_burst_valid};
    end
    accept_ctx_r[0] <= i_burst.ctx;
    accept_ctx_r[1] <= accept_ctx_r[0];
    accept_data_r   <= (i_burst.data_symbols > 14'(i_burst.pilot_pitch)) ? i_burst.pilot_pitch : 9'(i_burst.data_symbols);
    accept_rest_r   <= (i_burst.data_symbols > 14'(i_burst.pilot_pitch)) ?
        i_burst.data_symbols - 14'(i_burst.pilot_pitch) : '0;
    accept_pitch_r <= i_burst.pilot_pitch;
    accept_pilots_r <= i_burst.pilot_length;
    accept_fixed_r <= 16'(i_burst.uw_length) + 16'(i_burst.pilot_length) - 16'd1;
    accept_first_r <= 16'(accept_data_r) + accept_fixed_r;
    if (accept_rest_r > 14'(accept_pitch_r)) begin
      accept_second_r <= 16'(accept_pitch_r) + 16'(accept_pilots_r);
    end else begin
      accept_second_r <= '0;
    end

    // Mark a first chunk that ends the burst, and a burst of two periods
    accept_last_r <= accept_rest_r == '0;
    accept_two_r  <= (accept_rest_r != '0) && (accept_rest_r <= 14'(accept_pitch_r));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_last_r  <= '0;
      two_periods_r <= '0;
    end else if (accept_r[1]) begin
      first_last_r[accept_ctx_r[1]]  <= accept_last_r;
      two_periods_r[accept_ctx_r[1]] <= accept_two_r;
    end
  end

  // Work out the samples the first chunk needs once the start sample is known
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_stage_r <= 1'b0;
    end else begin
      init_stage_r <= i_init;
    end
    init_ctx_r <= i_init_ctx;
    init_sum_r <= 17'(i_init_start_sample) + {need_symbol_r[i_init_ctx], 1'b0};
  end

  assign o_init_busy = init_stage_r;

  assign o_first_tail_valid = init_stage_r && first_last_r[init_ctx_r];
  assign o_first_tail_ctx = init_ctx_r;
  assign o_first_tail_need = 16'(init_sum_r + 17'(NEED_MARGIN));

  // Collect both ends of a UW chunk
  always_comb begin
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      uw_track_saved[c] = uw_track_saved_r[c]
          || (i_track_saved_valid && i_track_saved == CTX_W'(c) && uw_chunk_r[c]);
      uw_demap_saved[c] = uw_demap_saved_r[c]
          || (i_demap_saved_valid && i_demap_saved == CTX_W'(c) && uw_chunk_r[c]);
    end
  end

  // Keep the per-burst registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        end_time_r[c]    <= '0;
        need_symbol_r[c] <= '0;
        need_count_r[c]  <= '0;
        fill_count_r[c]  <= '0;
        gen_r[c]         <= '0;
        llr_state_r[c]   <= LLR_NONE;
      end
      fill_complete_r  <= '0;
      owned_r          <= '0;
      started_r        <= '0;
      in_flight_r      <= '0;
      uw_chunk_r       <= '0;
      uw_track_saved_r <= '0;
      uw_demap_saved_r <= '0;
      abort_seen_r     <= '0;
      ready_r          <= '0;
      request_valid_r  <= 1'b0;
      abort_valid_r    <= 1'b0;
    end else begin
      ready_r <= ready;
      if (i_burst_valid) begin
        end_time_r[i_burst.ctx]      <= i_burst.end_time;
        gen_r[i_burst.ctx]           <= i_burst.gen;
        fill_count_r[i_burst.ctx]    <= '0;
        fill_complete_r[i_burst.ctx] <= 1'b0;
        owned_r[i_burst.ctx]         <= 1'b0;
        started_r[i_burst.ctx]       <= 1'b0;
        llr_state_r[i_burst.ctx]     <= LLR_NONE;
      end
      if (accept_r[1]) begin
        need_symbol_r[accept_ctx_r[1]] <= accept_first_r + accept_second_r;
      end
      if (fill_current) begin
        fill_count_r[i_fill_data.ctx] <= i_fill_data.samples;
        fill_complete_r[i_fill_data.ctx] <= i_fill_data.complete;
      end
      if (init_stage_r) begin
        need_count_r[init_ctx_r] <= 16'(init_sum_r + 17'(NEED_MARGIN));
        owned_r[init_ctx_r]      <= 1'b1;
      end

      // Latch aborts of owned bursts and forget them when the context takes a new burst
      abort_seen_r <= (abort_seen_r | (i_aborted & owned_r)) & ~abort_clear;

      // Send the waiting burst that ends first and hold it until rate recovery takes it
      if (request_valid_r && i_llr_request_ready) begin
        request_valid_r <= 1'b0;
      end else if (request_send) begin
        request_valid_r           <= 1'b1;
        request_r                 <= request_pick;
        llr_state_r[request_pick] <= LLR_REQUESTED;
      end
      if (i_llr_grant_valid) begin
        llr_state_r[i_llr_grant.ctx] <= LLR_GRANTED;
      end

      // Mark chunks in flight until rate recovery has them. The UW chunk of a burst of two
      // periods has no data symbol and never reaches rate recovery. Its UW symbols can still
      // be in tracking or on their way to the demapper when tracking has saved its look-ahead
      // block, and the demapper can save the UW before tracking has taken that block, so the
      // chunk ends once both have saved it.
      if (i_chunk_done_valid) begin
        in_flight_r[i_chunk_done] <= 1'b0;
      end
      uw_track_saved_r <= uw_track_saved;
      uw_demap_saved_r <= uw_demap_saved;
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (uw_track_saved[c] && uw_demap_saved[c]) begin
          in_flight_r[c]      <= 1'b0;
          uw_chunk_r[c]       <= 1'b0;
          uw_track_saved_r[c] <= 1'b0;
          uw_demap_saved_r[c] <= 1'b0;
        end
      end
      if (i_dispatch) begin
        in_flight_r[o_pick]      <= 1'b1;
        started_r[o_pick]        <= 1'b1;
        uw_chunk_r[o_pick]       <= two_periods_r[o_pick] && !started_r[o_pick];
        uw_track_saved_r[o_pick] <= 1'b0;
        uw_demap_saved_r[o_pick] <= 1'b0;
      end
      if (i_relief_valid) begin
        need_count_r[i_relief_ctx] <= i_relief_need;
      end
      if (i_save) begin
        need_count_r[i_save_ctx] <= i_save_need_count;
        if (i_save_burst_done) begin
          owned_r[i_save_ctx] <= 1'b0;
        end
      end

      // Offer one aborted burst at a time
      // Hold an offer until it is taken or withdrawn, because the datapath captures the context
      // when it takes the offer and the pick would move to a lower context aborted meanwhile.
      if (i_abort_taken) begin
        owned_r[abort_ctx_r] <= 1'b0;
        abort_valid_r        <= 1'b0;
      end else if (!o_abort_valid) begin
        abort_valid_r <= abort_any;
        abort_ctx_r   <= abort_pick;
        abort_llr_r   <= llr_state_r[abort_pick] == LLR_GRANTED;
      end
    end
  end

  // Show the running burst
  always_ff @(posedge i_clk) begin
    o_active_fill_count    <= fill_count_r[i_active_ctx];
    o_active_fill_complete <= fill_complete_r[i_active_ctx];
    o_active_abort         <= abort_seen_r[i_active_ctx] || i_aborted[i_active_ctx];
  end

  assign o_llr_request_valid = request_valid_r;
  assign o_llr_request       = request_r;
  // Drop an offer whose burst was saved as finished in the meantime, because its abort is moot
  assign o_abort_valid       = abort_valid_r && owned_r[abort_ctx_r];
  assign o_abort_ctx         = abort_ctx_r;
  assign o_abort_llr         = abort_llr_r;
  assign o_any_owned         = owned_r != '0;

`ifndef SYNTHESIS
  // A chunk goes out only for a burst with a buffer and no chunk in flight
  a_dispatch_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dispatch |-> owned_r[o_pick] && !in_flight_r[o_pick] && (llr_state_r[o_pick] == LLR_GRANTED)
        && !abort_seen_r[o_pick]);

  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_llr_request_valid && !i_llr_request_ready |=> o_llr_request_valid && $stable(
      o_llr_request
  ));

  a_grant_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_llr_grant_valid |-> llr_state_r[i_llr_grant.ctx] == LLR_REQUESTED);

  // A request names the waiting burst that ends first, the lower context on a tie
  logic request_passed_over;

  always_comb begin
    request_passed_over = 1'b0;
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      logic signed [STIME_W-1:0] lead;
      lead = end_time_r[c] - end_time_r[request_pick];
      if (request_candidate[c] && (lead < 0 || (lead == 0 && CTX_W'(c) < request_pick))) begin
        request_passed_over = 1'b1;
      end
    end
  end

  a_request_earliest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    request_send |-> request_candidate[request_pick] && !request_passed_over);

  // Follow the carriers so that their bursts can be checked in sequence order
  carrier_t carrier_r[NUM_CONTEXTS];
  stime_t granted_end_r[NUM_CARRIERS];
  logic [NUM_CARRIERS-1:0] granted_r;
  carrier_t grant_carrier;
  logic signed [STIME_W-1:0] grant_lead;
  logic finish_passes_earlier;

  always_ff @(posedge i_clk) begin
    if (i_burst_valid) begin
      carrier_r[i_burst.ctx] <= i_burst.carrier;
    end
    if (!i_rst_n) begin
      granted_r <= '0;
    end else if (i_llr_grant_valid) begin
      granted_r[grant_carrier]     <= 1'b1;
      granted_end_r[grant_carrier] <= end_time_r[i_llr_grant.ctx];
    end
  end

  assign grant_carrier = carrier_r[i_llr_grant.ctx];
  assign grant_lead = end_time_r[i_llr_grant.ctx] - granted_end_r[grant_carrier];

  // Bursts of one carrier take their buffers in end-time order
  a_carrier_grant_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_llr_grant_valid && granted_r[grant_carrier] |-> grant_lead > 0);

  // No burst of a carrier finishes while an earlier one of that carrier is still owned
  always_comb begin
    finish_passes_earlier = 1'b0;
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      logic signed [STIME_W-1:0] lead;
      lead = end_time_r[c] - end_time_r[i_save_ctx];
      if (owned_r[c] && !abort_seen_r[c] && !i_aborted[c] && CTX_W'(c) != i_save_ctx
          && carrier_r[c] == carrier_r[i_save_ctx] && lead < 0) begin
        finish_passes_earlier = 1'b1;
      end
    end
  end

  a_carrier_finish_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_save && i_save_burst_done |-> !finish_passes_earlier);

  // A notice of an earlier burst of the context changes nothing
  logic stale_fill_r;
  ctx_t stale_ctx_r;
  logic [16:0] stale_before_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_fill_r <= 1'b0;
    end else begin
      stale_fill_r <= i_fill && !fill_current && !(i_burst_valid && i_burst.ctx == i_fill_data.ctx);
    end
    stale_ctx_r    <= i_fill_data.ctx;
    stale_before_r <= {fill_complete_r[i_fill_data.ctx], fill_count_r[i_fill_data.ctx]};
  end

  a_stale_fill_ignored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stale_fill_r |-> {fill_complete_r[stale_ctx_r], fill_count_r[stale_ctx_r]} == stale_before_r);

  a_abort_offer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_abort_valid && !i_abort_taken |=> $stable(
      o_abort_ctx
  ) && $stable(
      o_abort_llr
  ));

  a_abort_taken_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort_taken |-> o_abort_valid);

  // An exact need only lowers the fixed bound, by up to two samples
  a_relief_lowers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_relief_valid && !i_save |-> i_relief_need <= need_count_r[i_relief_ctx]
        && 17'(i_relief_need) + 17'd2 >= 17'(need_count_r[i_relief_ctx]));

  a_chunk_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chunk_done_valid |-> in_flight_r[i_chunk_done] && !uw_chunk_r[i_chunk_done]);

  // Each end of a UW chunk comes once
  a_uw_track_saved_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_track_saved_valid && uw_chunk_r[i_track_saved] |-> !uw_track_saved_r[i_track_saved]);

  a_uw_demap_saved_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_demap_saved_valid && uw_chunk_r[i_demap_saved] |-> !uw_demap_saved_r[i_demap_saved]);
`endif

endmodule
