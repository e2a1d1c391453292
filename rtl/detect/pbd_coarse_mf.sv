// Matched filter, two outputs a cycle

module pbd_coarse_mf
  import pbd_pkg::*;
  import pbd_detect_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [MF_UNIQUE_TAPS-1:0][MF_TAP_W-1:0] i_taps,

    input logic         i_pair_valid,
    input sample_pair_t i_pair,

    output logic                            o_valid,
    output logic signed [1:0][MF_OUT_W-1:0] o_i,
    output logic signed [1:0][MF_OUT_W-1:0] o_q
);

  localparam int SPAN = 2 * MF_UNIQUE_TAPS;
  localparam int PRE_W = SAMPLE_W + 1;
  localparam int TAP_PRODUCT_W = PRE_W + MF_TAP_W;
  localparam int SUM_W = TAP_PRODUCT_W + 4;
  localparam int LEVELS = 4;
  localparam int LEAVES = 1 << LEVELS;

  typedef logic signed [PRE_W-1:0] pre_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [TAP_PRODUCT_W-1:0] product_t;

  // Sample history, index 0 oldest
  raw_t [SPAN-1:0] hist_i_r;
  raw_t [SPAN-1:0] hist_q_r;

  // Pipeline valid
  logic [LEVELS+3:0] valid_r;

  // Folded samples, products and adder tree, per output and component
  pre_t [1:0][1:0][MF_UNIQUE_TAPS-1:0] fold_r;
  logic [MF_UNIQUE_TAPS-1:0][MF_TAP_W-1:0] taps_r;
  product_t [1:0][1:0][MF_UNIQUE_TAPS-1:0] product;
  sum_t [1:0][1:0][LEVELS-1:0][LEAVES-1:0] tree_r;

  always_ff @(posedge i_clk) begin
    if (i_pair_valid) begin
      for (int index = 0; index < SPAN - 2; index++) begin
        hist_i_r[index] <= hist_i_r[index+2];
        hist_q_r[index] <= hist_q_r[index+2];
      end
      hist_i_r[SPAN-2] <= i_pair.first.i;
      hist_q_r[SPAN-2] <= i_pair.first.q;
      hist_i_r[SPAN-1] <= i_pair.second.i;
      hist_q_r[SPAN-1] <= i_pair.second.q;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LEVELS+2:0], i_pair_valid};
    end
  end

  // Fold the symmetric taps; output 0 is centred on index 8, output 1 on index 9
  always_ff @(posedge i_clk) begin
    for (int out = 0; out < 2; out++) begin
      fold_r[out][0][0] <= pre_t'(hist_i_r[MF_UNIQUE_TAPS-1+out]);
      fold_r[out][1][0] <= pre_t'(hist_q_r[MF_UNIQUE_TAPS-1+out]);
      for (int tap = 1; tap < MF_UNIQUE_TAPS; tap++) begin
        fold_r[out][0][tap] <= pre_t'(hist_i_r[MF_UNIQUE_TAPS-1+out-tap]) + pre_t'(hist_i_r[MF_UNIQUE_TAPS-1+out+tap]);
        fold_r[out][1][tap] <= pre_t'(hist_q_r[MF_UNIQUE_TAPS-1+out-tap]) + pre_t'(hist_q_r[MF_UNIQUE_TAPS-1+out+tap]);
      end
    end
  end

  // Register the taps, which come straight from the register file
  always_ff @(posedge i_clk) begin
    taps_r <= i_taps;
  end

  // Multiply in two stages
  for (genvar out = 0; out < 2; out++) begin : g_product_out
    for (genvar part = 0; part < 2; part++) begin : g_product_part
      for (genvar tap = 0; tap < MF_UNIQUE_TAPS; tap++) begin : g_product_tap
        pbd_detect_mult #(
            .A_W(PRE_W),
            .B_W(MF_TAP_W)
        ) u_tap (
            .i_clk(i_clk),
            .i_a  (fold_r[out][part][tap]),
            .i_b  ($signed(taps_r[tap])),
            .o_p  (product[out][part][tap])
        );
      end
    end
  end

  // Add the products in a registered tree
  always_ff @(posedge i_clk) begin
    for (int out = 0; out < 2; out++) begin
      for (int part = 0; part < 2; part++) begin
        for (int leaf = 0; leaf < LEAVES / 2; leaf++) begin
          tree_r[out][part][0][leaf] <=
              ((2 * leaf < MF_UNIQUE_TAPS) ? SUM_W'(product[out][part][2*leaf]) : '0) +
              ((2 * leaf + 1 < MF_UNIQUE_TAPS) ? SUM_W'(product[out][part][2*leaf+1]) : '0);
        end
        for (int level = 1; level < LEVELS; level++) begin
          for (int leaf = 0; leaf < (LEAVES >> (level + 1)); leaf++) begin
            tree_r[out][part][level][leaf] <= tree_r[out][part][level-1][2*leaf] +
                tree_r[out][part][level-1][2*leaf+1];
          end
        end
      end
    end
  end

  assign o_valid = valid_r[LEVELS+3];

  for (genvar out = 0; out < 2; out++) begin : g_out
    assign o_i[out] = MF_OUT_W'(tree_r[out][0][LEVELS-1][0] >>> (MF_TAP_W - 1));
    assign o_q[out] = MF_OUT_W'(tree_r[out][1][LEVELS-1][0] >>> (MF_TAP_W - 1));
  end

endmodule
