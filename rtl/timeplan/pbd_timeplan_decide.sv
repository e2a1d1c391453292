// Descriptor decisions and carrier rate schedule

module pbd_timeplan_decide
  import pbd_pkg::*;
  import pbd_timeplan_pkg::*;
#(
    parameter int CARRIERS = NUM_CARRIERS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    input logic  [31:0] i_setup_margin,
    input logic  [ 6:0] i_reference_low,
    input time_t        i_stream_time  [CARRIERS],

    input  logic     i_checked_valid,
    output logic     o_checked_ready,
    input  checked_t i_checked,

    output logic o_allocate,
    input  ctx_t i_next_context,
    input  gen_t i_next_gen,

    output logic                o_query_valid,
    output stime_t              o_query_end,
    output logic   [COST_W-1:0] o_query_cost,
    input  logic                i_query_done,
    input  logic                i_query_fits,

    output logic                o_burst_valid,
    output burst_t              o_burst,
    output logic   [COST_W-1:0] o_burst_cost,

    output logic         o_rate_valid,
    input  logic         i_rate_ready,
    output rate_change_t o_rate,

    output logic     o_outcome_valid,
    input  logic     i_outcome_ready,
    output outcome_t o_outcome,

    output logic o_retire,
    output logic o_idle,

    // A reduced build has fewer carriers and leaves the upper bits unused
    /* verilator lint_off UNUSEDSIGNAL */
    input carrier_t i_debug_carrier,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [5:0] o_debug_carrier,
    output logic [7:0] o_debug_state
);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SUM,
    ST_RATE,
    ST_SPAN_LOW,
    ST_SPAN_HIGH,
    ST_COMPARE,
    ST_COMBINE,
    ST_CAPACITY,
    ST_DECIDE
  } state_e;

  localparam int CARRIER_INDEX_W = (CARRIERS > 1) ? $clog2(CARRIERS) : 1;

  state_e state_r, state_nxt;

  // Carrier schedule
  rate_t base_rate_r[CARRIERS];
  pending_t pending_r[CARRIERS][PENDING_CHANGES];
  logic [PENDING_W-1:0] pending_count_r[CARRIERS];
  logic last_valid_r[CARRIERS];
  time_t last_end_r[CARRIERS];
  time_t last_edge_r[CARRIERS];
  logic [15:0] sequence_r[CARRIERS];

  // Carrier indexes, narrower than the carrier field in a reduced build
  logic [CARRIER_INDEX_W-1:0] checked_carrier;
  logic [CARRIER_INDEX_W-1:0] rec_carrier;
  logic [CARRIER_INDEX_W-1:0] debug_carrier;

  // Descriptor under decision and its carrier's state
  checked_t rec_r;
  time_t stream_r;
  logic [6:0] reference_low_r;
  rate_t cur_base_r;
  pending_t cur_pending_r[PENDING_CHANGES];
  logic [PENDING_W-1:0] cur_count_r;
  logic cur_last_valid_r;
  time_t cur_last_end_r;
  time_t cur_last_edge_r;

  // Derived times
  logic [31:0] margin_low_r;
  logic margin_carry_r;
  logic [31:0] far_low_r;
  logic far_carry_r;
  time_t margin_time_r;
  time_t far_time_r;
  compare_t at_partial_r[PENDING_CHANGES];
  compare_t retire_partial_r[PENDING_CHANGES];
  logic [6:0] grid_offset_r;
  logic [PENDING_CHANGES-1:0] retired_r;
  rate_t rate_r;
  time_t last_pending_time_r;
  logic [31:0] window_low_r;
  logic window_borrow_r;
  logic [31:0] end_low_r;
  logic end_carry_r;
  logic [31:0] edge_low_r;
  logic edge_carry_r;
  logic grid_ok_r;
  time_t window_r;
  time_t end_r;
  time_t edge_r;

  // Partial and final compares
  compare_t late_partial_r;
  compare_t far_partial_r;
  compare_t order_partial_r;
  compare_t region_partial_r;
  compare_t pending_order_partial_r;
  compare_t cross_low_partial_r[PENDING_CHANGES];
  compare_t cross_high_partial_r[PENDING_CHANGES];
  logic late_r;
  logic far_r;
  logic order_bad_r;
  logic region_bad_r;
  logic pending_order_bad_r;
  logic crossing_r;
  logic fits_r;

  // Output registers
  logic burst_valid_r;
  burst_t burst_r;
  logic [COST_W-1:0] burst_cost_r;
  logic rate_valid_r;
  rate_change_t rate_out_r;
  logic outcome_valid_r;
  outcome_t outcome_r;

  logic is_burst;
  logic outputs_free;
  logic deciding;
  status_e status;
  logic accept_burst;
  logic accept_rate;
  logic [PENDING_W-1:0] retired_count;
  logic [PENDING_W-1:0] kept_count;
  logic capacity_sent_r;
  logic query_done_r;

  assign checked_carrier = CARRIER_INDEX_W'(i_checked.carrier);
  assign rec_carrier = CARRIER_INDEX_W'(rec_r.carrier);
  assign debug_carrier = CARRIER_INDEX_W'(i_debug_carrier);

  assign is_burst = rec_r.kind == KIND_BURST;
  assign outputs_free = !outcome_valid_r && !rate_valid_r;
  assign deciding = state_r == ST_DECIDE && outputs_free;
  assign o_checked_ready = state_r == ST_IDLE;

  // Step through one descriptor
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: if (i_checked_valid) state_nxt = ST_SUM;
      ST_SUM: state_nxt = ST_RATE;
      ST_RATE: state_nxt = ST_SPAN_LOW;
      ST_SPAN_LOW: state_nxt = ST_SPAN_HIGH;
      ST_SPAN_HIGH: state_nxt = ST_COMPARE;
      ST_COMPARE: state_nxt = ST_COMBINE;
      ST_COMBINE: state_nxt = ST_CAPACITY;
      ST_CAPACITY: if (!is_burst || query_done_r) state_nxt = ST_DECIDE;
      ST_DECIDE: if (outputs_free) state_nxt = ST_IDLE;
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Latch the descriptor and its carrier
  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_checked_valid) begin
      rec_r <= i_checked;
      stream_r <= i_stream_time[checked_carrier];
      reference_low_r <= i_reference_low;
      cur_base_r <= base_rate_r[checked_carrier];
      cur_count_r <= pending_count_r[checked_carrier];
      cur_last_valid_r <= last_valid_r[checked_carrier];
      cur_last_end_r <= last_end_r[checked_carrier];
      cur_last_edge_r <= last_edge_r[checked_carrier];
      for (int entry = 0; entry < PENDING_CHANGES; entry++) begin
        cur_pending_r[entry] <= pending_r[checked_carrier][entry];
      end
    end
  end

  // Add the margins, start the pending compares
  always_ff @(posedge i_clk) begin
    if (state_r == ST_SUM) begin
      {margin_carry_r, margin_low_r} <= {1'b0, stream_r[31:0]} + {1'b0, i_setup_margin};
      {far_carry_r, far_low_r} <= {1'b0, stream_r[31:0]} + {1'b0, FAR_AHEAD_TICKS[31:0]};
      grid_offset_r <= rec_r.event_time[6:0] - reference_low_r;
      for (int entry = 0; entry < PENDING_CHANGES; entry++) begin
        at_partial_r[entry] <= compare_begin(rec_r.event_time, cur_pending_r[entry].effective_time);
        retire_partial_r[entry] <= compare_begin(stream_r, cur_pending_r[entry].effective_time);
      end
    end
  end

  // Find the rate in force and the retired changes
  always_ff @(posedge i_clk) begin
    if (state_r == ST_RATE) begin
      rate_t rate;
      margin_time_r <= {stream_r[63:32] + 32'(margin_carry_r), margin_low_r};
      far_time_r <= {stream_r[63:32] + FAR_AHEAD_TICKS[63:32] + 32'(far_carry_r), far_low_r};
      rate = cur_base_r;
      last_pending_time_r <= '0;
      for (int entry = 0; entry < PENDING_CHANGES; entry++) begin
        retired_r[entry] <= (PENDING_W'(entry) < cur_count_r) && !compare_less(
            retire_partial_r[entry]
        );
        if (PENDING_W'(entry) < cur_count_r) begin
          if (!compare_less(at_partial_r[entry])) rate = cur_pending_r[entry].rate;
          last_pending_time_r <= cur_pending_r[entry].effective_time;
        end
      end
      rate_r <= rate;
    end
  end

  // Add the region offsets, low halves
  always_ff @(posedge i_clk) begin
    if (state_r == ST_SPAN_LOW) begin
      logic [22:0] lead;
      logic [22:0] span;
      logic [22:0] edge_span;
      lead = 23'(WINDOW_LEAD_SAMPLES) << rate_r.rate_k;
      span = 23'(rec_r.end_span) << rate_r.rate_k;
      edge_span = 23'(rec_r.edge_span) << rate_r.rate_k;
      {window_borrow_r, window_low_r} <= {1'b0, rec_r.event_time[31:0]} - 33'(lead);
      {end_carry_r, end_low_r} <= {1'b0, rec_r.event_time[31:0]} + 33'(span);
      {edge_carry_r, edge_low_r} <= {1'b0, rec_r.event_time[31:0]} + 33'(edge_span);
      grid_ok_r <= (grid_offset_r & ((7'd1 << rate_r.rate_k) - 7'd1)) == '0;
    end
  end

  // Carry into the high halves
  always_ff @(posedge i_clk) begin
    if (state_r == ST_SPAN_HIGH) begin
      window_r <= {rec_r.event_time[63:32] - 32'(window_borrow_r), window_low_r};
      end_r <= {rec_r.event_time[63:32] + 32'(end_carry_r), end_low_r};
      edge_r <= {rec_r.event_time[63:32] + 32'(edge_carry_r), edge_low_r};
    end
  end

  // Compare the halves
  always_ff @(posedge i_clk) begin
    if (state_r == ST_COMPARE) begin
      late_partial_r <= compare_begin(margin_time_r, is_burst ? window_r : rec_r.event_time);
      far_partial_r <= compare_begin(far_time_r, rec_r.event_time);
      order_partial_r <= compare_begin(cur_last_end_r, rec_r.event_time);
      region_partial_r <= compare_begin(cur_last_edge_r, rec_r.event_time);
      pending_order_partial_r <= compare_begin(last_pending_time_r, rec_r.event_time);
      for (int entry = 0; entry < PENDING_CHANGES; entry++) begin
        cross_low_partial_r[entry]  <= compare_begin(window_r, cur_pending_r[entry].effective_time);
        cross_high_partial_r[entry] <= compare_begin(edge_r, cur_pending_r[entry].effective_time);
      end
    end
  end

  // Combine the halves
  always_ff @(posedge i_clk) begin
    if (state_r == ST_COMBINE) begin
      logic crossing;
      late_r <= !compare_less(late_partial_r);
      far_r <= compare_less(far_partial_r);
      order_bad_r <= cur_last_valid_r && !compare_less(order_partial_r);
      region_bad_r <= cur_last_valid_r && !compare_less(region_partial_r);
      pending_order_bad_r <= (cur_count_r != '0) && !compare_less(pending_order_partial_r);
      crossing = 1'b0;
      for (int entry = 0; entry < PENDING_CHANGES; entry++) begin
        if (PENDING_W'(entry) < cur_count_r && compare_less(
                cross_low_partial_r[entry]
            ) && !compare_less(
                cross_high_partial_r[entry]
            )) begin
          crossing = 1'b1;
        end
      end
      crossing_r <= crossing;
    end
  end

  // Run the capacity query beside the compares
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capacity_sent_r <= 1'b0;
      query_done_r <= 1'b0;
      fits_r <= 1'b0;
    end else begin
      if (state_r == ST_IDLE) begin
        capacity_sent_r <= 1'b0;
        query_done_r <= 1'b0;
      end else if (o_query_valid) begin
        capacity_sent_r <= 1'b1;
      end
      if (i_query_done && capacity_sent_r) begin
        query_done_r <= 1'b1;
        fits_r <= i_query_fits;
      end
    end
  end

  assign o_query_valid = state_r == ST_COMPARE && is_burst && !capacity_sent_r;
  assign o_query_end   = end_r[31:0];
  assign o_query_cost  = rec_r.cost;

  // Choose the outcome in check order
  always_comb begin
    retired_count = '0;
    for (int entry = 0; entry < PENDING_CHANGES; entry++) begin
      if (retired_r[entry]) retired_count = PENDING_W'(entry + 1);
    end
    kept_count = cur_count_r - retired_count;

    status = STATUS_CRC_PASS;
    accept_burst = 1'b0;
    accept_rate = 1'b0;
    case (rec_r.kind)
      KIND_BURST: begin
        if (!i_enable || rec_r.field_invalid || !rate_r.enable || !grid_ok_r || far_r) begin
          status = STATUS_INVALID;
        end else if (late_r) begin
          status = STATUS_LATE;
        end else if (order_bad_r || crossing_r) begin
          status = STATUS_OVERLAP;
        end else if (!fits_r) begin
          status = STATUS_OVER_CAPACITY;
        end else begin
          accept_burst = 1'b1;
        end
      end
      KIND_RATE: begin
        if (!i_enable || rec_r.field_invalid || far_r) begin
          status = STATUS_INVALID;
        end else if (late_r) begin
          status = STATUS_LATE;
        end else if (region_bad_r || pending_order_bad_r) begin
          status = STATUS_OVERLAP;
        end else if (32'(kept_count) >= PENDING_CHANGES) begin
          status = STATUS_OVER_CAPACITY;
        end else begin
          status = STATUS_RATE_ACK;
          accept_rate = 1'b1;
        end
      end
      default: status = STATUS_INVALID;
    endcase
  end

  assign o_allocate = deciding && accept_burst;

  // Update the carrier schedule
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int carrier = 0; carrier < CARRIERS; carrier++) begin
        base_rate_r[carrier] <= '0;
        pending_count_r[carrier] <= '0;
        last_valid_r[carrier] <= 1'b0;
        sequence_r[carrier] <= '0;
      end
    end else if (!i_enable) begin
      // Disable every carrier and drop its schedule, as the ingest does
      for (int carrier = 0; carrier < CARRIERS; carrier++) begin
        base_rate_r[carrier] <= '0;
        pending_count_r[carrier] <= '0;
        last_valid_r[carrier] <= 1'b0;
      end
    end else if (deciding && rec_r.kind != KIND_OTHER) begin
      pending_count_r[rec_carrier] <= kept_count + PENDING_W'(accept_rate);
      for (int entry = 0; entry < PENDING_CHANGES; entry++) begin
        if (retired_count == PENDING_W'(entry + 1)) begin
          base_rate_r[rec_carrier] <= cur_pending_r[entry].rate;
        end
      end
      if (accept_burst) begin
        last_valid_r[rec_carrier] <= 1'b1;
        sequence_r[rec_carrier]   <= sequence_r[rec_carrier] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (deciding && rec_r.kind != KIND_OTHER) begin
      for (int entry = 0; entry < PENDING_CHANGES; entry++) begin
        if (32'(entry) + 32'(retired_count) < PENDING_CHANGES) begin
          pending_r[rec_carrier][entry] <= cur_pending_r[32'(entry)+32'(retired_count)];
        end
        if (accept_rate && PENDING_W'(entry) == kept_count) begin
          pending_r[rec_carrier][entry].effective_time <= rec_r.event_time;
          pending_r[rec_carrier][entry].rate.enable <= rec_r.rate_enable;
          pending_r[rec_carrier][entry].rate.rate_k <= rec_r.rate_k;
        end
      end
      if (accept_burst) begin
        last_end_r[rec_carrier]  <= end_r;
        last_edge_r[rec_carrier] <= edge_r;
      end
    end
  end

  // Drive the outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_valid_r <= 1'b0;
      rate_valid_r <= 1'b0;
      outcome_valid_r <= 1'b0;
    end else begin
      burst_valid_r <= deciding && accept_burst;
      if (o_rate_valid && i_rate_ready) begin
        rate_valid_r <= 1'b0;
      end else if (deciding && accept_rate) begin
        rate_valid_r <= 1'b1;
      end
      if (o_outcome_valid && i_outcome_ready) begin
        outcome_valid_r <= 1'b0;
      end else if (deciding && !accept_burst) begin
        outcome_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (deciding && accept_burst) begin
      burst_r.ctx <= i_next_context;
      burst_r.carrier <= rec_r.carrier;
      burst_r.seq_number <= sequence_r[rec_carrier];
      burst_r.tag <= rec_r.tag;
      burst_r.desc_index <= rec_r.index;
      burst_r.rate_k <= rate_r.rate_k;
      burst_r.start_time <= rec_r.event_time[31:0];
      burst_r.window_start <= window_r[31:0];
      burst_r.end_time <= end_r[31:0];
      burst_r.sample_end <= edge_r[31:0];
      burst_r.sample_count <= rec_r.sample_count;
      burst_r.modulation <= rec_r.modulation;
      burst_r.rate_index <= rec_r.rate_index;
      burst_r.uw_index <= rec_r.uw_index;
      burst_r.uw_length <= rec_r.uw_length;
      burst_r.pilot_pitch <= rec_r.pilot_pitch;
      burst_r.pilot_length <= rec_r.pilot_length;
      burst_r.data_symbols <= rec_r.data_symbols;
      burst_r.pilot_blocks <= rec_r.pilot_blocks;
      burst_r.total_symbols <= rec_r.total_symbols;
      burst_r.code <= rec_r.code;
      burst_r.gen <= i_next_gen;
      burst_cost_r <= rec_r.cost;
    end
    if (deciding && accept_rate) begin
      rate_out_r.carrier <= rec_r.carrier;
      rate_out_r.enable <= rec_r.rate_enable;
      rate_out_r.rate_k <= rec_r.rate_k;
      rate_out_r.effective_time <= rec_r.event_time;
    end
    if (deciding && !accept_burst) begin
      outcome_r.ctx <= '0;
      outcome_r.has_ctx <= 1'b0;
      outcome_r.status <= status;
      outcome_r.desc_type <= desc_type_e'(rec_r.type_byte);
      outcome_r.carrier <= rec_r.carrier;
      outcome_r.tag <= rec_r.tag;
      outcome_r.desc_index <= rec_r.index;
    end
  end

  assign o_burst_valid = burst_valid_r;
  assign o_burst = burst_r;
  assign o_burst_cost = burst_cost_r;
  assign o_rate_valid = rate_valid_r;
  assign o_rate = rate_out_r;
  assign o_outcome_valid = outcome_valid_r;
  assign o_outcome = outcome_r;
  assign o_retire = deciding;
  assign o_idle = state_r == ST_IDLE && !rate_valid_r && !outcome_valid_r && !burst_valid_r;

  // Select the carrier the readout asks for
  rate_t debug_base_r;
  pending_t debug_pending_r[PENDING_CHANGES];
  logic [PENDING_W-1:0] debug_count_r;
  time_t debug_stream_r;
  rate_t debug_rate_r;
  logic [PENDING_W-1:0] debug_kept_r;
  compare_t debug_partial_r[PENDING_CHANGES];
  rate_t debug_change_r[PENDING_CHANGES];
  logic [5:0] debug_carrier_r;
  logic [PENDING_W-1:0] debug_retired;
  rate_t debug_rate;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      debug_base_r   <= '0;
      debug_count_r  <= '0;
      debug_stream_r <= '0;
      for (int entry = 0; entry < PENDING_CHANGES; entry++) debug_pending_r[entry] <= '0;
    end else begin
      debug_base_r   <= base_rate_r[debug_carrier];
      debug_count_r  <= pending_count_r[debug_carrier];
      debug_stream_r <= i_stream_time[debug_carrier];
      for (int entry = 0; entry < PENDING_CHANGES; entry++) begin
        debug_pending_r[entry] <= pending_r[debug_carrier][entry];
      end
    end
  end

  // Compare its pending changes with its stream time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      debug_rate_r <= '0;
      debug_kept_r <= '0;
      for (int entry = 0; entry < PENDING_CHANGES; entry++) begin
        debug_partial_r[entry] <= '0;
        debug_change_r[entry]  <= '0;
      end
    end else begin
      debug_rate_r <= debug_base_r;
      debug_kept_r <= debug_count_r;
      for (int entry = 0; entry < PENDING_CHANGES; entry++) begin
        debug_partial_r[entry] <= compare_begin(
            debug_stream_r, debug_pending_r[entry].effective_time
        );
        debug_change_r[entry] <= debug_pending_r[entry].rate;
      end
    end
  end

  // Show the rate in force and the changes still to come, as the next decision would see them
  always_comb begin
    debug_retired = '0;
    debug_rate = debug_rate_r;
    for (int entry = 0; entry < PENDING_CHANGES; entry++) begin
      if (PENDING_W'(entry) < debug_kept_r && !compare_less(debug_partial_r[entry])) begin
        debug_retired = PENDING_W'(entry + 1);
        debug_rate = debug_change_r[entry];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      debug_carrier_r <= '0;
    end else begin
      debug_carrier_r <= {2'(debug_kept_r - debug_retired), debug_rate.rate_k, debug_rate.enable};
    end
  end

  assign o_debug_carrier = debug_carrier_r;
  assign o_debug_state   = 8'(state_r);

`ifndef SYNTHESIS
  a_rate_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rate_valid && !i_rate_ready |=> o_rate_valid && $stable(
      o_rate
  ));

  a_outcome_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_outcome_valid && !i_outcome_ready |=> o_outcome_valid && $stable(
      o_outcome
  ));

  a_one_result_per_descriptor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    deciding |-> (2'(accept_burst) + 2'(status != STATUS_CRC_PASS)) == 2'd1);

  a_nothing_accepted_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_enable |-> !(deciding && (accept_burst || accept_rate)));

  for (genvar carrier = 0; carrier < CARRIERS; carrier++) begin : g_cleared
    a_schedule_cleared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_enable |=> !base_rate_r[carrier].enable && pending_count_r[carrier] == '0 &&
        !last_valid_r[carrier]);
  end

  a_pending_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != ST_IDLE |-> 32'(cur_count_r) <= PENDING_CHANGES);
`endif

endmodule
