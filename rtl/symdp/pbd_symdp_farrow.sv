// Cubic Farrow interpolator with gain, one real lane

module pbd_symdp_farrow
  import pbd_pkg::*;
  import pbd_symdp_pkg::*;
#(
    parameter int TAG_W = 1
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  logic signed [SYMBOL_W-1:0] i_before,
    input  logic signed [SYMBOL_W-1:0] i_base,
    input  logic signed [SYMBOL_W-1:0] i_next,
    input  logic signed [SYMBOL_W-1:0] i_after,
    input  logic        [    MU_W-1:0] i_mu,
    input  logic        [        15:0] i_gain,
    input  logic        [   TAG_W-1:0] i_tag,
    output logic                       o_valid,
    output logic signed [SYMBOL_W-1:0] o_value,
    output logic        [   TAG_W-1:0] o_tag
);

  localparam int LATENCY = 17;
  localparam int W = 26;
  localparam int TAPS = 4;
  localparam int COEF_W = 8;
  localparam int SCALE_SHIFT = 6;

  // Coefficients in 1/64 fitted to the raised-cosine spectrum at two samples per symbol. Cubic
  // Lagrange coefficients leave a -29 dB error floor at mu = 0.5 at this rate.
  localparam logic signed [COEF_W-1:0] CUBIC[TAPS] = '{-8'sd14, 8'sd41, -8'sd42, 8'sd15};
  localparam logic signed [COEF_W-1:0] QUADRATIC[TAPS] = '{8'sd43, -8'sd84, 8'sd40, 8'sd1};
  localparam logic signed [COEF_W-1:0] LINEAR[TAPS] = '{-8'sd29, -8'sd21, 8'sd65, -8'sd15};

  logic [LATENCY-1:0] valid_r;
  logic [TAG_W-1:0] tag_r[LATENCY];
  logic [MU_W-1:0] mu_r[LATENCY];
  logic [15:0] gain_r[LATENCY];
  logic signed [W-1:0] base_r[LATENCY];

  // Coefficient stages
  logic signed [W-1:0] sample[TAPS];
  logic signed [W-1:0] cubic_term_r[TAPS], quadratic_term_r[TAPS], linear_term_r[TAPS];
  logic signed [W-1:0] cubic_pair_r[2], quadratic_pair_r[2], linear_pair_r[2];
  logic signed [W-1:0] cubic_r, quadratic_r, linear_early_r;
  logic signed [W-1:0] linear_r;
  logic signed [W-1:0] quadratic_d_r[2];
  logic signed [W-1:0] linear_d_r[4];

  // Horner stages
  logic signed [W+MU_W:0] cubic_mu;
  logic signed [W-1:0] horner2_r;
  logic signed [W+MU_W:0] horner2_mu;
  logic signed [W-1:0] horner1_r;
  logic signed [W+MU_W:0] horner1_mu;
  logic signed [W-1:0] scaled_r[2];
  logic signed [W-1:0] interp_r;
  logic signed [W+16:0] gain_product;
  logic signed [SYMBOL_W-1:0] value_r;

  // Track valid and side data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[0]  <= i_tag;
    mu_r[0]   <= i_mu;
    gain_r[0] <= i_gain;
    base_r[0] <= W'(i_base);
    for (int stage = 1; stage < LATENCY; stage++) begin
      tag_r[stage]  <= tag_r[stage-1];
      mu_r[stage]   <= mu_r[stage-1];
      gain_r[stage] <= gain_r[stage-1];
      base_r[stage] <= base_r[stage-1];
    end
  end

  assign sample = '{W'(i_before), W'(i_base), W'(i_next), W'(i_after)};

  // Weight the samples
  // The coefficients have at most four signed digits, so each product is a short shift-add
  // tree that fits one stage.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < TAPS; k++) begin
      cubic_term_r[k]     <= sample[k] * W'(CUBIC[k]);
      quadratic_term_r[k] <= sample[k] * W'(QUADRATIC[k]);
      linear_term_r[k]    <= sample[k] * W'(LINEAR[k]);
    end
  end

  // Sum the weighted samples
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      cubic_pair_r[k]     <= cubic_term_r[2*k] + cubic_term_r[2*k+1];
      quadratic_pair_r[k] <= quadratic_term_r[2*k] + quadratic_term_r[2*k+1];
      linear_pair_r[k]    <= linear_term_r[2*k] + linear_term_r[2*k+1];
    end
    cubic_r        <= cubic_pair_r[0] + cubic_pair_r[1];
    quadratic_r    <= quadratic_pair_r[0] + quadratic_pair_r[1];
    linear_early_r <= linear_pair_r[0] + linear_pair_r[1];
    linear_r       <= linear_early_r;
  end

  // Evaluate the cubic in mu by Horner's rule
  pbd_symdp_mult #(
      .A_W(W),
      .B_W(MU_W + 1)
  ) u_cubic (
      .i_clk    (i_clk),
      .i_a      (cubic_r),
      .i_b      ($signed({1'b0, mu_r[2]})),
      .o_product(cubic_mu)
  );

  always_ff @(posedge i_clk) begin
    quadratic_d_r[0] <= quadratic_r;
    quadratic_d_r[1] <= quadratic_d_r[0];
    horner2_r <= W'(cubic_mu >>> MU_W) + quadratic_d_r[1];
  end

  pbd_symdp_mult #(
      .A_W(W),
      .B_W(MU_W + 1)
  ) u_quadratic (
      .i_clk    (i_clk),
      .i_a      (horner2_r),
      .i_b      ($signed({1'b0, mu_r[5]})),
      .o_product(horner2_mu)
  );

  always_ff @(posedge i_clk) begin
    linear_d_r[0] <= linear_r;
    for (int k = 1; k < 4; k++) begin
      linear_d_r[k] <= linear_d_r[k-1];
    end
    horner1_r <= W'(horner2_mu >>> MU_W) + linear_d_r[3];
  end

  pbd_symdp_mult #(
      .A_W(W),
      .B_W(MU_W + 1)
  ) u_linear (
      .i_clk    (i_clk),
      .i_a      (horner1_r),
      .i_b      ($signed({1'b0, mu_r[8]})),
      .o_product(horner1_mu)
  );

  // Divide by the coefficient scale
  always_ff @(posedge i_clk) begin
    scaled_r[0] <= W'(horner1_mu >>> (MU_W + SCALE_SHIFT));
    scaled_r[1] <= scaled_r[0];
  end

  // Add the base sample
  always_ff @(posedge i_clk) begin
    interp_r <= base_r[12] + scaled_r[1];
  end

  // Apply the gain and saturate
  pbd_symdp_mult #(
      .A_W(W),
      .B_W(17)
  ) u_gain (
      .i_clk    (i_clk),
      .i_a      (interp_r),
      .i_b      ($signed({1'b0, gain_r[13]})),
      .o_product(gain_product)
  );

  always_ff @(posedge i_clk) begin
    logic signed [W+16:0] scaled;
    scaled = gain_product >>> 8;
    if (scaled > (W + 17)'(32767)) begin
      value_r <= 16'sd32767;
    end else if (scaled < -(W + 17)'(32768)) begin
      value_r <= -16'sd32768;
    end else begin
      value_r <= scaled[SYMBOL_W-1:0];
    end
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_value = value_r;
  assign o_tag   = tag_r[LATENCY-1];

endmodule
