// Decode load near a burst end

module pbd_timeplan_capacity
  import pbd_pkg::*;
  import pbd_timeplan_pkg::*;
#(
    parameter int CONTEXTS = NUM_CONTEXTS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_query_valid,
    input stime_t              i_query_end,
    input logic   [COST_W-1:0] i_query_cost,

    output logic              o_done,
    output logic              o_fits,
    output logic [LOAD_W-1:0] o_load,

    input logic                i_insert_valid,
    input ctx_t                i_insert_ctx,
    input stime_t              i_insert_end,
    input logic   [COST_W-1:0] i_insert_cost,

    input logic i_remove_valid,
    input ctx_t i_remove_ctx
);

  localparam int GROUPS = CONTEXTS / 4;
  localparam int PAIRS = (GROUPS + 3) / 4;
  localparam int CTX_INDEX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;

  logic [CTX_INDEX_W-1:0] insert_index;
  logic [CTX_INDEX_W-1:0] remove_index;
  logic [CONTEXTS-1:0] live_r;
  stime_t end_r[CONTEXTS];
  logic [COST_W-1:0] cost_r[CONTEXTS];

  logic [6:1] stage_valid_r;
  logic [31:0] difference_r[CONTEXTS];
  logic [CONTEXTS-1:0] live_query_r;
  logic [COST_W-1:0] query_cost_r[1:4];
  logic [COST_W-1:0] masked_r[CONTEXTS];
  logic [LOAD_W-1:0] group_r[GROUPS];
  logic [LOAD_W-1:0] pair_r[PAIRS];
  logic [LOAD_W-1:0] total_r;
  logic fits_r;
  logic [LOAD_W-1:0] load_r;

  assign insert_index = CTX_INDEX_W'(i_insert_ctx);
  assign remove_index = CTX_INDEX_W'(i_remove_ctx);

  // Keep the end and cost of every live burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      if (i_remove_valid) live_r[remove_index] <= 1'b0;
      if (i_insert_valid) live_r[insert_index] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_insert_valid) begin
      end_r[insert_index]  <= i_insert_end;
      cost_r[insert_index] <= i_insert_cost;
    end
  end

  // Measure every end from the queried end
  always_ff @(posedge i_clk) begin
    if (i_query_valid) begin
      for (int context_index = 0; context_index < CONTEXTS; context_index++) begin
        difference_r[context_index] <= end_r[context_index] - i_query_end;
      end
      live_query_r <= live_r;
      query_cost_r[1] <= i_query_cost;
    end
  end

  // Mask the costs outside the window
  always_ff @(posedge i_clk) begin
    for (int context_index = 0; context_index < CONTEXTS; context_index++) begin
      logic near;
      near = $signed(difference_r[context_index]) >= -CAPACITY_WINDOW &&
          $signed(difference_r[context_index]) <= CAPACITY_WINDOW;
      masked_r[context_index] <= (live_query_r[context_index] && near) ? cost_r[context_index] : '0;
    end
    query_cost_r[2] <= query_cost_r[1];
    query_cost_r[3] <= query_cost_r[2];
    query_cost_r[4] <= query_cost_r[3];
  end

  // Add four costs per stage
  always_ff @(posedge i_clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      group_r[group] <= LOAD_W'(masked_r[4*group]) + LOAD_W'(masked_r[4*group+1])
          + LOAD_W'(masked_r[4*group+2]) + LOAD_W'(masked_r[4*group+3]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      logic [LOAD_W-1:0] sum;
      sum = '0;
      for (int member = 0; member < 4; member++) begin
        if (4 * pair + member < GROUPS) sum = sum + group_r[4*pair+member];
      end
      pair_r[pair] <= sum;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [LOAD_W-1:0] total;
    total = LOAD_W'(query_cost_r[4]);
    for (int pair = 0; pair < PAIRS; pair++) begin
      total = total + pair_r[pair];
    end
    total_r <= total;
  end

  // Compare with the limit
  always_ff @(posedge i_clk) begin
    fits_r <= 32'(total_r) <= CAPACITY_LIMIT;
    load_r <= total_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[5:1], i_query_valid};
    end
  end

  assign o_done = stage_valid_r[6];
  assign o_fits = fits_r;
  assign o_load = load_r;

  // Reject contexts that no group of four would cover
  if (CONTEXTS % 4 != 0) begin : g_contexts_not_grouped
    $error("pbd_timeplan_capacity: CONTEXTS (%0d) must be a multiple of 4", CONTEXTS);
  end

`ifndef SYNTHESIS
  a_no_insert_during_query :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_insert_valid |-> stage_valid_r == '0 && !i_query_valid);

  a_insert_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_insert_valid |-> !live_r[insert_index] || (i_remove_valid && i_remove_ctx == i_insert_ctx));
`endif

endmodule
