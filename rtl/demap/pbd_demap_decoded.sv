// Decoded-bit banks and the column words of the walk's rows

module pbd_demap_decoded
  import pbd_pkg::*;
  import pbd_demap_pkg::*;
#(
    localparam int ENGINE_W = $clog2(NUM_ENGINES)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_column_valid[NUM_ENGINES],
    input  decoded_column_t                i_column      [NUM_ENGINES],
    input  logic            [ENGINE_W-1:0] i_engine,
    input  logic                           i_bank,
    input  logic                           i_load,
    input  logic            [         2:0] i_qm,
    input  buffer_shape_t                  i_shape,
    input  row_position_t   [  QM_MAX-1:0] i_positions,
    input  logic                           i_fetch,
    output logic                           o_ready,
    input  logic                           i_step,
    output logic            [  QM_MAX-1:0] o_even_bits,
    output logic            [  QM_MAX-1:0] o_odd_bits
);

  localparam int BANKS = 2;
  localparam int ROW_W = $clog2(QM_MAX);

  typedef logic [LANES-1:0] word_t;

  // Column writes
  logic column_valid_r[NUM_ENGINES];
  decoded_column_t column_r[NUM_ENGINES];
  word_t bank_data[NUM_ENGINES][BANKS];

  // Row words
  logic [2:0] qm_r;
  buffer_shape_t shape_r;
  row_position_t position_r[QM_MAX];
  logic [COLUMN_W-1:0] fetch_column_r[QM_MAX];
  logic [1:0] in_flight_r[QM_MAX];
  logic current_valid_r[QM_MAX];
  logic next_valid_r[QM_MAX];
  word_t current_word_r[QM_MAX];
  word_t next_word_r[QM_MAX];
  logic tag_valid_r;
  logic [ROW_W-1:0] tag_row_r;

  logic [QM_MAX-1:0] row_active;
  logic [QM_MAX-1:0] wants;
  logic [QM_MAX-1:0] urgent;
  logic fetch;
  logic [ROW_W-1:0] fetch_row;
  logic arrival;
  word_t arrival_word;
  row_step_t first_step[QM_MAX];
  row_step_t second_step[QM_MAX];
  logic [1:0] pops[QM_MAX];

  // Column that a row enters after leaving the given one
  function automatic logic [COLUMN_W-1:0] column_after(input logic [COLUMN_W-1:0] column,
                                                       input buffer_shape_t shape);
    row_position_t last;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the column of the step is needed
    row_step_t after;
    /* verilator lint_on UNUSEDSIGNAL */
    last.column = column;
    if (shape.has_filler && shape.filler_lane != '0 && column == shape.filler_column) begin
      last.lane = shape.filler_lane - 1'b1;
    end else begin
      last.lane = shape.zc - 1'b1;
    end
    after = row_step(last, shape);
    return after.position.column;
  endfunction

  // Register the columns into the bank of their pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) column_valid_r[engine] <= 1'b0;
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        column_valid_r[engine] <= i_column_valid[engine];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) column_r[engine] <= i_column[engine];
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic write;
      logic read;
      assign write = i_rst_n && column_valid_r[engine] && (column_r[engine].pass[0] == 1'(bank));
      assign read  = fetch && (i_engine == ENGINE_W'(engine)) && (i_bank == 1'(bank));

      pbd_ram_1r1w #(
          .DEPTH       (LLR_COLUMNS),
          .WIDTH       (LANES),
          .READ_LATENCY(1)
      ) u_bank (
          .i_clk          (i_clk),
          .i_write        (write),
          .i_write_address(column_r[engine].column),
          .i_write_data   (column_r[engine].bits),
          .i_read         (read),
          .i_read_address (fetch_column_r[fetch_row]),
          .o_read_data    (bank_data[engine][bank])
      );
    end
  end

  // Prefetch column words through the bank's one read port
  // Each row holds its current word and the next one and counts its read in flight, so it never
  // asks for more than two. A row takes a new word at most once in Zc / 2 cycles, so one port
  // keeps four rows going at a pair of symbols a cycle from a Zc of about 12. Below that, and at
  // the short column before the filler, a row can run dry and the walk stalls until its word
  // arrives. A row without a word goes first.
  always_comb begin
    fetch_row = '0;
    for (int row = 0; row < QM_MAX; row++) begin
      logic [2:0] held;
      row_active[row] = (3'(row) < qm_r);
      held = 3'(current_valid_r[row]) + 3'(next_valid_r[row]) + 3'(in_flight_r[row]);
      wants[row] = i_fetch && row_active[row] && (held < 3'd2);
      urgent[row] = wants[row] && (held == 3'd0);
    end
    for (int row = QM_MAX - 1; row >= 0; row--) begin
      if (wants[row] && urgent == '0) fetch_row = ROW_W'(row);
      if (urgent[row]) fetch_row = ROW_W'(row);
    end
    fetch = (wants != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= 1'b0;
    end else begin
      tag_valid_r <= fetch;
    end
  end

  always_ff @(posedge i_clk) begin
    tag_row_r <= fetch_row;
  end

  assign arrival = tag_valid_r;
  assign arrival_word = bank_data[i_engine][i_bank];

  // Take two positions of every row a step
  // The second position lies in the next word when the first one leaves its column, and it
  // then sits in lane 0. A column of one lane at the filler start can make a row leave twice.
  always_comb begin
    o_ready = 1'b1;
    for (int row = 0; row < QM_MAX; row++) begin
      first_step[row] = row_step(position_r[row], shape_r);
      second_step[row] = row_step(first_step[row].position, shape_r);
      pops[row] = 2'(first_step[row].leaving) + 2'(second_step[row].leaving);
      o_even_bits[row] = row_active[row] && current_word_r[row][position_r[row].lane];
      o_odd_bits[row] = row_active[row] && (first_step[row].leaving ? next_word_r[row][0]
          : current_word_r[row][first_step[row].position.lane]);
      if (row_active[row] && (!current_valid_r[row]
          || (first_step[row].leaving && !next_valid_r[row]))) begin
        o_ready = 1'b0;
      end
    end
  end

  // Keep two words a row, filled in column order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int row = 0; row < QM_MAX; row++) begin
        current_valid_r[row] <= 1'b0;
        next_valid_r[row] <= 1'b0;
        in_flight_r[row] <= '0;
      end
    end else if (i_load) begin
      for (int row = 0; row < QM_MAX; row++) begin
        current_valid_r[row] <= 1'b0;
        next_valid_r[row] <= 1'b0;
        in_flight_r[row] <= '0;
      end
    end else begin
      for (int row = 0; row < QM_MAX; row++) begin
        logic push;
        logic current_valid;
        logic next_valid;
        push = arrival && (tag_row_r == ROW_W'(row));
        current_valid = current_valid_r[row];
        next_valid = next_valid_r[row];
        if (i_step && row_active[row] && pops[row] == 2'd1) begin
          current_valid = next_valid;
          next_valid = 1'b0;
        end else if (i_step && row_active[row] && pops[row] == 2'd2) begin
          current_valid = 1'b0;
          next_valid = 1'b0;
        end
        if (push && current_valid) next_valid = 1'b1;
        if (push) current_valid = 1'b1;
        current_valid_r[row] <= current_valid;
        next_valid_r[row] <= next_valid;
        in_flight_r[row] <= in_flight_r[row] + 2'(fetch && fetch_row == ROW_W'(row)) - 2'(push);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int row = 0; row < QM_MAX; row++) begin
      logic push;
      logic current_valid;
      push = arrival && (tag_row_r == ROW_W'(row));
      current_valid = current_valid_r[row];
      if (i_step && row_active[row] && pops[row] == 2'd1) begin
        current_word_r[row] <= next_word_r[row];
        current_valid = next_valid_r[row];
      end else if (i_step && row_active[row] && pops[row] == 2'd2) begin
        current_valid = 1'b0;
      end
      if (push && current_valid) next_word_r[row] <= arrival_word;
      if (push && !current_valid) current_word_r[row] <= arrival_word;
    end
  end

  // Load the first positions and advance them with every step
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      qm_r <= i_qm;
      shape_r <= i_shape;
      for (int row = 0; row < QM_MAX; row++) begin
        position_r[row] <= i_positions[row];
        fetch_column_r[row] <= i_positions[row].column;
      end
    end else begin
      if (fetch) fetch_column_r[fetch_row] <= column_after(fetch_column_r[fetch_row], shape_r);
      if (i_step) begin
        for (int row = 0; row < QM_MAX; row++) begin
          if (row_active[row]) position_r[row] <= second_step[row].position;
        end
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar row = 0; row < QM_MAX; row++) begin : g_row_checks
    a_word_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arrival && tag_row_r == ROW_W'(row) |-> !next_valid_r[row]
        || (i_step && row_active[row] && pops[row] != '0));

    a_word_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arrival && tag_row_r == ROW_W'(row) |-> in_flight_r[row] != '0);

    a_lane_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step && row_active[row] |-> position_r[row].lane < shape_r.zc
        && position_r[row].column < COLUMN_W'(LLR_COLUMNS));
  end

  a_step_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step |-> o_ready && !i_load);

  a_load_without_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !tag_valid_r);

  a_engine_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_engine) < NUM_ENGINES);
`endif

endmodule
