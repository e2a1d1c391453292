// Pool reader, segment planner and sample unpacker

module pbd_symdp_reader
  import pbd_pkg::*;
  import pbd_symdp_pkg::*;
#(
    parameter int FIFO_DEPTH = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Chunk start
    input logic                             i_start,
    input logic                             i_lookahead,
    input logic                             i_straight,
    input logic                             i_uw_alone,
    input ctx_t                             i_ctx,
    input logic        [              15:0] i_start_sample,
    input logic        [              15:0] i_first_word,
    input logic        [SYMBOL_INDEX_W-1:0] i_first_symbol,
    input logic        [     SEGMENT_W-1:0] i_first_segment,
    input logic        [              13:0] i_data_left,
    input logic        [               7:0] i_uw_length,
    input logic        [               8:0] i_pilot_pitch,
    input logic        [               3:0] i_pilot_length,
    input logic                             i_phase_load,
    input logic        [       PHASE_W-1:0] i_phase,
    input logic signed [              23:0] i_frequency,

    // Live fill state of the running burst
    input logic [15:0] i_fill_count,
    input logic        i_fill_complete,
    input logic        i_abort,
    input logic [ 1:0] i_tail_relief,

    // Pool read port
    output logic                         o_read_valid,
    input  logic                         i_read_ready,
    output pool_read_t                   o_read,
    input  logic                         i_data_valid,
    input  logic       [POOL_DATA_W-1:0] i_data,

    // Segment decisions toward the symbol generator
    output logic [SEGMENT_W-1:0] o_head_segment,
    output logic                 o_end_valid,
    output logic [SEGMENT_W-1:0] o_end_segment,
    output logic                 o_resume,
    output logic                 o_through,

    // Sample pairs toward the derotator
    input  logic    [       15:0] i_sample_limit,
    output logic                  o_pair_valid,
    output sample_t               o_pair        [2],
    output logic    [PHASE_W-1:0] o_pair_phase  [2],
    output logic                  o_busy
);

  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int PLAN_DEPTH = 2;

  // Words from the first one of a pass that its first segment always needs (history, one
  // symbol and the tail), so they are read before the plan is ready
  localparam int EARLY_WORDS = 5;

  // Periods up to this pitch are read through to their closing block rather than restarted at it
  localparam int THROUGH_PITCH = 32;

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_RUN,
    READ_DONE
  } read_state_e;

  typedef enum logic [1:0] {
    PLAN_IDLE,
    PLAN_COUNT,
    PLAN_WORD,
    PLAN_PUSH
  } plan_state_e;

  read_state_e read_state_r, read_state_nxt;
  plan_state_e plan_state_r, plan_state_nxt;

  // Chunk constants
  ctx_t ctx_r;
  logic lookahead_r;
  logic straight_r;
  logic uw_alone_r;
  logic [15:0] tail_base_r;
  logic [15:0] tail_last_r;
  logic [7:0] uw_length_r;
  logic [8:0] pilot_pitch_r;
  logic [3:0] pilot_length_r;

  // Planner registers
  logic [SEGMENT_W-1:0] plan_segment_r, plan_segment_nxt;
  logic [SYMBOL_INDEX_W-1:0] plan_first_r, plan_first_nxt;
  logic [13:0] plan_data_left_r, plan_data_left_nxt;
  logic [8:0] plan_data;
  logic [SYMBOL_INDEX_W-1:0] plan_end_r, plan_end_nxt;
  logic [15:0] plan_sum_r, plan_sum_nxt;
  logic [SYMBOL_INDEX_W-1:0] plan_next_length_r, plan_next_length_nxt;
  logic [15:0] plan_word;
  logic [15:0] plan_need_count;
  logic plan_last_r, plan_last_nxt;

  // Planned segments, oldest first
  logic [15:0] queue_word_r[PLAN_DEPTH];
  logic [15:0] queue_need_r[PLAN_DEPTH];
  logic [SEGMENT_W-1:0] queue_segment_r[PLAN_DEPTH];
  logic queue_last_r[PLAN_DEPTH];
  logic [1:0] queue_count_r, queue_count_nxt;
  logic queue_push;
  logic queue_pop;

  // Read issue
  logic [15:0] word_r, word_nxt;
  logic read_valid_r, read_valid_nxt;
  pool_read_t read_r, read_nxt;
  logic [COUNT_W-1:0] outstanding_r, outstanding_nxt;
  logic [SEGMENT_W-1:0] head_segment_r, head_segment_nxt;
  logic end_valid_r, end_valid_nxt;
  logic resume_r, resume_nxt;
  logic through_r, through_nxt;
  logic [15:0] early_last_r;
  logic [SEGMENT_W-1:0] end_segment_r, end_segment_nxt;
  logic credit;
  logic next_filled;

  // Data FIFO and unpacker
  logic fifo_ready;
  logic fifo_valid;
  logic [POOL_DATA_W-1:0] fifo_data;
  logic [COUNT_W-1:0] fifo_count;
  logic fifo_pop;
  logic half_r, half_nxt;
  logic [15:0] pair_index_r, pair_index_nxt;
  logic [PHASE_W-1:0] phase_r, phase_nxt;
  logic phase_ready_r;
  logic [PHASE_W-1:0] phase_step_r;
  logic [PHASE_W-1:0] frequency_r;
  logic pair_valid_r;
  sample_t pair_r[2];
  logic [PHASE_W-1:0] pair_phase_r[2];
  logic pair_go;

  // Latch the chunk constants
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      ctx_r          <= i_ctx;
      lookahead_r    <= i_lookahead;
      straight_r     <= i_straight;
      uw_alone_r     <= i_uw_alone;
      tail_base_r    <= i_start_sample + 16'(TAIL_MARGIN);
      tail_last_r    <= i_start_sample + 16'(TAIL_MARGIN) - 16'(i_tail_relief);
      early_last_r   <= i_first_word + 16'(EARLY_WORDS);
      uw_length_r    <= i_uw_length;
      pilot_pitch_r  <= i_pilot_pitch;
      pilot_length_r <= i_pilot_length;
      frequency_r    <= PHASE_W'(i_frequency);
      phase_step_r   <= PHASE_W'(i_frequency) << 1;
    end
  end

  // Plan one segment at a time: its data count, last symbol and last word
  always_comb begin
    if (plan_segment_r == '0 || lookahead_r) begin
      plan_data = '0;
    end else if (plan_data_left_r > 14'(pilot_pitch_r)) begin
      plan_data = pilot_pitch_r;
    end else begin
      plan_data = 9'(plan_data_left_r);
    end
  end

  assign plan_word       = plan_sum_r >> 2;
  assign plan_need_count = plan_sum_r + (plan_next_length_r << 1);

  always_comb begin
    plan_state_nxt       = plan_state_r;
    plan_segment_nxt     = plan_segment_r;
    plan_first_nxt       = plan_first_r;
    plan_data_left_nxt   = plan_data_left_r;
    plan_end_nxt         = plan_end_r;
    plan_sum_nxt         = plan_sum_r;
    plan_next_length_nxt = plan_next_length_r;
    plan_last_nxt        = plan_last_r;
    queue_push           = 1'b0;

    case (plan_state_r)
      PLAN_COUNT: begin
        if (plan_segment_r == '0) begin
          plan_end_nxt = plan_first_r + SYMBOL_INDEX_W'(uw_length_r) - 1'b1;
        end else begin
          plan_end_nxt = plan_first_r + SYMBOL_INDEX_W'(plan_data) + SYMBOL_INDEX_W'(pilot_length_r) - 1'b1;
        end
        plan_data_left_nxt = plan_data_left_r - 14'(plan_data);
        plan_last_nxt = lookahead_r || ((plan_segment_r != '0) && (plan_data_left_r == 14'(plan_data)));
        plan_state_nxt = PLAN_WORD;
      end

      // A period goes on only when the closing block of the next one is stored. The last
      // segment of a burst ends at its exact last sample when the chunk was dispatched on it.
      PLAN_WORD: begin
        plan_sum_nxt = (plan_last_r ? tail_last_r : tail_base_r) + (plan_end_r << 1);
        if (plan_last_r) begin
          plan_next_length_nxt = '0;
        end else if (plan_data_left_r > 14'(pilot_pitch_r)) begin
          plan_next_length_nxt = SYMBOL_INDEX_W'(pilot_pitch_r) + SYMBOL_INDEX_W'(pilot_length_r);
        end else begin
          plan_next_length_nxt = SYMBOL_INDEX_W'(plan_data_left_r) + SYMBOL_INDEX_W'(pilot_length_r);
        end
        plan_state_nxt = PLAN_PUSH;
      end
      PLAN_PUSH: begin
        if (queue_count_r != 2'(PLAN_DEPTH) || queue_pop) begin
          queue_push       = 1'b1;
          plan_first_nxt   = plan_end_r + 1'b1;
          plan_segment_nxt = plan_segment_r + 1'b1;
          plan_state_nxt   = plan_last_r ? PLAN_IDLE : PLAN_COUNT;
        end
      end
      default: ;
    endcase

    if (i_start) begin
      plan_state_nxt     = PLAN_COUNT;
      plan_segment_nxt   = i_first_segment;
      plan_first_nxt     = i_first_symbol;
      plan_data_left_nxt = i_data_left;
    end

    if (i_flush) begin
      plan_state_nxt = PLAN_IDLE;
    end
  end

  // Keep the planned segments in order
  always_comb begin
    queue_count_nxt = queue_count_r;
    if (queue_push && !queue_pop) begin
      queue_count_nxt = queue_count_r + 1'b1;
    end else if (queue_pop && !queue_push) begin
      queue_count_nxt = queue_count_r - 1'b1;
    end
    if (i_flush) begin
      queue_count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_pop) begin
      queue_word_r[0]    <= queue_word_r[1];
      queue_need_r[0]    <= queue_need_r[1];
      queue_segment_r[0] <= queue_segment_r[1];
      queue_last_r[0]    <= queue_last_r[1];
    end
    if (queue_push) begin
      logic [0:0] slot;
      slot = (queue_count_r == 2'd0 || (queue_count_r == 2'd1 && queue_pop)) ? 1'b0 : 1'b1;
      queue_word_r[slot]    <= plan_word;
      queue_need_r[slot]    <= plan_need_count;
      queue_segment_r[slot] <= plan_segment_r;
      queue_last_r[slot]    <= plan_last_r;
    end
  end

  // Issue reads for the head segment and decide whether to go on
  assign credit = (32'(outstanding_r) + 32'(fifo_count) + 32'(read_valid_r)) < FIFO_DEPTH;
  assign next_filled = i_fill_complete || (queue_need_r[1] < i_fill_count);

  always_comb begin
    read_state_nxt   = read_state_r;
    word_nxt         = word_r;
    read_valid_nxt   = read_valid_r;
    read_nxt         = read_r;
    head_segment_nxt = head_segment_r;
    end_valid_nxt    = end_valid_r;
    end_segment_nxt  = end_segment_r;
    resume_nxt       = resume_r;
    through_nxt      = through_r;
    queue_pop        = 1'b0;

    if (read_valid_r && i_read_ready) begin
      read_valid_nxt = 1'b0;
    end

    case (read_state_r)
      READ_RUN: begin
        if (queue_count_r == '0) begin
          if (word_r <= early_last_r && credit && (!read_valid_r || i_read_ready)) begin
            read_valid_nxt = 1'b1;
            read_nxt.ctx   = ctx_r;
            read_nxt.word  = word_r;
            word_nxt       = word_r + 1'b1;
          end
        end else begin
          if (word_r <= queue_word_r[0]) begin
            if (credit && (!read_valid_r || i_read_ready)) begin
              read_valid_nxt = 1'b1;
              read_nxt.ctx   = ctx_r;
              read_nxt.word  = word_r;
              word_nxt       = word_r + 1'b1;
            end
          end else if (through_r) begin
            read_state_nxt = READ_DONE;
          end else if (queue_last_r[0]) begin
            queue_pop       = 1'b1;
            end_valid_nxt   = 1'b1;
            end_segment_nxt = queue_segment_r[0];
            read_state_nxt  = READ_DONE;
          end else if (queue_count_r == 2'd2) begin
            // The UW carries on into the first period, unless that period is the last or the
            // burst has two periods. The period before the last ends the pass, so that the
            // look-ahead block is read before the last period, which follows in the same chunk
            // unless the burst was aborted. A pass whose look-ahead block was read first carries
            // on into the last period whatever the abort, because tracking has released both
            // periods. So does a UW followed by the last period, whose chunk was dispatched on
            // the burst's last sample.
            if (straight_r || ((queue_segment_r[0] == '0) && !uw_alone_r && !queue_last_r[1])
                || ((queue_segment_r[0] != '0) && next_filled && !i_abort && !queue_last_r[1])) begin
              queue_pop        = 1'b1;
              head_segment_nxt = queue_segment_r[1];
            end else begin
              // A short next period is read on to its closing block, which then ends the chunk
              // as its look-ahead block
              resume_nxt      = queue_last_r[1]
                  && ((queue_segment_r[0] == '0) || (next_filled && !i_abort));
              through_nxt = !resume_nxt && (pilot_pitch_r <= 9'(THROUGH_PITCH));
              queue_pop = 1'b1;
              end_valid_nxt = 1'b1;
              end_segment_nxt = queue_segment_r[0];
              read_state_nxt = through_nxt ? READ_RUN : READ_DONE;
            end
          end
        end
      end
      default: ;
    endcase

    if (i_start) begin
      read_state_nxt   = READ_RUN;
      word_nxt         = i_first_word;
      head_segment_nxt = i_first_segment;
      end_valid_nxt    = 1'b0;
      resume_nxt       = 1'b0;
      through_nxt      = 1'b0;
    end

    if (i_flush) begin
      read_state_nxt = READ_IDLE;
      end_valid_nxt  = 1'b0;
      resume_nxt     = 1'b0;
      through_nxt    = 1'b0;
    end
  end

  // Count reads in flight
  always_comb begin
    outstanding_nxt = outstanding_r;
    if (read_valid_r && i_read_ready && !i_data_valid) begin
      outstanding_nxt = outstanding_r + 1'b1;
    end else if (!(read_valid_r && i_read_ready) && i_data_valid) begin
      outstanding_nxt = outstanding_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_state_r  <= READ_IDLE;
      plan_state_r  <= PLAN_IDLE;
      queue_count_r <= '0;
      read_valid_r  <= 1'b0;
      outstanding_r <= '0;
      end_valid_r   <= 1'b0;
      resume_r      <= 1'b0;
      through_r     <= 1'b0;
    end else begin
      read_state_r  <= read_state_nxt;
      plan_state_r  <= plan_state_nxt;
      queue_count_r <= queue_count_nxt;
      read_valid_r  <= read_valid_nxt;
      outstanding_r <= outstanding_nxt;
      end_valid_r   <= end_valid_nxt;
      resume_r      <= resume_nxt;
      through_r     <= through_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    plan_segment_r     <= plan_segment_nxt;
    plan_first_r       <= plan_first_nxt;
    plan_data_left_r   <= plan_data_left_nxt;
    plan_end_r         <= plan_end_nxt;
    plan_sum_r         <= plan_sum_nxt;
    plan_next_length_r <= plan_next_length_nxt;
    plan_last_r        <= plan_last_nxt;
    word_r             <= word_nxt;
    read_r             <= read_nxt;
    head_segment_r     <= head_segment_nxt;
    end_segment_r      <= end_segment_nxt;
  end

  // Hold returned words
  pbd_fifo #(
      .WIDTH(POOL_DATA_W),
      .DEPTH(FIFO_DEPTH)
  ) u_data_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(i_data_valid),
      .o_ready(fifo_ready),
      .i_data (i_data),
      .o_valid(fifo_valid),
      .i_ready(fifo_pop),
      .o_data (fifo_data),
      .o_count(fifo_count)
  );

  // Unpack two samples a cycle while the filter buffer has room
  assign pair_go  = fifo_valid && phase_ready_r && (pair_index_r < i_sample_limit);
  assign fifo_pop = pair_go && half_r;

  always_comb begin
    half_nxt       = half_r;
    pair_index_nxt = pair_index_r;
    phase_nxt      = phase_r;
    if (pair_go) begin
      half_nxt       = !half_r;
      pair_index_nxt = pair_index_r + 16'd2;
      phase_nxt      = phase_r + phase_step_r;
    end
    if (i_start) begin
      half_nxt       = 1'b0;
      pair_index_nxt = i_first_word << 2;
    end
    if (i_phase_load) begin
      phase_nxt = i_phase;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      half_r        <= 1'b0;
      pair_valid_r  <= 1'b0;
      phase_ready_r <= 1'b0;
    end else begin
      half_r        <= half_nxt;
      pair_valid_r  <= pair_go;
      phase_ready_r <= i_phase_load || (phase_ready_r && !i_start);
    end
  end

  always_ff @(posedge i_clk) begin
    pair_index_r <= pair_index_nxt;
    phase_r      <= phase_nxt;
    if (pair_go) begin
      pair_r[0]       <= half_r ? fifo_data[2*24+:24] : fifo_data[0+:24];
      pair_r[1]       <= half_r ? fifo_data[3*24+:24] : fifo_data[1*24+:24];
      pair_phase_r[0] <= phase_r;
      pair_phase_r[1] <= phase_r + frequency_r;
    end
  end

  assign o_read_valid   = read_valid_r;
  assign o_read         = read_r;
  assign o_head_segment = head_segment_r;
  assign o_end_valid    = end_valid_r;
  assign o_end_segment  = end_segment_r;
  assign o_resume       = resume_r;
  assign o_through      = through_r;
  assign o_pair_valid   = pair_valid_r;
  assign o_pair         = pair_r;
  assign o_pair_phase   = pair_phase_r;
  assign o_busy         = (outstanding_r != '0) || read_valid_r;

`ifndef SYNTHESIS
  a_read_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_read_valid && !i_read_ready |=> o_read_valid && $stable(
      o_read
  ));

  a_no_fifo_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_data_valid |-> fifo_ready);

  // A pass goes on into the last period only from the end of the period before it
  a_resume_with_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resume_r |-> end_valid_r);

  // The first chunk of a burst of two periods ends with its UW
  a_uw_alone_ends_at_uw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    end_valid_r && uw_alone_r && !lookahead_r |-> end_segment_r == '0 && !resume_r);

  a_through_not_resumed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) through_r |-> end_valid_r && !resume_r);

  // Only the segment after the chunk end is read on
  a_through_one_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) through_r |-> !queue_pop);

  a_lookahead_one_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookahead_r && queue_push |-> plan_last_r);

  a_phase_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_phase_load |-> !pair_valid_r && !fifo_pop);

  a_no_unexpected_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_data_valid |-> outstanding_r != '0 || (read_valid_r && i_read_ready));
`endif

endmodule
