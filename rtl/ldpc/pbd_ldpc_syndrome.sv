// Syndrome and convergence check

module pbd_ldpc_syndrome
  import pbd_pkg::*;
  import pbd_ldpc_pkg::*;
#(
    parameter int LANES = pbd_pkg::LANES
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_flush,
    input  logic [ LANES-1:0] i_lane_mask,
    input  logic              i_row_valid,
    input  logic [ LANES-1:0] i_row_parity,
    input  logic              i_row_odd,
    input  logic              i_flip_valid,
    input  logic [ LANES-1:0] i_flip,
    input  logic              i_flip_iteration_end,
    input  logic [ITER_W-1:0] i_flip_iteration,
    output logic              o_verdict_valid,
    output logic              o_verdict_converged,
    output logic [ITER_W-1:0] o_verdict_iteration,
    output logic              o_verdict_valid_next,
    output logic              o_verdict_converged_next,
    output logic [ITER_W-1:0] o_verdict_iteration_next
);

  // A row fails when its parity is odd in any used lane. An iteration converged when
  // no row failed and no update changed a hard decision, so the syndrome of the
  // final hard decisions is zero.
  localparam int GROUP_LANES = 16;
  localparam int GROUPS = LANES / GROUP_LANES;

  // Reject lanes that no group would cover
  if (LANES % GROUP_LANES != 0) begin : g_lanes_not_grouped
    $error("pbd_ldpc_syndrome: LANES (%0d) must be a multiple of %0d", LANES, GROUP_LANES);
  end

  logic row_valid_r;
  logic row_odd_r;
  logic [GROUPS-1:0] row_groups_r;
  logic flip_valid_r;
  logic flip_end_r;
  logic [ITER_W-1:0] flip_iteration_r;
  logic [GROUPS-1:0] flip_groups_r;
  logic [1:0] fail_r;
  logic [1:0] fail_nxt;
  logic row_fail;
  logic flip_any;
  logic flip_odd;
  logic verdict_valid_r;
  logic verdict_valid_nxt;
  logic verdict_converged_r;
  logic verdict_converged_nxt;
  logic [ITER_W-1:0] verdict_iteration_r;
  logic [ITER_W-1:0] verdict_iteration_nxt;

  // Reduce each group of lanes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      row_valid_r  <= 1'b0;
      flip_valid_r <= 1'b0;
    end else begin
      row_valid_r  <= i_row_valid;
      flip_valid_r <= i_flip_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    row_odd_r <= i_row_odd;
    flip_end_r <= i_flip_iteration_end;
    flip_iteration_r <= i_flip_iteration;
    for (int group = 0; group < GROUPS; group++) begin
      row_groups_r[group] <= |(i_row_parity[group*GROUP_LANES+:GROUP_LANES]
                               & i_lane_mask[group*GROUP_LANES+:GROUP_LANES]);
      flip_groups_r[group] <= |i_flip[group*GROUP_LANES+:GROUP_LANES];
    end
  end

  assign row_fail = row_valid_r && (|row_groups_r);
  assign flip_any = flip_valid_r && (|flip_groups_r);
  assign flip_odd = flip_iteration_r[0];

  // Accumulate failures per iteration parity and decide at the iteration's last update
  always_comb begin
    fail_nxt = fail_r;
    if (row_fail) begin
      fail_nxt[row_odd_r] = 1'b1;
    end
    if (flip_any) begin
      fail_nxt[flip_odd] = 1'b1;
    end
    if (flip_valid_r && flip_end_r) begin
      fail_nxt[flip_odd] = 1'b0;
    end
  end

  // Work out the verdict of the next cycle, which the decoder also needs a cycle early
  always_comb begin
    if (i_flush) begin
      verdict_valid_nxt = 1'b0;
      verdict_converged_nxt = 1'b0;
      verdict_iteration_nxt = '0;
    end else begin
      verdict_valid_nxt = flip_valid_r && flip_end_r;
      verdict_converged_nxt = !(fail_r[flip_odd] || flip_any || (row_fail && (row_odd_r == flip_odd)));
      verdict_iteration_nxt = flip_iteration_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fail_r <= '0;
    end else begin
      fail_r <= fail_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      verdict_valid_r <= 1'b0;
      verdict_converged_r <= 1'b0;
      verdict_iteration_r <= '0;
    end else begin
      verdict_valid_r <= verdict_valid_nxt;
      verdict_converged_r <= verdict_converged_nxt;
      verdict_iteration_r <= verdict_iteration_nxt;
    end
  end

  assign o_verdict_valid = verdict_valid_r;
  assign o_verdict_converged = verdict_converged_r;
  assign o_verdict_iteration = verdict_iteration_r;
  assign o_verdict_valid_next = verdict_valid_nxt;
  assign o_verdict_converged_next = verdict_converged_nxt;
  assign o_verdict_iteration_next = verdict_iteration_nxt;

`ifndef SYNTHESIS
  // The last row of an iteration is checked long before its last update
  a_no_late_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (flip_valid_r && flip_end_r) |-> !(row_valid_r && (row_odd_r == flip_odd)));
`endif

endmodule
