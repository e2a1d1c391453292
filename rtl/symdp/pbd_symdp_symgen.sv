// Symbol position generator and filter output window

module pbd_symdp_symgen
  import pbd_pkg::*;
  import pbd_symdp_pkg::*;
#(
    parameter int BUFFER_DEPTH = 64,
    localparam int BUFFER_W = $clog2(BUFFER_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Chunk start
    input logic                             i_start,
    input logic                             i_lookahead,
    input logic                             i_two_steps,
    input logic                             i_close,
    input ctx_t                             i_ctx,
    input logic        [    POSITION_W-1:0] i_position,
    input logic signed [      OFFSET_W-1:0] i_offset,
    input logic        [SYMBOL_INDEX_W-1:0] i_first_symbol,
    input logic        [     SEGMENT_W-1:0] i_first_segment,
    input logic        [              13:0] i_data_left,
    input logic        [               7:0] i_uw_length,
    input logic        [               8:0] i_pilot_pitch,
    input logic        [               3:0] i_pilot_length,
    input logic        [              15:0] i_filter_first,

    // Timing steps of the running burst, by segment modulo TIMING_SLOTS
    input  logic                            i_step_valid[TIMING_SLOTS],
    input  logic signed [       STEP_W-1:0] i_step      [TIMING_SLOTS],
    output logic                            o_step_take,
    output logic        [TIMING_SLOT_W-1:0] o_step_slot,

    // Reader decisions
    input logic [SEGMENT_W-1:0] i_head_segment,
    input logic                 i_end_valid,
    input logic [SEGMENT_W-1:0] i_end_segment,
    input logic                 i_through,

    // Filter outputs
    input  logic                       i_filter_valid,
    input  logic signed [SYMBOL_W-1:0] i_filter_real [2],
    input  logic signed [SYMBOL_W-1:0] i_filter_imag [2],
    output logic        [        15:0] o_sample_limit,

    // Interpolator requests
    input  logic                       i_issue_allowed,
    output logic                       o_issue,
    output logic signed [SYMBOL_W-1:0] o_real         [5],
    output logic signed [SYMBOL_W-1:0] o_imag         [5],
    output logic        [    MU_W-1:0] o_mu,
    output symbol_tag_t                o_tag,

    // Chunk end
    output logic            o_done,
    output burst_progress_t o_progress,
    output logic            o_burst_done
);

  typedef enum logic [2:0] {
    GEN_IDLE,
    GEN_SEGMENT,
    GEN_SECOND,
    GEN_COUNT,
    GEN_SYMBOLS,
    GEN_FINISH
  } gen_state_e;

  gen_state_e state_r, state_nxt;

  // Chunk constants
  ctx_t ctx_r;
  logic lookahead_r;
  logic two_steps_r;
  logic close_r;
  logic [7:0] uw_length_r;
  logic [8:0] pilot_pitch_r;
  logic [3:0] pilot_length_r;
  logic [TIMING_DELAY_W-1:0] timing_delay_r;
  logic [TIMING_SLOT_W-1:0] slot;
  logic [TIMING_SLOT_W-1:0] next_slot;

  // Generator registers
  logic [POSITION_W-1:0] nominal_r, nominal_nxt;
  logic signed [OFFSET_W-1:0] offset_r, offset_nxt;
  logic [SYMBOL_INDEX_W-1:0] symbol_r, symbol_nxt;
  logic [SEGMENT_W-1:0] segment_r, segment_nxt;
  logic [13:0] data_left_r, data_left_nxt;
  logic [8:0] run_left_r, run_left_nxt;
  symbol_kind_e kind_r, kind_nxt;
  logic last_segment_r, last_segment_nxt;
  logic through_r, through_nxt;
  logic [8:0] through_data;
  logic [POSITION_W-1:0] through_nominal;
  logic skip_window;
  logic step_ready;

  // Candidate stage
  logic cand_valid_r, cand_valid_nxt;
  logic [POSITION_W-1:0] cand_position_r, cand_position_nxt;
  symbol_tag_t cand_tag_r, cand_tag_nxt;
  logic cand_free;
  logic cand_issue;

  // Filter window
  logic signed [SYMBOL_W-1:0] buffer_real_r[BUFFER_DEPTH];
  logic signed [SYMBOL_W-1:0] buffer_imag_r[BUFFER_DEPTH];
  logic [15:0] filter_next_r;
  logic [15:0] available_r;
  logic [15:0] oldest_r;
  logic [15:0] cand_sample;

  logic issue_r;
  logic signed [SYMBOL_W-1:0] window_real_r[5];
  logic signed [SYMBOL_W-1:0] window_imag_r[5];
  logic [MU_W-1:0] mu_r;
  symbol_tag_t tag_r;

  logic done_r;
  logic burst_done_r;
  burst_progress_t progress_r;
  logic signed [OFFSET_W:0] offset_sum;
  logic signed [OFFSET_W:0] offset_second;
  logic segment_end;
  logic decided;
  logic chunk_ends;
  logic chunk_closes;
  logic burst_closes;

  // Latch the chunk constants
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      ctx_r          <= i_ctx;
      lookahead_r    <= i_lookahead;
      two_steps_r    <= i_two_steps;
      close_r        <= i_close;
      uw_length_r    <= i_uw_length;
      pilot_pitch_r  <= i_pilot_pitch;
      pilot_length_r <= i_pilot_length;
      timing_delay_r <= timing_delay(i_pilot_pitch, i_pilot_length);
    end
  end

  // Decide the chunk end at the last symbol of a segment
  assign segment_end = (run_left_r == 9'd1) && (kind_r != SYM_DATA);
  assign decided = (i_head_segment > segment_r) || (i_end_valid && i_end_segment == segment_r);
  assign chunk_ends = i_end_valid && (i_end_segment == segment_r);
  assign chunk_closes = lookahead_r ? close_r : last_segment_r;
  assign burst_closes = last_segment_r && !lookahead_r && !through_r;
  assign cand_free = !cand_valid_r || cand_issue;
  assign slot = segment_r[TIMING_SLOT_W-1:0];
  assign next_slot = slot + 1'b1;
  assign offset_sum = (OFFSET_W + 1)'(offset_r) + (OFFSET_W + 1)'(i_step[slot]);
  assign offset_second = (OFFSET_W + 1)'(offset_r) + (OFFSET_W + 1)'(i_step[next_slot]);
  assign through_data = (data_left_r > 14'(pilot_pitch_r)) ? pilot_pitch_r : 9'(data_left_r);
  assign through_nominal = nominal_r + POSITION_W'({through_data, 17'd0});
  assign step_ready = (segment_r < SEGMENT_W'(timing_delay_r)) || i_step_valid[slot];

  always_comb begin
    state_nxt         = state_r;
    nominal_nxt       = nominal_r;
    offset_nxt        = offset_r;
    symbol_nxt        = symbol_r;
    segment_nxt       = segment_r;
    data_left_nxt     = data_left_r;
    run_left_nxt      = run_left_r;
    kind_nxt          = kind_r;
    last_segment_nxt  = last_segment_r;
    through_nxt       = through_r;
    skip_window       = 1'b0;
    cand_valid_nxt    = cand_valid_r && !cand_issue;
    cand_position_nxt = cand_position_r;
    cand_tag_nxt      = cand_tag_r;
    o_step_take       = 1'b0;

    case (state_r)
      // Apply the timing step measured timing_delay segments back and set up the symbol runs of
      // the segment. A look-ahead block leaves the step in place for the pass that reads its
      // period.
      GEN_SEGMENT: begin
        if (step_ready) begin
          if (segment_r >= SEGMENT_W'(timing_delay_r)) begin
            o_step_take = !lookahead_r && !through_r;
            offset_nxt  = limit_offset(offset_sum);
          end
          if (two_steps_r) begin
            state_nxt = GEN_SECOND;
          end else if (lookahead_r || through_r) begin
            state_nxt = GEN_COUNT;
          end else if (segment_r == '0) begin
            kind_nxt         = SYM_UW;
            run_left_nxt     = 9'(uw_length_r);
            last_segment_nxt = 1'b0;
            state_nxt        = GEN_SYMBOLS;
          end else if (data_left_r > 14'(pilot_pitch_r)) begin
            kind_nxt         = SYM_DATA;
            run_left_nxt     = pilot_pitch_r;
            data_left_nxt    = data_left_r - 14'(pilot_pitch_r);
            last_segment_nxt = 1'b0;
            state_nxt        = GEN_SYMBOLS;
          end else begin
            kind_nxt         = SYM_DATA;
            run_left_nxt     = 9'(data_left_r);
            data_left_nxt    = '0;
            last_segment_nxt = 1'b1;
            state_nxt        = GEN_SYMBOLS;
          end
        end
      end

      // A look-ahead block of the period after the next also applies the step of that period
      GEN_SECOND: begin
        if (segment_r + 1'b1 < SEGMENT_W'(timing_delay_r)) begin
          state_nxt = GEN_COUNT;
        end else if (i_step_valid[next_slot]) begin
          offset_nxt = limit_offset(offset_second);
          state_nxt  = GEN_COUNT;
        end
      end

      // Set up a look-ahead block
      GEN_COUNT: begin
        if (!through_r) begin
          kind_nxt         = SYM_AHEAD;
          run_left_nxt     = 9'(pilot_length_r);
          last_segment_nxt = 1'b1;
          state_nxt        = GEN_SYMBOLS;
        end else if (!cand_valid_r) begin
          // Skip the data symbols once the last candidate has left, and let the window move on
          skip_window      = 1'b1;
          nominal_nxt      = through_nominal;
          symbol_nxt       = symbol_r + SYMBOL_INDEX_W'(through_data);
          kind_nxt         = SYM_AHEAD;
          run_left_nxt     = 9'(pilot_length_r);
          last_segment_nxt = 1'b1;
          state_nxt        = GEN_SYMBOLS;
        end
      end

      // Emit one symbol a cycle
      GEN_SYMBOLS: begin
        if (cand_free && (!segment_end || decided || through_r)) begin
          cand_valid_nxt          = 1'b1;
          cand_position_nxt       = nominal_r + POSITION_W'(offset_r);
          cand_tag_nxt.ctx        = ctx_r;
          cand_tag_nxt.kind       = kind_r;
          cand_tag_nxt.chunk_last = segment_end && chunk_closes;
          cand_tag_nxt.burst_last = segment_end && burst_closes;
          nominal_nxt             = nominal_r + POSITION_W'(32'h0002_0000);
          symbol_nxt              = symbol_r + 1'b1;
          run_left_nxt            = run_left_r - 1'b1;
          if (run_left_r == 9'd1) begin
            if (kind_r == SYM_DATA) begin
              kind_nxt     = SYM_PILOT;
              run_left_nxt = 9'(pilot_length_r);
            end else begin
              // A chunk that ends before a short period reads on to that period's closing block
              segment_nxt = segment_r + 1'b1;
              if (chunk_ends && i_through && !last_segment_r) begin
                through_nxt = 1'b1;
              end
              state_nxt = (chunk_ends && !through_nxt) || last_segment_r ? GEN_FINISH : GEN_SEGMENT;
            end
          end
        end
      end

      GEN_FINISH: begin
        if (!cand_valid_r || cand_issue) begin
          state_nxt = GEN_IDLE;
        end
      end

      default: ;
    endcase

    if (i_start) begin
      state_nxt     = GEN_SEGMENT;
      through_nxt   = 1'b0;
      nominal_nxt   = i_position;
      offset_nxt    = i_offset;
      symbol_nxt    = i_first_symbol;
      segment_nxt   = i_first_segment;
      data_left_nxt = i_data_left;
    end

    if (i_flush) begin
      state_nxt      = GEN_IDLE;
      cand_valid_nxt = 1'b0;
      through_nxt    = 1'b0;
    end
  end

  // Issue when the window is in the buffer and the output has room
  assign cand_sample = cand_position_r[POSITION_W-1-:16];
  assign cand_issue  = cand_valid_r && i_issue_allowed && ($signed(available_r - cand_sample) >= 0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= GEN_IDLE;
      cand_valid_r <= 1'b0;
      through_r    <= 1'b0;
      issue_r      <= 1'b0;
      done_r       <= 1'b0;
      burst_done_r <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      cand_valid_r <= cand_valid_nxt;
      through_r    <= through_nxt;
      issue_r      <= cand_issue && !i_flush;
      done_r       <= (state_r == GEN_FINISH) && (state_nxt == GEN_IDLE);
      burst_done_r <= (state_r == GEN_FINISH) && (state_nxt == GEN_IDLE) && burst_closes;
    end
  end

  always_ff @(posedge i_clk) begin
    nominal_r       <= nominal_nxt;
    offset_r        <= offset_nxt;
    symbol_r        <= symbol_nxt;
    segment_r       <= segment_nxt;
    data_left_r     <= data_left_nxt;
    run_left_r      <= run_left_nxt;
    kind_r          <= kind_nxt;
    last_segment_r  <= last_segment_nxt;
    cand_position_r <= cand_position_nxt;
    cand_tag_r      <= cand_tag_nxt;
  end

  // Keep the progress at the chunk end while the closing block of the next period is read
  always_ff @(posedge i_clk) begin
    if (!through_r || state_r == GEN_SEGMENT) begin
      progress_r.next_symbol  <= symbol_r;
      progress_r.next_segment <= segment_r;
      progress_r.data_left    <= data_left_r;
      progress_r.offset       <= offset_r;
    end
  end

  // Write the filter outputs into the window buffer
  always_ff @(posedge i_clk) begin
    if (i_filter_valid) begin
      for (int lane = 0; lane < 2; lane++) begin
        buffer_real_r[BUFFER_W'(filter_next_r+16'(lane))] <= i_filter_real[lane];
        buffer_imag_r[BUFFER_W'(filter_next_r+16'(lane))] <= i_filter_imag[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      filter_next_r <= i_filter_first;
      available_r   <= i_filter_first - 16'd3;
      oldest_r      <= i_filter_first;
    end else begin
      if (i_filter_valid) begin
        filter_next_r <= filter_next_r + 16'd2;
        available_r   <= available_r + 16'd2;
      end
      if (cand_issue) begin
        oldest_r <= cand_sample - 16'd2;
      end
      if (skip_window) begin
        oldest_r <= through_nominal[POSITION_W-1-:16] - 16'd3;
      end
    end
  end

  // Read the five samples around the symbol
  always_ff @(posedge i_clk) begin
    if (cand_issue) begin
      for (int k = 0; k < 5; k++) begin
        window_real_r[k] <= buffer_real_r[BUFFER_W'(cand_sample+16'(k)-16'd2)];
        window_imag_r[k] <= buffer_imag_r[BUFFER_W'(cand_sample+16'(k)-16'd2)];
      end
      mu_r  <= cand_position_r[15-:MU_W];
      tag_r <= cand_tag_r;
    end
  end

  // The filter output runs eight samples behind the pair entering the derotator
  assign o_sample_limit = oldest_r + 16'(BUFFER_DEPTH + MF_UNIQUE_TAPS - 2);
  assign o_issue        = issue_r;
  assign o_real         = window_real_r;
  assign o_imag         = window_imag_r;
  assign o_mu           = mu_r;
  assign o_tag          = tag_r;
  assign o_step_slot    = slot;
  assign o_done         = done_r;
  assign o_progress     = progress_r;
  assign o_burst_done   = burst_done_r;

`ifndef SYNTHESIS
  a_lookahead_no_step_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_step_take |-> !lookahead_r);

  a_lookahead_pilots_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cand_issue && lookahead_r |-> cand_tag_r.kind == SYM_AHEAD && !cand_tag_r.burst_last);

  a_through_no_step_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_step_take |-> !through_r);

  a_through_block_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    through_r && state_r == GEN_SYMBOLS |-> kind_r == SYM_AHEAD && last_segment_r);

  a_two_steps_only_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == GEN_SECOND |-> lookahead_r);

  a_offset_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != GEN_IDLE |-> offset_r >= -OFFSET_W'(OFFSET_LIMIT) && offset_r < OFFSET_W'(OFFSET_LIMIT));

  a_window_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start) cand_issue |-> $signed(
      cand_sample - 16'd2 - oldest_r
  ) >= 0);
`endif

endmodule
