// LLR buffer bank

module pbd_raterec_bank
  import pbd_pkg::*;
  import pbd_demap_pkg::*;
#(
    parameter int BUFFERS = NUM_LLR_BUFFERS,
    parameter int COLUMN_LANES = LANES
) (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  logic                                               i_word_valid,
    output logic                                               o_word_ready,
    input  column_header_t                                     i_word,
    input  logic           [      COLUMN_LANES-1:0]            i_word_mask,
    input  logic           [      COLUMN_LANES-1:0][LLR_W-1:0] i_word_data,
    output logic                                               o_marker_valid,
    output marker_t                                            o_marker,
    input  logic                                               i_shape_valid,
    input  llrbuf_t                                            i_shape_buffer,
    input  buffer_shape_t                                      i_shape,
    input  buffer_state_e                                      i_buffer_state[    BUFFERS],
    input  logic                                               i_read_valid  [NUM_ENGINES],
    input  llrbuf_t                                            i_read_buffer [NUM_ENGINES],
    input  logic           [          COLUMN_W-1:0]            i_read_column [NUM_ENGINES],
    output logic           [COLUMN_LANES*LLR_W-1:0]            o_read_data   [NUM_ENGINES],
    output logic                                               o_idle
);

  // Index the buffer arrays with BUFFER_W bits, because a reduced build has fewer buffers than
  // llrbuf_t can name
  localparam int BUFFER_W = $clog2(BUFFERS);

  typedef struct packed {
    logic marker;
    marker_t tag;
    logic [COLUMN_W-1:0] column;
    logic [COLUMN_LANES-1:0] mask;
    logic [COLUMN_LANES-1:0][LLR_W-1:0] data;
  } column_word_t;

  typedef struct packed {
    logic valid;
    logic need_read;
    column_word_t word;
  } stage_t;

  typedef logic [COLUMN_LANES-1:0][LLR_W-1:0] llr_word_t;

  stage_t w0_r, w0_nxt;
  stage_t w1_r;
  stage_t w2_r;
  stage_t w3_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The last stage only feeds the merge forward path
  stage_t w4_r;
  /* verilator lint_on UNUSEDSIGNAL */
  llr_word_t old_r;
  llr_word_t merged_nxt;
  llr_word_t w3_merged_r;
  llr_word_t w4_merged_r;

  logic [LLR_COLUMNS-1:0] written_r[BUFFERS], written_nxt[BUFFERS];
  buffer_shape_t shape_r[BUFFERS];

  logic w0_conflict;
  logic w0_advance;
  logic w0_reads;
  logic w3_writes;
  logic forward3;
  logic forward4;

  logic ram_enable[BUFFERS];
  logic ram_write[BUFFERS];
  logic [$clog2(LLR_COLUMNS)-1:0] ram_address[BUFFERS];
  llr_word_t ram_read_data[BUFFERS];

  llrbuf_t read_buffer_r[NUM_ENGINES];
  logic read_written_r[NUM_ENGINES];
  logic [COLUMN_LANES-1:0] read_filler_r[NUM_ENGINES], read_filler_nxt[NUM_ENGINES];
  llr_word_t read_data_r[NUM_ENGINES], read_data_nxt[NUM_ENGINES];

  // Hold a read while the same buffer is written two stages ahead
  assign w3_writes = w3_r.valid && !w3_r.word.marker;
  assign w0_reads = w0_r.valid && !w0_r.word.marker && w0_r.need_read;
  assign w0_conflict = w0_reads && w3_writes && (w3_r.word.tag.buffer == w0_r.word.tag.buffer);
  assign w0_advance = w0_r.valid && !w0_conflict;
  assign o_word_ready = !w0_r.valid || w0_advance;

  // Accept a word and mark its column written
  always_comb begin
    w0_nxt = w0_r;
    written_nxt = written_r;
    if (w0_advance) w0_nxt.valid = 1'b0;
    if (i_word_valid && o_word_ready) begin
      w0_nxt.valid = 1'b1;
      w0_nxt.word = {i_word, i_word_mask, i_word_data};
      w0_nxt.need_read = written_r[BUFFER_W'(i_word.tag.buffer)][i_word.column];
      if (!i_word.marker) written_nxt[BUFFER_W'(i_word.tag.buffer)][i_word.column] = 1'b1;
    end
    if (i_shape_valid) written_nxt[BUFFER_W'(i_shape_buffer)] = '0;
  end

  // Merge the new lanes into the stored column
  assign forward3 = w3_writes && w3_r.word.tag.buffer == w2_r.word.tag.buffer
      && w3_r.word.column == w2_r.word.column;
  assign forward4 = w4_r.valid && !w4_r.word.marker && w4_r.word.tag.buffer == w2_r.word.tag.buffer
      && w4_r.word.column == w2_r.word.column;

  always_comb begin
    for (int lane = 0; lane < COLUMN_LANES; lane++) begin
      llr_t base;
      if (forward3) base = w3_merged_r[lane];
      else if (forward4) base = w4_merged_r[lane];
      else if (w2_r.need_read) base = old_r[lane];
      else base = '0;
      merged_nxt[lane] = w2_r.word.mask[lane] ? llr_add(base, w2_r.word.data[lane]) : base;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w0_r.valid <= 1'b0;
      w1_r.valid <= 1'b0;
      w2_r.valid <= 1'b0;
      w3_r.valid <= 1'b0;
      w4_r.valid <= 1'b0;
      for (int b = 0; b < BUFFERS; b++) begin
        written_r[b] <= '0;
      end
    end else begin
      w0_r.valid <= w0_nxt.valid;
      w1_r.valid <= w0_advance;
      w2_r.valid <= w1_r.valid;
      w3_r.valid <= w2_r.valid;
      w4_r.valid <= w3_r.valid;
      written_r  <= written_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    w0_r.need_read <= w0_nxt.need_read;
    w0_r.word <= w0_nxt.word;
    w1_r.need_read <= w0_r.need_read;
    w1_r.word <= w0_r.word;
    w2_r.need_read <= w1_r.need_read;
    w2_r.word <= w1_r.word;
    w3_r.need_read <= w2_r.need_read;
    w3_r.word <= w2_r.word;
    w4_r.need_read <= w3_r.need_read;
    w4_r.word <= w3_r.word;
    old_r <= ram_read_data[BUFFER_W'(w1_r.word.tag.buffer)];
    w3_merged_r <= merged_nxt;
    w4_merged_r <= w3_merged_r;
  end

  // Keep each buffer's filler shape
  always_ff @(posedge i_clk) begin
    if (i_shape_valid) shape_r[BUFFER_W'(i_shape_buffer)] <= i_shape;
  end

  // Give each buffer's port to its owner
  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    always_comb begin
      ram_enable[b]  = 1'b0;
      ram_write[b]   = 1'b0;
      ram_address[b] = '0;
      if (w3_writes && w3_r.word.tag.buffer == llrbuf_t'(b)) begin
        ram_enable[b]  = 1'b1;
        ram_write[b]   = 1'b1;
        ram_address[b] = $bits(ram_address[b])'(w3_r.word.column);
      end else if (w0_reads && w0_advance && w0_r.word.tag.buffer == llrbuf_t'(b)) begin
        ram_enable[b]  = 1'b1;
        ram_address[b] = $bits(ram_address[b])'(w0_r.word.column);
      end else begin
        for (int e = NUM_ENGINES - 1; e >= 0; e--) begin
          if (i_read_valid[e] && i_read_buffer[e] == llrbuf_t'(b)) begin
            ram_enable[b]  = 1'b1;
            ram_address[b] = $bits(ram_address[b])'(i_read_column[e]);
          end
        end
      end
    end

    pbd_ram_sp #(
        .DEPTH       (LLR_COLUMNS),
        .WIDTH       (COLUMN_LANES * LLR_W),
        .READ_LATENCY(1)
    ) u_buffer (
        .i_clk       (i_clk),
        .i_enable    (ram_enable[b]),
        .i_write     (ram_write[b]),
        .i_address   (ram_address[b]),
        .i_write_data(w3_merged_r),
        .o_read_data (ram_read_data[b])
    );
  end

  // Build the filler lanes of a requested column
  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      buffer_shape_t shape;
      logic [COLUMN_W-1:0] column;
      shape  = shape_r[BUFFER_W'(i_read_buffer[e])];
      column = i_read_column[e];
      for (int lane = 0; lane < COLUMN_LANES; lane++) begin
        logic in_column;
        in_column = (ZC_W'(lane) < shape.zc);
        read_filler_nxt[e][lane] = shape.has_filler && in_column
            && column < COLUMN_W'(INFO_BUFFER_COLUMNS)
            && (column > shape.filler_column
                || (column == shape.filler_column && ZC_W'(lane) >= shape.filler_lane));
      end
    end
  end

  // Return the column two cycles after the request
  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      for (int lane = 0; lane < COLUMN_LANES; lane++) begin
        if (read_filler_r[e][lane]) read_data_nxt[e][lane] = llr_t'(LLR_MAX);
        else if (read_written_r[e])
          read_data_nxt[e][lane] = ram_read_data[BUFFER_W'(read_buffer_r[e])][lane];
        else read_data_nxt[e][lane] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      read_buffer_r[e] <= i_read_buffer[e];
      read_written_r[e] <= written_r[BUFFER_W'(i_read_buffer[e])][i_read_column[e]];
      read_filler_r[e] <= read_filler_nxt[e];
      read_data_r[e] <= read_data_nxt[e];
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      o_read_data[e] = read_data_r[e];
    end
  end

  assign o_marker_valid = w3_r.valid && w3_r.word.marker;
  assign o_marker = w3_r.word.tag;
  assign o_idle = !w0_r.valid && !w1_r.valid && !w2_r.valid && !w3_r.valid;

`ifndef SYNTHESIS
  a_write_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w3_writes |-> i_buffer_state[BUFFER_W'(w3_r.word.tag.buffer)] == BUF_WRITE);

  a_shape_buffer_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_shape_valid |-> 32'(i_shape_buffer) < BUFFERS);

  a_word_not_discarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_word_valid && !i_word.marker |-> !i_word.tag.discard);

  a_column_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_word_valid && !i_word.marker |-> i_word.column < COLUMN_W'(LLR_COLUMNS));

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_read_check
    a_read_decoding :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_valid[e] |-> i_buffer_state[BUFFER_W'(i_read_buffer[e])] == BUF_DECODE
        && i_read_column[e] < COLUMN_W'(LLR_COLUMNS));
  end

  a_engines_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read_valid[0] && i_read_valid[NUM_ENGINES-1] && NUM_ENGINES > 1
      |-> i_read_buffer[0] != i_read_buffer[NUM_ENGINES-1]);
`endif

endmodule
