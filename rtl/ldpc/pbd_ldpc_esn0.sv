// Channel LLR disagreement sum

module pbd_ldpc_esn0
  import pbd_pkg::*;
#(
    parameter int LANES = pbd_pkg::LANES
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic [         LANES-1:0] i_lane_mask,
    input  logic                      i_load_valid,
    input  logic [      COLUMN_W-1:0] i_load_column,
    input  logic [   LANES*LLR_W-1:0] i_load_data,
    input  logic                      i_hard_valid,
    input  logic [      COLUMN_W-1:0] i_hard_column,
    input  logic [         LANES-1:0] i_hard_bits,
    input  logic                      i_hard_last,
    output logic                      o_done,
    output logic [DISAGREEMENT_W-1:0] o_disagreement
);

  localparam int READ_LATENCY = 2;
  localparam int WORD_W = LANES * LLR_W;
  localparam int MAGNITUDE_W = LLR_W - 1;
  localparam int LEVELS = $clog2(LANES);
  localparam int TREE_W = MAGNITUDE_W + LEVELS;

  logic ram_enable;
  logic [COLUMN_W-1:0] ram_address;
  logic [WORD_W-1:0] ram_read_data;

  logic [READ_LATENCY-1:0] pending_valid_r;
  logic [READ_LATENCY-1:0] pending_punctured_r;
  logic [READ_LATENCY-1:0] pending_last_r;
  logic [LANES-1:0] pending_bits_r[READ_LATENCY];

  logic [LEVELS:0] tree_valid_r;
  logic [LEVELS:0] tree_last_r;
  logic [LANES-1:0][TREE_W-1:0] leaf_r;
  logic [TREE_W-1:0] column_sum;
  logic [DISAGREEMENT_W-1:0] sum_r;
  logic done_r;

  // Copy each loaded column, and read it back beside its hard decisions
  assign ram_enable  = i_load_valid || (i_hard_valid && (i_hard_column >= COLUMN_W'(2)));
  assign ram_address = i_load_valid ? i_load_column : i_hard_column - COLUMN_W'(2);

  pbd_ram_sp #(
      .DEPTH       (LLR_COLUMNS),
      .WIDTH       (WORD_W),
      .READ_LATENCY(READ_LATENCY)
  ) u_copy (
      .i_clk       (i_clk),
      .i_enable    (ram_enable),
      .i_write     (i_load_valid),
      .i_address   (ram_address),
      .i_write_data(i_load_data),
      .o_read_data (ram_read_data)
  );

  // Delay the hard decisions to meet the read data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_valid_r <= '0;
      pending_last_r  <= '0;
    end else begin
      pending_valid_r <= {pending_valid_r[READ_LATENCY-2:0], i_hard_valid};
      pending_last_r  <= {pending_last_r[READ_LATENCY-2:0], i_hard_valid && i_hard_last};
    end
  end

  always_ff @(posedge i_clk) begin
    pending_punctured_r <= {pending_punctured_r[READ_LATENCY-2:0], i_hard_column < COLUMN_W'(2)};
    pending_bits_r[0]   <= i_hard_bits & i_lane_mask;
    for (int stage = 1; stage < READ_LATENCY; stage++) begin
      pending_bits_r[stage] <= pending_bits_r[stage-1];
    end
  end

  // Take the magnitude of every LLR whose sign disagrees with its decision
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tree_valid_r[0] <= 1'b0;
      tree_last_r[0]  <= 1'b0;
    end else begin
      tree_valid_r[0] <= pending_valid_r[READ_LATENCY-1];
      tree_last_r[0]  <= pending_last_r[READ_LATENCY-1];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      llr_t value;
      logic [MAGNITUDE_W-1:0] magnitude;
      logic disagrees;
      value = ram_read_data[lane*LLR_W+:LLR_W];
      magnitude = value[LLR_W-1] ? MAGNITUDE_W'(-value) : MAGNITUDE_W'(value);
      disagrees = i_lane_mask[lane] && !pending_punctured_r[READ_LATENCY-1]
          && (value[LLR_W-1] != pending_bits_r[READ_LATENCY-1][lane]);
      leaf_r[lane] <= disagrees ? TREE_W'(magnitude) : '0;
    end
  end

  // Add the lanes in a pipelined tree, one level a cycle. Each level is a packed register, so
  // that synthesis keeps the tree in flops instead of inferring a memory.
  for (genvar level = 1; level <= LEVELS; level++) begin : g_tree
    localparam int INPUTS = (LANES + (1 << (level - 1)) - 1) >> (level - 1);
    localparam int NODES = (INPUTS + 1) / 2;

    logic [INPUTS-1:0][TREE_W-1:0] previous;
    logic [ NODES-1:0][TREE_W-1:0] node_r;

    if (level == 1) begin : g_leaves
      assign previous = leaf_r;
    end else begin : g_nodes
      assign previous = g_tree[level-1].node_r;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tree_valid_r[level] <= 1'b0;
        tree_last_r[level]  <= 1'b0;
      end else begin
        tree_valid_r[level] <= tree_valid_r[level-1];
        tree_last_r[level]  <= tree_last_r[level-1];
      end
    end

    always_ff @(posedge i_clk) begin
      for (int node = 0; node < NODES; node++) begin
        if (2 * node + 1 < INPUTS) begin
          node_r[node] <= previous[2*node] + previous[2*node+1];
        end else begin
          node_r[node] <= previous[2*node];
        end
      end
    end
  end

  assign column_sum = g_tree[LEVELS].node_r[0];

  // Accumulate the columns of one decode
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r  <= '0;
      done_r <= 1'b0;
    end else begin
      done_r <= tree_valid_r[LEVELS] && tree_last_r[LEVELS];
      if (i_start) begin
        sum_r <= '0;
      end else if (tree_valid_r[LEVELS]) begin
        sum_r <= sum_r + DISAGREEMENT_W'(column_sum);
      end
    end
  end

  assign o_done = done_r;
  assign o_disagreement = sum_r;

`ifndef SYNTHESIS
  a_no_load_during_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load_valid && i_hard_valid));

  a_column_sum_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tree_valid_r[LEVELS] |-> 32'(column_sum) <= LANES * LLR_MAX);

  a_load_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load_valid |-> i_load_column < COLUMN_W'(LLR_COLUMNS));
`endif

endmodule
