// Es/N0 report of one burst

module pbd_demap_report
  import pbd_pkg::*;
  import pbd_demap_pkg::*;
  import pbd_demap_tables_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_valid,
    output logic          o_ready,
    input  esn0_final_t   i_sums,
    output logic          o_esn0_valid,
    input  logic          i_esn0_ready,
    output esn0_metrics_t o_esn0
);

  localparam int STEPS = 9;
  localparam int LOG_W = 22;
  localparam int PRODUCT_W = 17 + 14;
  localparam int WEIGHT_OFFSET = 8 << 16;
  localparam logic signed [15:0] REFIT_FROM = 16'sd1536;

  typedef enum logic [2:0] {
    REPORT_IDLE,
    REPORT_AIDED,
    REPORT_REFIT,
    REPORT_BLIND,
    REPORT_KNOWN,
    REPORT_WEIGHT,
    REPORT_OUTPUT
  } report_state_e;

  report_state_e state_r;
  logic [STEPS-1:0] step_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The LLR scale fields were used by the correction before this stage
  esn0_sums_t sums_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic refit_r;
  refit_t refit_ratio_r;
  logic start;
  esn0_request_t request;
  logic convert_done;
  logic signed [15:0] convert_db;

  logic signed [15:0] blind_db_r;
  logic signed [15:0] known_db_r;
  logic [3:0] msb_data_r;
  logic [3:0] msb_known_r;
  logic signed [LOG_W-1:0] log_data_r;
  logic signed [LOG_W-1:0] log_known_r;
  logic [6:0] spread_index_r;
  logic signed [16:0] difference_r;
  logic signed [LOG_W-1:0] exponent_r;
  logic [7:0] weight_index_r;
  logic signed [13:0] weight_r;
  logic signed [PRODUCT_W-1:0] product;
  logic signed [16:0] result_r;
  logic signed [15:0] esn0_db_r;

  // Log2 of a count
  function automatic logic signed [LOG_W-1:0] count_log2(input logic [15:0] value,
                                                         input logic [3:0] msb);
    logic [7:0] fraction;
    fraction = 8'({value, 8'd0} >> msb);
    return LOG_W'({msb, 16'd0}) + LOG_W'(log2_fraction(fraction));
  endfunction

  // Choose the conversion of each step
  always_comb begin
    request.aided = 1'b1;
    request.refit = (state_r == REPORT_REFIT);
    request.refit_ratio = refit_ratio_r;
    request.modulation = sums_r.modulation;
    request.ring = sums_r.ring;
    request.correlation = sums_r.correlation;
    request.power = sums_r.power;
    request.energy = sums_r.energy;
    if (state_r == REPORT_BLIND) begin
      request.aided = 1'b0;
    end else if (state_r == REPORT_KNOWN) begin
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

  assign o_ready = (state_r == REPORT_IDLE);

  // Sequence the conversions of one burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= REPORT_IDLE;
      start   <= 1'b0;
      step_r  <= '0;
    end else begin
      start  <= 1'b0;
      step_r <= {step_r[STEPS-2:0], 1'b0};
      case (state_r)
        REPORT_IDLE: begin
          if (i_valid) begin
            start   <= 1'b1;
            state_r <= i_sums.sums.aided ? REPORT_AIDED : REPORT_BLIND;
          end
        end
        // Refit only from 6 dB, where a slow residual error starts to matter
        REPORT_AIDED: begin
          if (convert_done) begin
            if (refit_r && (convert_db >= REFIT_FROM)) begin
              start   <= 1'b1;
              state_r <= REPORT_REFIT;
            end else begin
              state_r <= REPORT_OUTPUT;
            end
          end
        end
        REPORT_REFIT: begin
          if (convert_done) state_r <= REPORT_OUTPUT;
        end
        REPORT_BLIND: begin
          if (convert_done) begin
            start   <= 1'b1;
            state_r <= REPORT_KNOWN;
          end
        end
        REPORT_KNOWN: begin
          if (convert_done) begin
            step_r[0] <= 1'b1;
            state_r   <= REPORT_WEIGHT;
          end
        end
        REPORT_WEIGHT: begin
          if (step_r[STEPS-1]) state_r <= REPORT_OUTPUT;
        end
        REPORT_OUTPUT: begin
          if (i_esn0_ready) state_r <= REPORT_IDLE;
        end
        default: state_r <= REPORT_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_ready && i_valid) begin
      sums_r <= i_sums.sums;
      refit_r <= i_sums.refit;
      refit_ratio_r <= i_sums.refit_ratio;
    end
    if (convert_done && state_r == REPORT_BLIND) blind_db_r <= convert_db;
    if (convert_done && state_r == REPORT_KNOWN) known_db_r <= convert_db;
  end

  // Find the logs of both symbol counts and the spread ratio of the blind estimate
  always_ff @(posedge i_clk) begin
    msb_data_r  <= 4'(leading_one(64'(sums_r.data_count)));
    msb_known_r <= 4'(leading_one(64'(sums_r.known_count)));
    if (blind_db_r < -16'sd2048) spread_index_r <= '0;
    else if (blind_db_r >= 16'sd6144) spread_index_r <= '1;
    else spread_index_r <= 7'((blind_db_r + 16'sd2048) >>> 6);
    difference_r <= 17'(known_db_r) - 17'(blind_db_r);
  end

  // Weight the known-symbol estimate by the ratio of the spreads
  always_ff @(posedge i_clk) begin
    logic signed [15:0] spread;
    case (sums_r.modulation)
      MOD_8PSK: spread = psk8_spread(spread_index_r);
      MOD_16APSK: spread = apsk16_spread(spread_index_r);
      default: spread = qpsk_spread(spread_index_r);
    endcase
    log_data_r  <= count_log2(16'(sums_r.data_count), msb_data_r);
    log_known_r <= count_log2(16'(sums_r.known_count), msb_known_r);
    exponent_r  <= log_data_r - log_known_r + (LOG_W'(spread) <<< 4);
    if (exponent_r < -LOG_W'(WEIGHT_OFFSET)) weight_index_r <= '0;
    else if (exponent_r >= LOG_W'(WEIGHT_OFFSET)) weight_index_r <= '1;
    else weight_index_r <= 8'((exponent_r + LOG_W'(WEIGHT_OFFSET)) >>> 12);
    weight_r <= 14'(known_weight(weight_index_r));
  end

  pbd_demap_multiply #(
      .A_W(17),
      .B_W(14)
  ) u_weight (
      .i_clk    (i_clk),
      .i_a      (difference_r),
      .i_b      (weight_r),
      .o_product(product)
  );

  // Add the weighted difference to the blind estimate
  always_ff @(posedge i_clk) begin
    result_r <= 17'(blind_db_r) + 17'((product + PRODUCT_W'(2048)) >>> 12);
    if ((state_r == REPORT_AIDED || state_r == REPORT_REFIT) && convert_done) begin
      esn0_db_r <= convert_db;
    end
    if (step_r[STEPS-1]) begin
      if (result_r > 17'sd32767) esn0_db_r <= 16'sh7FFF;
      else if (result_r < -17'sd32768) esn0_db_r <= -16'sd32768;
      else esn0_db_r <= 16'(result_r);
    end
  end

  assign o_esn0_valid = (state_r == REPORT_OUTPUT);
  assign o_esn0.ctx = sums_r.ctx;
  assign o_esn0.esn0_db = esn0_db_r;

`ifndef SYNTHESIS
  a_esn0_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_esn0_valid && !i_esn0_ready |=> o_esn0_valid && $stable(
      o_esn0
  ));

  a_counts_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == REPORT_WEIGHT |-> sums_r.known_count != '0 && sums_r.data_count != '0);
`endif

endmodule
