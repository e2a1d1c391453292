// Combined Es/N0 estimate of one burst

module pbd_demap_combined
  import pbd_pkg::*;
  import pbd_demap_pkg::*;
  import pbd_demap_tables_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    output logic                        o_ready,
    input  esn0_sums_t                  i_sums,
    output logic                        o_done,
    output ctx_t                        o_ctx,
    output logic signed [ESN0_DB_W-1:0] o_esn0_db
);

  localparam int STEPS = 9;
  localparam int COUNT_W = 16;
  localparam int COUNT_MSB_W = $clog2(COUNT_W);
  localparam int FRACTION_W = 8;
  localparam int LOG_FRACTION_W = 16;
  localparam int LOG_W = 22;
  localparam int SPREAD_W = 16;
  localparam int SPREAD_INDEX_W = 7;
  localparam int WEIGHT_INDEX_W = 8;
  localparam int WEIGHT_W = 14;
  localparam int WEIGHT_FRACTION_W = 12;
  localparam int DIFFERENCE_W = ESN0_DB_W + 1;
  localparam int PRODUCT_W = DIFFERENCE_W + WEIGHT_W;
  localparam int WEIGHT_OFFSET = 8 << LOG_FRACTION_W;
  localparam int ESN0_DB_MAX = (1 << (ESN0_DB_W - 1)) - 1;
  localparam int ESN0_DB_MIN = -(1 << (ESN0_DB_W - 1));

  typedef enum logic [1:0] {
    COMBINED_IDLE,
    COMBINED_BLIND,
    COMBINED_KNOWN,
    COMBINED_WEIGHT
  } combined_state_e;

  combined_state_e state_r;
  logic [STEPS-1:0] step_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The LLR scale, refit and label fields belong to the decoder-aided estimate
  esn0_sums_t sums_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic start;
  esn0_request_t request;
  logic convert_done;
  logic signed [ESN0_DB_W-1:0] convert_db;
  logic done_r;

  logic signed [ESN0_DB_W-1:0] blind_db_r;
  logic signed [ESN0_DB_W-1:0] known_db_r;
  logic [COUNT_MSB_W-1:0] msb_data_r;
  logic [COUNT_MSB_W-1:0] msb_known_r;
  logic [FRACTION_W-1:0] fraction_data_r;
  logic [FRACTION_W-1:0] fraction_known_r;
  logic signed [LOG_W-1:0] log_data_r;
  logic signed [LOG_W-1:0] log_known_r;
  logic signed [LOG_W-1:0] log_difference_r;
  logic [SPREAD_INDEX_W-1:0] spread_index_r;
  logic signed [SPREAD_W-1:0] spread_r;
  logic signed [DIFFERENCE_W-1:0] difference_r;
  logic signed [LOG_W-1:0] exponent_r;
  logic [WEIGHT_INDEX_W-1:0] weight_index_r;
  logic signed [WEIGHT_W-1:0] weight_r;
  logic signed [PRODUCT_W-1:0] product;
  logic signed [DIFFERENCE_W-1:0] rounded_r;
  logic signed [DIFFERENCE_W-1:0] result_r;
  logic signed [ESN0_DB_W-1:0] esn0_db_r;

  // Choose the blind or the known-symbol conversion
  always_comb begin
    request = '0;
    request.aided = 1'b0;
    request.modulation = sums_r.modulation;
    request.ring = sums_r.ring;
    request.correlation = sums_r.correlation;
    request.power = sums_r.power;
    request.energy = sums_r.energy;
    if (state_r == COMBINED_KNOWN) begin
      request.aided = 1'b1;
      request.modulation = MOD_QPSK;
      request.correlation = (sums_r.known_correlation > 0) ? CORRELATION_W'(sums_r.known_correlation)
          : CORRELATION_W'(1);
      request.power = POWER_W'(sums_r.known_power);
      request.energy = ENERGY_SUM_W'({sums_r.known_count, 12'd0});
    end
  end

  pbd_demap_esn0 u_convert (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (start),
      .i_request(request),
      .o_done   (convert_done),
      .o_esn0_db(convert_db)
  );

  assign o_ready = (state_r == COMBINED_IDLE);

  // Sequence the two conversions and the weight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= COMBINED_IDLE;
      start   <= 1'b0;
      step_r  <= '0;
      done_r  <= 1'b0;
    end else begin
      start  <= 1'b0;
      done_r <= 1'b0;
      step_r <= {step_r[STEPS-2:0], 1'b0};
      case (state_r)
        COMBINED_IDLE: begin
          if (i_valid) begin
            start   <= 1'b1;
            state_r <= COMBINED_BLIND;
          end
        end
        COMBINED_BLIND: begin
          if (convert_done) begin
            start   <= 1'b1;
            state_r <= COMBINED_KNOWN;
          end
        end
        COMBINED_KNOWN: begin
          if (convert_done) begin
            step_r[0] <= 1'b1;
            state_r   <= COMBINED_WEIGHT;
          end
        end
        COMBINED_WEIGHT: begin
          if (step_r[STEPS-1]) begin
            done_r  <= 1'b1;
            state_r <= COMBINED_IDLE;
          end
        end
        default: state_r <= COMBINED_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_ready && i_valid) sums_r <= i_sums;
    if (convert_done && state_r == COMBINED_BLIND) blind_db_r <= convert_db;
    if (convert_done && state_r == COMBINED_KNOWN) known_db_r <= convert_db;
  end

  // Find the leading ones of both symbol counts and the spread index of the blind estimate
  // The weight path runs every cycle from registers that are stable long before the weight steps;
  // only the difference waits for the known-symbol estimate.
  always_ff @(posedge i_clk) begin
    msb_data_r  <= COUNT_MSB_W'(leading_one(64'(sums_r.data_count)));
    msb_known_r <= COUNT_MSB_W'(leading_one(64'(sums_r.known_count)));
    if (blind_db_r < -ESN0_DB_W'(2048)) spread_index_r <= '0;
    else if (blind_db_r >= ESN0_DB_W'(6144)) spread_index_r <= '1;
    else spread_index_r <= SPREAD_INDEX_W'((blind_db_r + ESN0_DB_W'(2048)) >>> 6);
    difference_r <= DIFFERENCE_W'(known_db_r) - DIFFERENCE_W'(blind_db_r);
  end

  // Take the 8 bits below each leading one
  always_ff @(posedge i_clk) begin
    fraction_data_r  <= FRACTION_W'({COUNT_W'(sums_r.data_count), FRACTION_W'(0)} >> msb_data_r);
    fraction_known_r <= FRACTION_W'({COUNT_W'(sums_r.known_count), FRACTION_W'(0)} >> msb_known_r);
  end

  // Add the log2 of each fraction to its leading one
  always_ff @(posedge i_clk) begin
    log_data_r <= LOG_W'({msb_data_r, LOG_FRACTION_W'(0)}) + LOG_W'(log2_fraction(fraction_data_r));
    log_known_r <= LOG_W'({msb_known_r, LOG_FRACTION_W'(0)}) + LOG_W'(log2_fraction(
        fraction_known_r
    ));
  end

  // Read the spread ratio and subtract the logs
  always_ff @(posedge i_clk) begin
    case (sums_r.modulation)
      MOD_8PSK: spread_r <= psk8_spread(spread_index_r);
      MOD_16APSK: spread_r <= apsk16_spread(spread_index_r);
      default: spread_r <= qpsk_spread(spread_index_r);
    endcase
    log_difference_r <= log_data_r - log_known_r;
  end

  // Weight the known-symbol estimate by the ratio of the spreads
  always_ff @(posedge i_clk) begin
    exponent_r <= log_difference_r + (LOG_W'(spread_r) <<< 4);
    if (exponent_r < -LOG_W'(WEIGHT_OFFSET)) weight_index_r <= '0;
    else if (exponent_r >= LOG_W'(WEIGHT_OFFSET)) weight_index_r <= '1;
    else weight_index_r <= WEIGHT_INDEX_W'((exponent_r + LOG_W'(WEIGHT_OFFSET)) >>> 12);
    weight_r <= WEIGHT_W'(known_weight(weight_index_r));
  end

  pbd_demap_multiply #(
      .A_W(DIFFERENCE_W),
      .B_W(WEIGHT_W)
  ) u_weight (
      .i_clk    (i_clk),
      .i_a      (difference_r),
      .i_b      (weight_r),
      .o_product(product)
  );

  // Round the weighted difference and add it to the blind estimate
  always_ff @(posedge i_clk) begin
    rounded_r <= DIFFERENCE_W'(
        (product + PRODUCT_W'(1 << (WEIGHT_FRACTION_W - 1))) >>> WEIGHT_FRACTION_W);
    result_r <= DIFFERENCE_W'(blind_db_r) + rounded_r;
    if (step_r[STEPS-1]) begin
      if (result_r > DIFFERENCE_W'(ESN0_DB_MAX)) esn0_db_r <= ESN0_DB_W'(ESN0_DB_MAX);
      else if (result_r < DIFFERENCE_W'(ESN0_DB_MIN)) esn0_db_r <= ESN0_DB_W'(ESN0_DB_MIN);
      else esn0_db_r <= ESN0_DB_W'(result_r);
    end
  end

  assign o_done = done_r;
  assign o_ctx = sums_r.ctx;
  assign o_esn0_db = esn0_db_r;

`ifndef SYNTHESIS
  a_counts_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == COMBINED_WEIGHT |-> sums_r.known_count != '0 && sums_r.data_count != '0);

  // The weight reaches the multiplier 5 cycles after the blind estimate, so the known-symbol
  // conversion that runs in between must take longer.
  a_weight_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r[0] |-> $past(
      state_r == COMBINED_KNOWN, 8
  ));

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> o_ready);
`endif

endmodule
