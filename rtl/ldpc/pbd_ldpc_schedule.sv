// Layer schedule prefetch

module pbd_ldpc_schedule
  import pbd_pkg::*;
  import pbd_ldpc_pkg::*;
  import pbd_ldpc_schedule_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_start,
    input  logic                i_flush,
    input  logic   [ROWS_W-1:0] i_rows,
    input  logic   [ ILS_W-1:0] i_ils,
    input  logic   [  ZC_W-1:0] i_zc,
    input  logic   [ITER_W-1:0] i_iteration_limit,
    input  logic                i_take,
    output logic                o_head_valid,
    output entry_t              o_head
);

  localparam int PAYLOAD_W = $bits(entry_t);
  localparam int GROUP_LAYERS = 8;
  localparam int GROUPS = (SCHEDULE_LAYERS + GROUP_LAYERS - 1) / GROUP_LAYERS;

  logic [1:0] init_r;
  logic running_r;
  logic [SCHEDULE_LAYERS-1:0] used_r;
  logic [LAYER_W-1:0] first_layer_r;
  logic [LAYER_W-1:0] last_layer_r;
  logic [LAYER_W-1:0] layer_r;
  logic [LAYER_W-1:0] next_layer_r;
  logic [ENTRY_W-1:0] entry_r;
  logic [ENTRY_W-1:0] next_base_r;
  logic [POSITION_W-1:0] step_r;
  logic [POSITION_W-1:0] degree_r;
  logic [POSITION_W-1:0] next_degree_r;
  logic [ITER_W-1:0] iteration_r;
  logic [ITER_W-1:0] limit_r;
  logic [ILS_W-1:0] ils_r;

  logic advance;
  logic emit;
  logic step_last;
  logic iteration_end;
  logic [SCHEDULE_LAYERS-1:0] later_used;

  logic p1_valid_r;
  entry_t p1_entry_r;
  logic [SHIFT_W-1:0] p1_shift_r;
  logic reduced_valid;
  logic [SHIFT_W-1:0] reduced_shift;
  logic [PAYLOAD_W-1:0] reduced_payload;
  logic head_valid_r;
  entry_t head_r;

  assign advance = !head_valid_r || i_take;
  assign emit = advance && running_r;
  assign step_last = (step_r == degree_r - 1'b1);
  assign iteration_end = step_last && (layer_r == last_layer_r);

  // Find the lowest set bit. Each bit checks the groups of eight below it and the
  // bits below it in its own group, so the search is a few OR levels deep.
  function automatic logic [LAYER_W-1:0] first_set(input logic [SCHEDULE_LAYERS-1:0] layers);
    logic [GROUPS*GROUP_LAYERS-1:0] padded;
    logic [GROUPS-1:0] group_any;
    logic [LAYER_W-1:0] found;
    padded = (GROUPS * GROUP_LAYERS)'(layers);
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group] = |padded[group*GROUP_LAYERS+:GROUP_LAYERS];
    end

    found = '0;
    for (int layer = 0; layer < SCHEDULE_LAYERS; layer++) begin
      logic below;
      below = 1'b0;
      for (int group = 0; group < layer / GROUP_LAYERS; group++) begin
        below = below | group_any[group];
      end
      for (int lower = (layer / GROUP_LAYERS) * GROUP_LAYERS; lower < layer; lower++) begin
        below = below | padded[lower];
      end
      if (padded[layer] && !below) begin
        found = found | LAYER_W'(layer);
      end
    end
    return found;
  endfunction

  // Mark the used layers after the current one
  always_comb begin
    for (int layer = 0; layer < SCHEDULE_LAYERS; layer++) begin
      later_used[layer] = used_r[layer] && (LAYER_W'(layer) > layer_r);
    end
  end

  // Walk the used layers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      init_r <= '0;
      running_r <= 1'b0;
      used_r <= '0;
      first_layer_r <= '0;
      last_layer_r <= '0;
      layer_r <= '0;
      next_layer_r <= '0;
      entry_r <= '0;
      next_base_r <= '0;
      step_r <= '0;
      degree_r <= '0;
      next_degree_r <= '0;
      iteration_r <= '0;
      limit_r <= '0;
      ils_r <= '0;
    end else begin
      next_layer_r  <= (|later_used) ? first_set(later_used) : first_layer_r;
      next_base_r   <= LAYER_BASE[next_layer_r];
      next_degree_r <= LAYER_DEGREE[next_layer_r];

      if (i_start) begin
        for (int layer = 0; layer < SCHEDULE_LAYERS; layer++) begin
          used_r[layer] <= (LAYER_ROW[layer] < i_rows);
        end
        last_layer_r <= LAST_LAYER[i_rows];
        limit_r <= i_iteration_limit;
        ils_r <= i_ils;
        iteration_r <= '0;
        init_r <= 2'd1;
      end else if (init_r == 2'd1) begin
        init_r <= 2'd2;
        first_layer_r <= first_set(used_r);
      end else if (init_r == 2'd2) begin
        init_r <= '0;
        running_r <= 1'b1;
        layer_r <= first_layer_r;
        entry_r <= LAYER_BASE[first_layer_r];
        degree_r <= LAYER_DEGREE[first_layer_r];
        step_r <= '0;
      end else if (emit) begin
        if (step_last) begin
          layer_r  <= next_layer_r;
          entry_r  <= next_base_r;
          degree_r <= next_degree_r;
          step_r   <= '0;
        end else begin
          entry_r <= entry_r + 1'b1;
          step_r  <= step_r + 1'b1;
        end

        if (iteration_end) begin
          iteration_r <= iteration_r + 1'b1;
          if (iteration_r + 1'b1 == limit_r) begin
            running_r <= 1'b0;
          end
        end
      end
    end
  end

  // Look up the circulant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      p1_valid_r <= 1'b0;
    end else if (advance) begin
      p1_valid_r <= emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      p1_entry_r.column <= ENTRY_COLUMN[entry_r];
      p1_entry_r.shift <= '0;
      p1_entry_r.row <= LAYER_ROW[layer_r];
      p1_entry_r.position <= step_r;
      p1_entry_r.writeback <= ENTRY_WRITEBACK[entry_r];
      p1_entry_r.degree <= degree_r;
      p1_entry_r.first <= (step_r == '0);
      p1_entry_r.last <= step_last;
      p1_entry_r.iteration_last <= iteration_end;
      p1_entry_r.iteration <= iteration_r;
      p1_shift_r <= ENTRY_SHIFT[entry_r][ils_r];
    end
  end

  // Reduce the shift modulo Zc
  pbd_ldpc_shift_reduce #(
      .PAYLOAD_W(PAYLOAD_W)
  ) u_reduce (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_flush  (i_flush),
      .i_enable (advance),
      .i_valid  (p1_valid_r),
      .i_value  (p1_shift_r),
      .i_payload(p1_entry_r),
      .i_modulus(i_zc),
      .o_valid  (reduced_valid),
      .o_value  (reduced_shift),
      .o_payload(reduced_payload)
  );

  // Hold the head until the issue takes it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_valid_r <= 1'b0;
    end else if (advance) begin
      head_valid_r <= reduced_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      head_r <= reduced_payload;
      head_r.shift <= reduced_shift;
    end
  end

  assign o_head_valid = head_valid_r;
  assign o_head = head_r;

`ifndef SYNTHESIS
  a_take_needs_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> head_valid_r);

  a_rows_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> (i_rows >= ROWS_W'(BG2_CORE_ROWS)) && (i_rows <= ROWS_W'(BG2_ROWS)));

  a_limit_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> (i_iteration_limit >= ITER_W'(1)) &&
      (i_iteration_limit <= ITER_W'(MAX_ITERATIONS)));

  a_layer_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit |-> used_r[layer_r]);
`endif

endmodule
