// Lag accumulator bank

// Keep each bank as its own module, so that synthesis does not merge the per-bank copies of
// the step controls back into one register that drives every accumulator of the search.
(* keep_hierarchy *)
module pbd_detect_lag_bank
  import pbd_detect_pkg::*;
#(
    parameter int LAGS = 9
) (
    input logic i_clk,
    input logic i_rst_n,

    // Step controls, one cycle ahead of the accumulation
    input logic       i_step_valid,
    input logic       i_step_load,
    input logic [1:0] i_step_rotation,

    // Window taps of this bank
    input filtered_t [LAGS-1:0]              i_win_i,
    input filtered_t [LAGS-1:0]              i_win_q,
    input logic      [LAGS-1:0][POWER_W-1:0] i_win_power,

    // Segment sums
    output logic signed [LAGS-1:0][SEGMENT_SUM_W-1:0] o_acc_i,
    output logic signed [LAGS-1:0][SEGMENT_SUM_W-1:0] o_acc_q,
    output logic        [LAGS-1:0][ ENERGY_SUM_W-1:0] o_acc_energy
);

  typedef logic signed [SEGMENT_SUM_W-1:0] acc_t;
  typedef logic [ENERGY_SUM_W-1:0] energy_sum_t;

  logic step_valid_r;
  logic step_load_r;
  logic [1:0] step_rotation_r;
  acc_t [LAGS-1:0] acc_i_r;
  acc_t [LAGS-1:0] acc_q_r;
  energy_sum_t [LAGS-1:0] acc_energy_r;

  // Copy the step controls
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_valid_r <= 1'b0;
    end else begin
      step_valid_r <= i_step_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    step_load_r <= i_step_load;
    step_rotation_r <= i_step_rotation;
  end

  // Accumulate one symbol into every lag of the bank
  for (genvar lag = 0; lag < LAGS; lag++) begin : g_lag
    logic swap;
    logic neg_i;
    logic neg_q;
    acc_t add_i;
    acc_t add_q;
    acc_t base_i;
    acc_t base_q;
    energy_sum_t base_energy;

    assign swap = step_rotation_r[0];
    assign neg_i = (step_rotation_r == 2'd1) || (step_rotation_r == 2'd2);
    assign neg_q = step_rotation_r[1];
    assign add_i = swap ? SEGMENT_SUM_W'(i_win_q[lag]) : SEGMENT_SUM_W'(i_win_i[lag]);
    assign add_q = swap ? SEGMENT_SUM_W'(i_win_i[lag]) : SEGMENT_SUM_W'(i_win_q[lag]);
    assign base_i = step_load_r ? '0 : acc_i_r[lag];
    assign base_q = step_load_r ? '0 : acc_q_r[lag];
    assign base_energy = step_load_r ? '0 : acc_energy_r[lag];

    always_ff @(posedge i_clk) begin
      if (step_valid_r) begin
        acc_i_r[lag] <= neg_i ? base_i - add_i : base_i + add_i;
        acc_q_r[lag] <= neg_q ? base_q - add_q : base_q + add_q;
        acc_energy_r[lag] <= base_energy + ENERGY_SUM_W'(i_win_power[lag]);
      end
    end
  end

  assign o_acc_i = acc_i_r;
  assign o_acc_q = acc_q_r;
  assign o_acc_energy = acc_energy_r;

endmodule
