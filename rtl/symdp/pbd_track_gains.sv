// Phase smoother gains from the burst layout

module pbd_track_gains
  import pbd_pkg::*;
  import pbd_symdp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Walk at the next block to take in, at the start of a chunk
    input logic              i_load,
    input gains_walk_t       i_load_walk,
    input logic        [8:0] i_pilot_pitch,
    input logic        [3:0] i_weight,

    // Gains in block order
    output logic         o_valid,
    input  logic         i_take,
    output gains_entry_t o_entry
);

  localparam int SLOT_W = $clog2(GAINS_DEPTH);
  localparam int WALK_LATENCY = 4;
  localparam int DIVIDE_STAGES = GAIN_RECIPROCAL_W / 2;
  localparam int AT_NORMAL = 7;
  localparam int AT_DIVIDE = 10;
  localparam int AT_QUOTIENT = AT_DIVIDE + DIVIDE_STAGES;
  localparam int AT_ROUND = AT_QUOTIENT + 2;
  localparam int STAGES = AT_ROUND + 1;
  localparam int SQUARE_W = 2 * CENTRE_W;
  localparam int DIVISOR_W = NORM_W + 1;
  localparam int NEGATIVE_FIRST_W = 28;

  // Block issued by the walk
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [CENTRE_W-1:0] centre;
    logic [CENTRE_W-1:0] position;
    logic [DISTANCE_W-1:0] distance;
    gains_walk_t next;
  } issue_t;

  // Queue of blocks in layout order. Slots are taken at issue and filled when the gains leave.
  gains_walk_t walk_r;
  gains_walk_t walk_next;
  logic [SLOT_W:0] head_r;
  logic [SLOT_W:0] tail_r;
  logic [GAINS_DEPTH-1:0] ready_r;
  logic [CENTRE_W-1:0] position_r[GAINS_DEPTH];
  logic [DISTANCE_W-1:0] distance_r[GAINS_DEPTH];
  gains_walk_t after_r[GAINS_DEPTH];
  logic [PHASE_GAIN_W-1:0] phase_gain_r[GAINS_DEPTH];
  logic [SLOPE_GAIN_W-1:0] slope_gain_r[GAINS_DEPTH];
  logic issue;
  logic [8:0] period_data;

  // Walk products
  logic [WALK_LATENCY:0] walk_valid_r;
  issue_t walk_issue_r[WALK_LATENCY+1];
  /* verilator lint_off UNUSEDSIGNAL */
  // Each product keeps only the bits of its own scale
  logic signed [CENTRE_W+5:0] weight_centre;
  logic signed [2*CENTRE_W+1:0] centre_square;
  logic signed [SQUARE_W+5:0] weight_square;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MOMENT_W-1:0] weight_centre_r[2];
  logic [SQUARE_W-1:0] square_r[2];

  // Running moments before the block at the end of the walk pipeline
  logic [WEIGHT_W-1:0] weight_sum_r;
  logic [MOMENT_W-1:0] first_sum_r;
  logic [SECOND_W-1:0] second_sum_r;

  // Gains pipeline
  logic [STAGES-1:0] valid_r;
  logic [SLOT_W-1:0] slot_r[STAGES];
  logic [WEIGHT_W-1:0] weight_r[3];
  logic [MOMENT_W-1:0] first_r[3];
  logic [SECOND_W-1:0] second_r[3];
  logic [CENTRE_W-1:0] centre_r;
  logic [SQUARE_W-1:0] centre_square_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WEIGHT_W+CENTRE_W+1:0] weight_by_centre;
  logic signed [CENTRE_W+MOMENT_W+1:0] centre_by_first;
  logic signed [WEIGHT_W+SQUARE_W+1:0] weight_by_square;
  logic signed [WEIGHT_W+SECOND_W+2:0] total_by_second;
  logic signed [2*NEGATIVE_FIRST_W+1:0] first_square;
  logic signed [SECOND_W+5:0] block_by_second;
  logic signed [NEGATIVE_FIRST_W+5:0] block_by_first;
  logic signed [DIVISOR_W+GAIN_RECIPROCAL_W:0] phase_product;
  logic signed [DIVISOR_W+GAIN_RECIPROCAL_W:0] slope_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NEGATIVE_FIRST_W-1:0] negative_first_r[3];
  logic [SECOND_W-1:0] moved_r;
  logic [SECOND_W-1:0] cross_r;
  logic [SECOND_W-1:0] spread_r;
  logic [WEIGHT_W:0] total_r[3];
  logic [DETERMINANT_W-1:0] determinant_r;
  logic [DETERMINANT_W-1:0] phase_numerator_r;
  logic [DETERMINANT_W-1:0] slope_numerator_r;
  logic [DETERMINANT_W-1:0] half_divisor_r;
  logic [DETERMINANT_W-1:0] half_phase_r;
  logic [DETERMINANT_W-1:0] half_slope_r;
  logic [NORM_W-1:0] divisor_r[DIVIDE_STAGES+1];
  logic [DIVISOR_W+1:0] triple_r[DIVIDE_STAGES+1];
  logic [NORM_W-1:0] phase_norm_r[DIVIDE_STAGES+2];
  logic [NORM_W-1:0] slope_norm_r[DIVIDE_STAGES+2];
  logic [DIVISOR_W-1:0] remainder_r[DIVIDE_STAGES+1];
  logic [GAIN_RECIPROCAL_W-1:0] quotient_r[DIVIDE_STAGES+1];

  // Issue the next block while the queue has a free slot
  assign issue = walk_r.more && ((tail_r - head_r) != (SLOT_W + 1)'(GAINS_DEPTH)) && !i_load;
  assign period_data = (walk_r.rest > 14'(i_pilot_pitch)) ? i_pilot_pitch : 9'(walk_r.rest);

  always_comb begin
    logic [DISTANCE_W-1:0] step;
    step               = DISTANCE_W'({period_data, 1'b0}) + DISTANCE_W'({i_weight, 1'b0});
    walk_next          = walk_r;
    walk_next.more     = walk_r.rest != '0;
    walk_next.centre   = walk_r.centre + CENTRE_W'(step);
    walk_next.position = walk_r.position + CENTRE_W'(step);
    walk_next.distance = step;
    walk_next.rest     = walk_r.rest - 14'(period_data);
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      walk_r <= i_load_walk;
    end else if (issue) begin
      walk_r <= walk_next;
    end
    if (!i_rst_n) begin
      walk_r.more <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r       <= '0;
      tail_r       <= '0;
      walk_valid_r <= '0;
    end else if (i_load) begin
      head_r       <= '0;
      tail_r       <= '0;
      walk_valid_r <= '0;
    end else begin
      if (issue) begin
        tail_r <= tail_r + 1'b1;
      end
      if (i_take) begin
        head_r <= head_r + 1'b1;
      end
      walk_valid_r <= {walk_valid_r[WALK_LATENCY-1:0], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    walk_issue_r[0] <= '{
        slot: tail_r[SLOT_W-1:0],
        centre: walk_r.centre,
        position: walk_r.position,
        distance: walk_r.distance,
        next: walk_next
    };
    for (int stage = 1; stage <= WALK_LATENCY; stage++) begin
      walk_issue_r[stage] <= walk_issue_r[stage-1];
    end
  end

  // Weight the block centre and its square
  pbd_symdp_mult #(
      .A_W(CENTRE_W + 1),
      .B_W(5)
  ) u_weight_centre (
      .i_clk    (i_clk),
      .i_a      ($signed({1'b0, walk_issue_r[0].centre})),
      .i_b      ($signed({1'b0, i_weight})),
      .o_product(weight_centre)
  );

  pbd_symdp_mult #(
      .A_W(CENTRE_W + 1),
      .B_W(CENTRE_W + 1)
  ) u_centre_square (
      .i_clk    (i_clk),
      .i_a      ($signed({1'b0, walk_issue_r[0].centre})),
      .i_b      ($signed({1'b0, walk_issue_r[0].centre})),
      .o_product(centre_square)
  );

  pbd_symdp_mult #(
      .A_W(SQUARE_W + 1),
      .B_W(5)
  ) u_weight_square (
      .i_clk    (i_clk),
      .i_a      ($signed({1'b0, SQUARE_W'(centre_square)})),
      .i_b      ($signed({1'b0, i_weight})),
      .o_product(weight_square)
  );

  always_ff @(posedge i_clk) begin
    square_r[0]        <= SQUARE_W'(centre_square);
    square_r[1]        <= square_r[0];
    weight_centre_r[0] <= MOMENT_W'(weight_centre);
    weight_centre_r[1] <= weight_centre_r[0];
  end

  // Sum the moments in block order and keep the walk after each block. The moments of the walk
  // issued with a block are stale and are replaced by the sums.
  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge i_clk) begin
    issue_t done;
    done = walk_issue_r[WALK_LATENCY];
    if (i_load) begin
      weight_sum_r <= i_load_walk.weight;
      first_sum_r  <= i_load_walk.first;
      second_sum_r <= i_load_walk.second;
    end else if (walk_valid_r[WALK_LATENCY]) begin
      weight_sum_r              <= weight_sum_r + WEIGHT_W'(i_weight);
      first_sum_r               <= first_sum_r + weight_centre_r[1];
      second_sum_r              <= second_sum_r + SECOND_W'(weight_square);
      position_r[done.slot]     <= done.position;
      distance_r[done.slot]     <= done.distance;
      after_r[done.slot]        <= done.next;
      after_r[done.slot].weight <= weight_sum_r + WEIGHT_W'(i_weight);
      after_r[done.slot].first  <= first_sum_r + weight_centre_r[1];
      after_r[done.slot].second <= second_sum_r + SECOND_W'(weight_square);
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_load) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], walk_valid_r[WALK_LATENCY]};
    end
    slot_r[0] <= walk_issue_r[WALK_LATENCY].slot;
    for (int stage = 1; stage < STAGES; stage++) begin
      slot_r[stage] <= slot_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    weight_r[0]     <= weight_sum_r;
    first_r[0]      <= first_sum_r;
    second_r[0]     <= second_sum_r;
    centre_r        <= walk_issue_r[WALK_LATENCY].centre;
    centre_square_r <= square_r[1];
    for (int stage = 1; stage < 3; stage++) begin
      weight_r[stage] <= weight_r[stage-1];
      first_r[stage]  <= first_r[stage-1];
      second_r[stage] <= second_r[stage-1];
    end
  end

  // Move the sums to the new block
  pbd_symdp_mult #(
      .A_W(WEIGHT_W + 1),
      .B_W(CENTRE_W + 1)
  ) u_weight_by_centre (
      .i_clk    (i_clk),
      .i_a      ($signed({1'b0, weight_r[0]})),
      .i_b      ($signed({1'b0, centre_r})),
      .o_product(weight_by_centre)
  );

  pbd_symdp_mult #(
      .A_W(MOMENT_W + 1),
      .B_W(CENTRE_W + 1)
  ) u_centre_by_first (
      .i_clk    (i_clk),
      .i_a      ($signed({1'b0, first_r[0]})),
      .i_b      ($signed({1'b0, centre_r})),
      .o_product(centre_by_first)
  );

  pbd_symdp_mult #(
      .A_W(WEIGHT_W + 1),
      .B_W(SQUARE_W + 1)
  ) u_weight_by_square (
      .i_clk    (i_clk),
      .i_a      ($signed({1'b0, weight_r[0]})),
      .i_b      ($signed({1'b0, centre_square_r})),
      .o_product(weight_by_square)
  );

  // The moments leave each sum exactly in its own width, so the arithmetic wraps there
  always_ff @(posedge i_clk) begin
    negative_first_r[0] <= NEGATIVE_FIRST_W'(weight_by_centre) - NEGATIVE_FIRST_W'(first_r[2]);
    moved_r             <= second_r[2] + SECOND_W'(weight_by_square);
    cross_r             <= SECOND_W'(centre_by_first) << 1;
    total_r[0]          <= (WEIGHT_W + 1)'(weight_r[2]) + (WEIGHT_W + 1)'(i_weight);
    spread_r            <= moved_r - cross_r;
    negative_first_r[1] <= negative_first_r[0];
    total_r[1]          <= total_r[0];
    negative_first_r[2] <= negative_first_r[1];
    total_r[2]          <= total_r[1];
  end

  // Weight the moved sums
  pbd_symdp_mult #(
      .A_W(WEIGHT_W + 2),
      .B_W(SECOND_W + 1)
  ) u_total_by_second (
      .i_clk    (i_clk),
      .i_a      ($signed({1'b0, total_r[1]})),
      .i_b      ($signed({1'b0, spread_r})),
      .o_product(total_by_second)
  );

  pbd_symdp_mult #(
      .A_W(NEGATIVE_FIRST_W + 1),
      .B_W(NEGATIVE_FIRST_W + 1)
  ) u_first_square (
      .i_clk    (i_clk),
      .i_a      ($signed({1'b0, negative_first_r[1]})),
      .i_b      ($signed({1'b0, negative_first_r[1]})),
      .o_product(first_square)
  );

  pbd_symdp_mult #(
      .A_W(SECOND_W + 1),
      .B_W(5)
  ) u_block_by_second (
      .i_clk    (i_clk),
      .i_a      ($signed({1'b0, spread_r})),
      .i_b      ($signed({1'b0, i_weight})),
      .o_product(block_by_second)
  );

  pbd_symdp_mult #(
      .A_W(NEGATIVE_FIRST_W + 1),
      .B_W(5)
  ) u_block_by_first (
      .i_clk    (i_clk),
      .i_a      ($signed({1'b0, negative_first_r[1]})),
      .i_b      ($signed({1'b0, i_weight})),
      .o_product(block_by_first)
  );

  always_ff @(posedge i_clk) begin
    determinant_r     <= DETERMINANT_W'(total_by_second) - DETERMINANT_W'(first_square);
    phase_numerator_r <= DETERMINANT_W'(block_by_second);
    slope_numerator_r <= DETERMINANT_W'(block_by_first);
  end

  // Shift the determinant left until its top bit is set, 32, 16 and 8 places in one stage and
  // 4, 2 and 1 in the next, and the numerators with it. The determinant is never zero.
  always_ff @(posedge i_clk) begin
    logic [DETERMINANT_W-1:0] divisor;
    logic [DETERMINANT_W-1:0] phase;
    logic [DETERMINANT_W-1:0] slope;
    divisor = determinant_r;
    phase   = phase_numerator_r;
    slope   = slope_numerator_r;
    for (int level = 5; level >= 3; level--) begin
      if ((divisor >> (DETERMINANT_W - (1 << level))) == '0) begin
        divisor = divisor << (1 << level);
        phase   = phase << (1 << level);
        slope   = slope << (1 << level);
      end
    end
    half_divisor_r <= divisor;
    half_phase_r   <= phase;
    half_slope_r   <= slope;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the top bits of each shifted value are kept
  always_ff @(posedge i_clk) begin
    logic [DETERMINANT_W-1:0] divisor;
    logic [DETERMINANT_W-1:0] phase;
    logic [DETERMINANT_W-1:0] slope;
    divisor = half_divisor_r;
    phase   = half_phase_r;
    slope   = half_slope_r;
    for (int level = 2; level >= 0; level--) begin
      if ((divisor >> (DETERMINANT_W - (1 << level))) == '0) begin
        divisor = divisor << (1 << level);
        phase   = phase << (1 << level);
        slope   = slope << (1 << level);
      end
    end
    divisor_r[0]    <= divisor[DETERMINANT_W-1-:NORM_W];
    phase_norm_r[0] <= phase[DETERMINANT_W-1-:NORM_W];
    slope_norm_r[0] <= slope[DETERMINANT_W-1-:NORM_W];
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Divide 2^47 by the divisor, two quotient bits a stage from bit 25 down. The three trial
  // subtractions run side by side, and the remainder stays below the divisor, so the digit is the
  // largest multiple that fits, as two steps of one bit would give.
  always_ff @(posedge i_clk) begin
    triple_r[0]    <= (DIVISOR_W + 2)'(divisor_r[0]) + ((DIVISOR_W + 2)'(divisor_r[0]) << 1);
    remainder_r[0] <= DIVISOR_W'(1 << (NORM_W - 2));
    quotient_r[0]  <= '0;
  end

  always_ff @(posedge i_clk) begin
    divisor_r[1]    <= divisor_r[0];
    phase_norm_r[1] <= phase_norm_r[0];
    slope_norm_r[1] <= slope_norm_r[0];
    for (int stage = 1; stage < DIVIDE_STAGES; stage++) begin
      divisor_r[stage+1] <= divisor_r[stage];
      triple_r[stage]    <= triple_r[stage-1];
    end
    for (int stage = 1; stage < DIVIDE_STAGES + 1; stage++) begin
      phase_norm_r[stage+1] <= phase_norm_r[stage];
      slope_norm_r[stage+1] <= slope_norm_r[stage];
    end
  end

  for (genvar stage = 0; stage < DIVIDE_STAGES; stage++) begin : g_divide
    always_ff @(posedge i_clk) begin
      logic [DIVISOR_W+1:0] trial;
      logic [DIVISOR_W+2:0] less_single;
      logic [DIVISOR_W+2:0] less_double;
      logic [DIVISOR_W+2:0] less_triple;
      trial       = (DIVISOR_W + 2)'(remainder_r[stage]) << 2;
      less_single = {1'b0, trial} - (DIVISOR_W + 3)'(divisor_r[stage+1]);
      less_double = {1'b0, trial} - ((DIVISOR_W + 3)'(divisor_r[stage+1]) << 1);
      less_triple = {1'b0, trial} - {1'b0, triple_r[stage]};
      if (!less_triple[DIVISOR_W+2]) begin
        remainder_r[stage+1] <= less_triple[DIVISOR_W-1:0];
        quotient_r[stage+1]  <= {quotient_r[stage][GAIN_RECIPROCAL_W-3:0], 2'd3};
      end else if (!less_double[DIVISOR_W+2]) begin
        remainder_r[stage+1] <= less_double[DIVISOR_W-1:0];
        quotient_r[stage+1]  <= {quotient_r[stage][GAIN_RECIPROCAL_W-3:0], 2'd2};
      end else if (!less_single[DIVISOR_W+2]) begin
        remainder_r[stage+1] <= less_single[DIVISOR_W-1:0];
        quotient_r[stage+1]  <= {quotient_r[stage][GAIN_RECIPROCAL_W-3:0], 2'd1};
      end else begin
        remainder_r[stage+1] <= trial[DIVISOR_W-1:0];
        quotient_r[stage+1]  <= {quotient_r[stage][GAIN_RECIPROCAL_W-3:0], 2'd0};
      end
    end
  end

  // Scale the numerators by the reciprocal
  pbd_symdp_mult #(
      .A_W(DIVISOR_W),
      .B_W(GAIN_RECIPROCAL_W + 1)
  ) u_phase_gain (
      .i_clk    (i_clk),
      .i_a      ($signed({1'b0, phase_norm_r[DIVIDE_STAGES+1]})),
      .i_b      ($signed({1'b0, quotient_r[DIVIDE_STAGES]})),
      .o_product(phase_product)
  );

  pbd_symdp_mult #(
      .A_W(DIVISOR_W),
      .B_W(GAIN_RECIPROCAL_W + 1)
  ) u_slope_gain (
      .i_clk    (i_clk),
      .i_a      ($signed({1'b0, slope_norm_r[DIVIDE_STAGES+1]})),
      .i_b      ($signed({1'b0, quotient_r[DIVIDE_STAGES]})),
      .o_product(slope_product)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the bits of the gain field are kept from each rounded product
  always_ff @(posedge i_clk) begin
    logic [DIVISOR_W+GAIN_RECIPROCAL_W:0] phase_rounded;
    logic [DIVISOR_W+GAIN_RECIPROCAL_W:0] slope_rounded;
    phase_rounded = phase_product + (DIVISOR_W + GAIN_RECIPROCAL_W + 1)'(1 << (PHASE_GAIN_SHIFT - 1));
    slope_rounded = slope_product + (DIVISOR_W + GAIN_RECIPROCAL_W + 1)'(1 << (SLOPE_GAIN_SHIFT - 1));
    if (valid_r[STAGES-1]) begin
      phase_gain_r[slot_r[STAGES-1]] <= phase_rounded[PHASE_GAIN_SHIFT+:PHASE_GAIN_W];
      slope_gain_r[slot_r[STAGES-1]] <= slope_rounded[SLOPE_GAIN_SHIFT+:SLOPE_GAIN_W];
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
    end else if (i_load) begin
      ready_r <= '0;
    end else begin
      if (valid_r[STAGES-1]) begin
        ready_r[slot_r[STAGES-1]] <= 1'b1;
      end
      if (i_take) begin
        ready_r[head_r[SLOT_W-1:0]] <= 1'b0;
      end
    end
  end

  assign o_valid = ready_r[head_r[SLOT_W-1:0]];
  assign o_entry = '{
          phase_gain: phase_gain_r[head_r[SLOT_W-1:0]],
          slope_gain: slope_gain_r[head_r[SLOT_W-1:0]],
          position: position_r[head_r[SLOT_W-1:0]],
          distance: distance_r[head_r[SLOT_W-1:0]],
          after: after_r[head_r[SLOT_W-1:0]]
      };

`ifndef SYNTHESIS
  a_take_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid && !i_load);

  a_determinant_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[AT_NORMAL] |-> determinant_r != '0);

  a_gains_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> o_entry.phase_gain <= PHASE_GAIN_W'(1 << 24) && o_entry.slope_gain <= SLOPE_GAIN_W'(1 << 30));

  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[STAGES-1] |-> !ready_r[slot_r[STAGES-1]]);
`endif

endmodule
