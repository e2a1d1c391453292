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
    input  logic            [  PASS_W-1:0] i_pass,
    output logic                           o_holds,
    output logic                           o_arrival,
    input  logic                           i_load,
    input  logic            [         2:0] i_qm,
    input  buffer_shape_t                  i_shape,
    input  row_position_t   [  QM_MAX-1:0] i_positions,
    input  logic                           i_fetch,
    output logic                           o_ready,
    input  logic                           i_step,
    output logic            [  QM_MAX-1:0] o_bits
);

  localparam int BANKS = 2;
  localparam int ROW_W = $clog2(QM_MAX);
  localparam int READ_LATENCY = 2;

  typedef logic [LANES-1:0] word_t;

  // Column writes
  logic column_valid_r[NUM_ENGINES];
  decoded_column_t column_r[NUM_ENGINES];
  logic [PASS_W-1:0] bank_pass_r[NUM_ENGINES][BANKS];
  logic bank_filled_r[NUM_ENGINES][BANKS];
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
  logic [READ_LATENCY-1:0] tag_valid_r;
  logic [ROW_W-1:0] tag_row_r[READ_LATENCY];

  logic [QM_MAX-1:0] row_active;
  logic [QM_MAX-1:0] wants;
  logic [QM_MAX-1:0] urgent;
  logic fetch;
  logic [ROW_W-1:0] fetch_row;
  logic arrival;
  logic [ROW_W-1:0] arrival_row;
  word_t arrival_word;
  row_step_t step[QM_MAX];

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

  // Register the columns and note the pass of each bank
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        column_valid_r[engine] <= 1'b0;
        for (int bank = 0; bank < BANKS; bank++) bank_filled_r[engine][bank] <= 1'b0;
      end
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        column_valid_r[engine] <= i_column_valid[engine];
        if (i_column_valid[engine]) begin
          bank_filled_r[engine][i_column[engine].pass[0]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      column_r[engine] <= i_column[engine];
      if (i_column_valid[engine])
        bank_pass_r[engine][i_column[engine].pass[0]] <= i_column[engine].pass;
    end
  end

  assign o_holds = bank_filled_r[i_engine][i_pass[0]]
      && (bank_pass_r[i_engine][i_pass[0]] == i_pass);
  assign o_arrival = i_column_valid[i_engine] && (i_column[i_engine].pass[0] == i_pass[0]);

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic write;
      logic read;
      assign write = i_rst_n && column_valid_r[engine] && (column_r[engine].pass[0] == 1'(bank));
      assign read  = fetch && (i_engine == ENGINE_W'(engine)) && (i_pass[0] == 1'(bank));

      pbd_ram_1r1w #(
          .DEPTH       (LLR_COLUMNS),
          .WIDTH       (LANES),
          .READ_LATENCY(READ_LATENCY)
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
  // Each row holds its current word and the next one and counts its reads in flight, so it never
  // asks for more than two. A row needs a new word at most every Zc symbols, which lets one port
  // serve four rows at a symbol a cycle for large Zc. Below a Zc of about 8, and at the short
  // column before the filler, a row can run dry and the walk stalls until its word arrives.
  // The row with no word at all goes first.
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

  assign arrival = tag_valid_r[READ_LATENCY-1];
  assign arrival_row = tag_row_r[READ_LATENCY-1];
  assign arrival_word = bank_data[i_engine][i_pass[0]];

  // Track the reads in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
    end else begin
      tag_valid_r <= {tag_valid_r[READ_LATENCY-2:0], fetch};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_row_r[0] <= fetch_row;
    for (int stage = 1; stage < READ_LATENCY; stage++) tag_row_r[stage] <= tag_row_r[stage-1];
  end

  // Take the bits of the current words and step the rows
  always_comb begin
    o_ready = 1'b1;
    for (int row = 0; row < QM_MAX; row++) begin
      step[row]   = row_step(position_r[row], shape_r);
      o_bits[row] = row_active[row] && current_word_r[row][position_r[row].lane];
      if (row_active[row] && !current_valid_r[row]) o_ready = 1'b0;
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
        logic pop;
        logic push;
        pop  = i_step && row_active[row] && step[row].leaving;
        push = arrival && (arrival_row == ROW_W'(row));
        in_flight_r[row] <= in_flight_r[row] + 2'(fetch && fetch_row == ROW_W'(row)) - 2'(push);
        if (pop) begin
          current_valid_r[row] <= next_valid_r[row] || push;
          next_valid_r[row] <= next_valid_r[row] && push;
        end else if (push) begin
          current_valid_r[row] <= 1'b1;
          next_valid_r[row] <= current_valid_r[row];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int row = 0; row < QM_MAX; row++) begin
      logic pop;
      logic push;
      pop  = i_step && row_active[row] && step[row].leaving;
      push = arrival && (arrival_row == ROW_W'(row));
      if (pop) begin
        current_word_r[row] <= next_valid_r[row] ? next_word_r[row] : arrival_word;
        if (push) next_word_r[row] <= arrival_word;
      end else if (push) begin
        if (current_valid_r[row]) next_word_r[row] <= arrival_word;
        else current_word_r[row] <= arrival_word;
      end
    end
  end

  // Load the first positions and advance them with every symbol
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
          if (row_active[row]) position_r[row] <= step[row].position;
        end
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar row = 0; row < QM_MAX; row++) begin : g_row_checks
    a_word_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arrival && arrival_row == ROW_W'(row) |-> !next_valid_r[row]
        || (i_step && row_active[row] && step[row].leaving));

    a_word_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arrival && arrival_row == ROW_W'(row) |-> in_flight_r[row] != '0);

    a_lane_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step && row_active[row] |-> position_r[row].lane < shape_r.zc
        && position_r[row].column < COLUMN_W'(LLR_COLUMNS));
  end

  a_step_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step |-> o_ready && !i_load);

  a_load_without_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> tag_valid_r == '0);

  a_engine_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_engine) < NUM_ENGINES);
`endif

endmodule
