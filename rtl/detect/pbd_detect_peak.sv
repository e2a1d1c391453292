// Peak and sum over lag groups

module pbd_detect_peak
  import pbd_pkg::*;
  import pbd_detect_pkg::*;
#(
    parameter int LAGS = NUM_LAGS,
    localparam int GROUP_LANES = group_lanes(LAGS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                 i_group_valid,
    input logic [  SEGMENT_W-1:0]               i_group_index,
    input logic [GROUP_LANES-1:0][  PEAK_W-1:0] i_group_metric,
    input logic                                 i_group_last,
    input logic [GROUP_LANES-1:0][METRIC_W-1:0] i_group_magnitude,

    output logic                    o_valid,
    output logic [      PEAK_W-1:0] o_peak,
    output logic [ LAG_INDEX_W-1:0] o_peak_index,
    output logic [METRIC_SUM_W-1:0] o_sum
);

  localparam int LEVELS = $clog2(GROUP_LANES);
  localparam int WIDTH = 1 << LEVELS;
  localparam int PART_W = METRIC_W - SUM_DROP + LEVELS;

  typedef logic [LAG_INDEX_W-1:0] index_t;

  logic [LEVELS:0] valid_r;
  logic [LEVELS:0] last_r;
  logic [LEVELS:0][WIDTH-1:0][PEAK_W-1:0] best_r;
  index_t [LEVELS:0][WIDTH-1:0] where_r;
  logic [LEVELS:0][WIDTH-1:0][PART_W-1:0] part_r;

  logic run_valid_r;
  logic [PEAK_W-1:0] run_peak_r;
  index_t run_index_r;
  logic [METRIC_SUM_W-1:0] run_sum_r;
  logic first_r;

  // Load the group with its lag numbers
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < WIDTH; lane++) begin
      if (lane < GROUP_LANES) begin
        best_r[0][lane]  <= i_group_metric[lane];
        where_r[0][lane] <= index_t'(32'(i_group_index) * GROUP_LANES + lane);
        part_r[0][lane]  <= PART_W'(i_group_magnitude[lane] >> SUM_DROP);
      end else begin
        best_r[0][lane]  <= '0;
        where_r[0][lane] <= '0;
        part_r[0][lane]  <= '0;
      end
    end
  end

  // Reduce pairwise, keeping the lower lag on a tie
  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    always_ff @(posedge i_clk) begin
      for (int lane = 0; lane < (WIDTH >> level); lane++) begin
        if (best_r[level-1][2*lane+1] > best_r[level-1][2*lane]) begin
          best_r[level][lane]  <= best_r[level-1][2*lane+1];
          where_r[level][lane] <= where_r[level-1][2*lane+1];
        end else begin
          best_r[level][lane]  <= best_r[level-1][2*lane];
          where_r[level][lane] <= where_r[level-1][2*lane];
        end
        part_r[level][lane] <= part_r[level-1][2*lane] + part_r[level-1][2*lane+1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LEVELS-1:0], i_group_valid};
    end
    last_r <= {last_r[LEVELS-1:0], i_group_last};
  end

  // Fold the groups of one burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_valid_r <= 1'b0;
      first_r <= 1'b1;
    end else begin
      run_valid_r <= valid_r[LEVELS] && last_r[LEVELS];
      if (valid_r[LEVELS]) begin
        first_r <= last_r[LEVELS];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[LEVELS]) begin
      if (first_r || best_r[LEVELS][0] > run_peak_r) begin
        run_peak_r  <= best_r[LEVELS][0];
        run_index_r <= where_r[LEVELS][0];
      end
      run_sum_r <= (first_r ? '0 : run_sum_r) + METRIC_SUM_W'(part_r[LEVELS][0]);
    end
  end

  assign o_valid = run_valid_r;
  assign o_peak = run_peak_r;
  assign o_peak_index = run_index_r;
  assign o_sum = run_sum_r;

`ifndef SYNTHESIS
  a_result_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> first_r);
`endif

endmodule
