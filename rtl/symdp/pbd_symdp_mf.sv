// Matched filter, two outputs a cycle

module pbd_symdp_mf
  import pbd_pkg::*;
  import pbd_symdp_pkg::*;
#(
    localparam int PAIR_W = ROTATED_W + 1,
    localparam int PRODUCT_W = PAIR_W + MF_TAP_W,
    localparam int SUM_W = PRODUCT_W + 4
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic        [MF_UNIQUE_TAPS-1:0][MF_TAP_W-1:0] i_mf_taps,
    input  logic                                           i_flush,
    input  logic                                           i_valid,
    input  logic signed [     ROTATED_W-1:0]               i_real   [2],
    input  logic signed [     ROTATED_W-1:0]               i_imag   [2],
    output logic                                           o_valid,
    output logic signed [      SYMBOL_W-1:0]               o_real   [2],
    output logic signed [      SYMBOL_W-1:0]               o_imag   [2]
);

  localparam int WINDOW = MF_TAPS + 1;
  localparam int CENTRE = MF_UNIQUE_TAPS - 1;
  localparam int LATENCY = 9;

  // Lanes: output 0 and 1, real and imaginary
  localparam int FILTER_LANES = 4;

  logic signed [ROTATED_W-1:0] history_r[2][WINDOW];
  logic [LATENCY-1:0] valid_r;
  logic signed [PAIR_W-1:0] pair_r[FILTER_LANES][MF_UNIQUE_TAPS];
  logic signed [PRODUCT_W-1:0] product[FILTER_LANES][MF_UNIQUE_TAPS];
  logic signed [SUM_W-1:0] level1_r[FILTER_LANES][5];
  logic signed [SUM_W-1:0] level2_r[FILTER_LANES][3];
  logic signed [SUM_W-1:0] level3_r[FILTER_LANES][2];
  logic signed [SUM_W-1:0] level4_r[FILTER_LANES];
  logic signed [SYMBOL_W-1:0] result_r[FILTER_LANES];

  // Track valid through the stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  // Shift the sample pair into the window
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int part = 0; part < 2; part++) begin
        for (int k = 0; k < WINDOW - 2; k++) begin
          history_r[part][k] <= history_r[part][k+2];
        end
      end
      history_r[0][WINDOW-2] <= i_real[0];
      history_r[0][WINDOW-1] <= i_real[1];
      history_r[1][WINDOW-2] <= i_imag[0];
      history_r[1][WINDOW-1] <= i_imag[1];
    end
  end

  // Fold the symmetric taps
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < FILTER_LANES; lane++) begin
      int centre;
      centre = CENTRE + lane / 2;
      pair_r[lane][0] <= PAIR_W'(history_r[lane%2][centre]);
      for (int k = 1; k < MF_UNIQUE_TAPS; k++) begin
        pair_r[lane][k] <= PAIR_W'(history_r[lane%2][centre+k]) + PAIR_W'(history_r[lane%2][centre-k]);
      end
    end
  end

  // Multiply by the taps
  for (genvar lane = 0; lane < FILTER_LANES; lane++) begin : g_lane
    for (genvar k = 0; k < MF_UNIQUE_TAPS; k++) begin : g_tap
      pbd_symdp_mult #(
          .A_W(PAIR_W),
          .B_W(MF_TAP_W)
      ) u_mult (
          .i_clk    (i_clk),
          .i_a      (pair_r[lane][k]),
          .i_b      ($signed(i_mf_taps[k])),
          .o_product(product[lane][k])
      );
    end
  end

  // Add the products in a tree
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < FILTER_LANES; lane++) begin
      for (int k = 0; k < 4; k++) begin
        level1_r[lane][k] <= SUM_W'(product[lane][2*k]) + SUM_W'(product[lane][2*k+1]);
      end
      level1_r[lane][4] <= SUM_W'(product[lane][8]);
      level2_r[lane][0] <= level1_r[lane][0] + level1_r[lane][1];
      level2_r[lane][1] <= level1_r[lane][2] + level1_r[lane][3];
      level2_r[lane][2] <= level1_r[lane][4];
      level3_r[lane][0] <= level2_r[lane][0] + level2_r[lane][1];
      level3_r[lane][1] <= level2_r[lane][2];
      level4_r[lane]    <= level3_r[lane][0] + level3_r[lane][1];
    end
  end

  // Scale and saturate
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < FILTER_LANES; lane++) begin
      logic signed [SUM_W-1:0] scaled;
      scaled = level4_r[lane] >>> (MF_TAP_W - 1);
      if (scaled > SUM_W'(32767)) begin
        result_r[lane] <= 16'sd32767;
      end else if (scaled < -SUM_W'(32768)) begin
        result_r[lane] <= -16'sd32768;
      end else begin
        result_r[lane] <= scaled[SYMBOL_W-1:0];
      end
    end
  end

  assign o_valid   = valid_r[LATENCY-1];
  assign o_real[0] = result_r[0];
  assign o_imag[0] = result_r[1];
  assign o_real[1] = result_r[2];
  assign o_imag[1] = result_r[3];

`ifndef SYNTHESIS
  // The adder tree is laid out for nine unique taps
  initial begin
    assert (MF_UNIQUE_TAPS == 9)
    else $fatal(1, "pbd_symdp_mf: the adder tree takes exactly nine unique taps");
  end
`endif

endmodule
