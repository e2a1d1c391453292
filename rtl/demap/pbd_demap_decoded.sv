// Decoded-bit banks and the segment bits of the walk's rows

module pbd_demap_decoded
  import pbd_pkg::*;
  import pbd_demap_pkg::*;
#(
    localparam int ENGINE_W  = $clog2(NUM_ENGINES),
    localparam int SEGMENT_N = 32,
    localparam int COUNT_W   = $clog2(SEGMENT_N) + 1
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_column_valid [NUM_ENGINES],
    input  decoded_column_t                               i_column       [NUM_ENGINES],
    input  logic                                          i_load,
    input  logic            [ENGINE_W-1:0]                i_engine,
    input  logic                                          i_bank,
    input  logic            [         2:0]                i_qm,
    input  buffer_shape_t                                 i_shape,
    input  row_position_t   [  QM_MAX-1:0]                i_positions,
    input  logic            [ COUNT_W-1:0]                i_segments,
    output logic                                          o_segment_valid,
    input  logic                                          i_segment_ready,
    output logic            [  QM_MAX-1:0][SEGMENT_N-1:0] o_segment_bits,
    output logic                                          o_idle
);

  localparam int BANKS = 2;
  localparam int WORD_W = LANES;
  localparam int WORDS = LLR_COLUMNS;
  localparam int ADDRESS_W = $clog2(WORDS);
  localparam int FLAT_W = $clog2(WORDS * WORD_W);
  localparam int BIT_W = $clog2(WORD_W);
  localparam int LENGTH_W = $clog2(WORD_W + 1);
  localparam int ROW_BITS = 512;
  localparam int FILL_W = $clog2(ROW_BITS + 1);
  localparam int ROW_W = $clog2(QM_MAX);
  localparam int READ_LATENCY = 2;
  localparam int TAG_STAGES = READ_LATENCY + 1;
  localparam int LOAD_STAGES = 4;
  localparam int HALF_W = ZC_W / 2;
  localparam int POINTS = QM_MAX + 2;
  localparam int FILLER_POINT = QM_MAX;
  localparam int PARITY_POINT = QM_MAX + 1;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [FLAT_W-1:0] flat_t;

  // Flat buffer position with its bank word and the word's first position
  typedef struct packed {
    flat_t flat;
    logic [ADDRESS_W-1:0] word;
    flat_t base;
  } place_t;

  typedef struct packed {
    logic [LENGTH_W-1:0] length;
    place_t after;
  } chunk_t;

  typedef struct packed {
    logic [BIT_W-1:0] offset;
    logic [LENGTH_W-1:0] length;
  } tag_t;

  typedef struct packed {
    logic take;
    logic [ROW_W-1:0] row;
    logic [FILL_W-1:0] reserved;
  } candidate_t;

  // Column packing
  logic column_valid_r[NUM_ENGINES];
  decoded_column_t column_r[NUM_ENGINES];
  logic [ADDRESS_W-1:0] pack_word_r[NUM_ENGINES];
  logic [BIT_W-1:0] pack_fill_r[NUM_ENGINES];
  word_t pack_bits_r[NUM_ENGINES];
  logic flush_valid_r[NUM_ENGINES];
  logic flush_bank_r[NUM_ENGINES];
  logic [ADDRESS_W-1:0] flush_word_r[NUM_ENGINES];
  word_t flush_bits_r[NUM_ENGINES];
  logic write_now[NUM_ENGINES];
  logic flush_next[NUM_ENGINES];
  logic [ADDRESS_W-1:0] write_word[NUM_ENGINES];
  word_t write_bits[NUM_ENGINES];
  logic [ADDRESS_W-1:0] carry_word[NUM_ENGINES];
  logic [BIT_W-1:0] carry_fill[NUM_ENGINES];
  word_t carry_bits[NUM_ENGINES];
  logic bank_write[NUM_ENGINES][BANKS];
  word_t bank_data[NUM_ENGINES][BANKS];

  // Walk set-up
  logic [LOAD_STAGES-1:0] load_r;
  logic [ENGINE_W-1:0] engine_r;
  logic bank_r;
  logic [2:0] qm_r;
  buffer_shape_t shape_r;
  row_position_t position_r[QM_MAX];
  logic [COUNT_W-1:0] segments_r;
  logic [COLUMN_W-1:0] point_column[POINTS];
  logic [ZC_W-1:0] point_lane[POINTS];
  logic [COLUMN_W+HALF_W-1:0] low_r[POINTS];
  logic [COLUMN_W+ZC_W-HALF_W-1:0] high_r[POINTS];
  logic [ZC_W-1:0] lane_r[POINTS];
  flat_t point_flat_r[POINTS];
  logic [ADDRESS_W-1:0] point_word_r[POINTS];
  flat_t point_base_r[POINTS];
  flat_t buffer_end_r;
  place_t parity_place;
  place_t first_place[QM_MAX];

  // Row fetch
  logic run_r;
  logic prime;
  logic [COUNT_W-1:0] sent_r;
  logic [QM_MAX-1:0] row_active;
  place_t place_r[QM_MAX];
  logic [LENGTH_W-1:0] length_r[QM_MAX];
  place_t after_r[QM_MAX];
  chunk_t chunk_ahead[QM_MAX];
  logic [FILL_W-1:0] reserved_r[QM_MAX];
  logic [FILL_W:0] taken[QM_MAX];
  logic [QM_MAX-1:0] can_take;
  logic [QM_MAX-1:0] same_word[QM_MAX];
  candidate_t candidate[ROW_W+1][QM_MAX];
  logic [ROW_W-1:0] choice;
  logic [QM_MAX-1:0] subscribe;
  logic read;
  logic [ADDRESS_W-1:0] read_word;
  logic read_r;
  logic [ADDRESS_W-1:0] read_word_r;
  logic [TAG_STAGES-1:0] tag_valid_r[QM_MAX];
  tag_t tag_r[QM_MAX][TAG_STAGES];
  word_t read_data;

  // Row bits
  logic piece_valid_r[QM_MAX];
  logic [LENGTH_W-1:0] piece_length_r[QM_MAX];
  word_t piece_r[QM_MAX];
  logic [FILL_W-1:0] held_r[QM_MAX];
  logic [ROW_BITS-1:0] row_bits_r[QM_MAX];
  logic segment_valid;
  logic pop;

  // Chunk of consecutive positions that one word read gives a row
  // A chunk ends at the word end, at the filler start (the next one is the first parity
  // position) or at the buffer end (the next one is position 0).
  function automatic chunk_t chunk_at(input place_t place, input logic has_filler,
                                      input flat_t filler_start, input flat_t buffer_end,
                                      input place_t parity);
    chunk_t chunk;
    flat_t  word_end;
    logic   filler_hit;
    logic   end_hit;
    flat_t  limit;
    word_end = place.base + flat_t'(WORD_W);
    filler_hit = has_filler && place.flat < filler_start && filler_start <= word_end;
    end_hit = buffer_end <= word_end;
    if (filler_hit) begin
      limit = filler_start;
      chunk.after = parity;
    end else if (end_hit) begin
      limit = buffer_end;
      chunk.after = '0;
    end else begin
      limit = word_end;
      chunk.after.flat = word_end;
      chunk.after.word = place.word + 1'b1;
      chunk.after.base = word_end;
    end
    chunk.length = LENGTH_W'(limit - place.flat);
    return chunk;
  endfunction

  // Later candidate only when it can take and has fewer bits reserved
  function automatic candidate_t emptier(input candidate_t first, input candidate_t second);
    if (second.take && (!first.take || second.reserved < first.reserved)) return second;
    return first;
  endfunction

  // Register the columns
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

  // Pack the lanes of every column behind those of the previous one
  // Column c takes flat positions c Zc to c Zc + Zc - 1, so one word of 192 positions fills at
  // most once a column. The last column writes its partial word at once. When it also fills a
  // word, the rest follows a cycle later from the flush register, while the engine's next pass
  // already writes the other bank.
  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      logic fresh;
      logic last;
      logic [BIT_W-1:0] fill;
      logic [BIT_W:0] total;
      word_t lanes;
      logic [2*WORD_W-1:0] merged;
      fresh = (column_r[engine].column == '0);
      last = (column_r[engine].column == COLUMN_W'(LLR_COLUMNS - 1));
      fill = fresh ? '0 : pack_fill_r[engine];
      lanes = column_r[engine].bits & ~({WORD_W{1'b1}} << column_r[engine].zc);
      merged = {word_t'(0), (fresh ? word_t'(0) : pack_bits_r[engine])}
          | ({word_t'(0), lanes} << fill);
      total = (BIT_W + 1)'(fill) + (BIT_W + 1)'(column_r[engine].zc);
      write_word[engine] = fresh ? '0 : pack_word_r[engine];
      write_bits[engine] = merged[WORD_W-1:0];
      if (total >= (BIT_W + 1)'(WORD_W)) begin
        write_now[engine]  = column_valid_r[engine];
        flush_next[engine] = column_valid_r[engine] && last && total != (BIT_W + 1)'(WORD_W);
        carry_word[engine] = write_word[engine] + 1'b1;
        carry_fill[engine] = BIT_W'(total - (BIT_W + 1)'(WORD_W));
        carry_bits[engine] = merged[2*WORD_W-1:WORD_W];
      end else begin
        write_now[engine]  = column_valid_r[engine] && last;
        flush_next[engine] = 1'b0;
        carry_word[engine] = write_word[engine];
        carry_fill[engine] = BIT_W'(total);
        carry_bits[engine] = merged[WORD_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) flush_valid_r[engine] <= 1'b0;
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        flush_valid_r[engine] <= flush_next[engine];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (column_valid_r[engine]) begin
        pack_word_r[engine] <= carry_word[engine];
        pack_fill_r[engine] <= carry_fill[engine];
        pack_bits_r[engine] <= carry_bits[engine];
      end
      flush_bank_r[engine] <= column_r[engine].pass[0];
      flush_word_r[engine] <= carry_word[engine];
      flush_bits_r[engine] <= carry_bits[engine];
    end
  end

  // Keep one bank for each engine and pass parity
  // Both ports are gated with the reset, because the registers that drive them hold random
  // values until its first edge, and the wrapper checks every enabled address.
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic pack_write;
      logic flush_write;
      logic bank_read;
      assign pack_write = write_now[engine] && (column_r[engine].pass[0] == 1'(bank));
      assign flush_write = flush_valid_r[engine] && (flush_bank_r[engine] == 1'(bank));
      assign bank_write[engine][bank] = i_rst_n && (pack_write || flush_write);
      assign bank_read = i_rst_n && read_r && (engine_r == ENGINE_W'(engine))
          && (bank_r == 1'(bank));

      pbd_ram_1r1w #(
          .DEPTH       (WORDS),
          .WIDTH       (WORD_W),
          .READ_LATENCY(READ_LATENCY)
      ) u_bank (
          .i_clk          (i_clk),
          .i_write        (bank_write[engine][bank]),
          .i_write_address(flush_write ? flush_word_r[engine] : write_word[engine]),
          .i_write_data   (flush_write ? flush_bits_r[engine] : write_bits[engine]),
          .i_read         (bank_read),
          .i_read_address (read_word_r),
          .o_read_data    (bank_data[engine][bank])
      );
    end
  end

  // Latch the walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r <= '0;
    end else begin
      load_r <= {load_r[LOAD_STAGES-2:0], i_load};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      engine_r <= i_engine;
      bank_r <= i_bank;
      qm_r <= i_qm;
      shape_r <= i_shape;
      segments_r <= i_segments;
      for (int row = 0; row < QM_MAX; row++) position_r[row] <= i_positions[row];
    end
  end

  // Turn the first positions, the filler start and the parity start into flat positions
  always_comb begin
    for (int row = 0; row < QM_MAX; row++) begin
      point_column[row] = position_r[row].column;
      point_lane[row]   = position_r[row].lane;
    end
    point_column[FILLER_POINT] = shape_r.filler_column;
    point_lane[FILLER_POINT]   = shape_r.filler_lane;
    point_column[PARITY_POINT] = COLUMN_W'(INFO_BUFFER_COLUMNS);
    point_lane[PARITY_POINT]   = '0;
  end

  // Multiply each column by the two halves of Zc, then add the halves and the lane
  always_ff @(posedge i_clk) begin
    for (int point = 0; point < POINTS; point++) begin
      low_r[point]  <= point_column[point] * shape_r.zc[HALF_W-1:0];
      high_r[point] <= point_column[point] * shape_r.zc[ZC_W-1:HALF_W];
      lane_r[point] <= point_lane[point];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int point = 0; point < POINTS; point++) begin
      point_flat_r[point] <= (flat_t'(high_r[point]) << HALF_W) + flat_t'(low_r[point])
          + flat_t'(lane_r[point]);
    end
  end

  // Divide by the word width as (p >> 6) * 171 >> 9, exact below 32,768
  always_ff @(posedge i_clk) begin
    for (int point = 0; point < POINTS; point++) begin
      logic [FLAT_W-7:0] high;
      logic [FLAT_W+2:0] scaled;
      high = point_flat_r[point][FLAT_W-1:6];
      scaled = ((FLAT_W + 3)'(high) << 7) + ((FLAT_W + 3)'(high) << 5)
          + ((FLAT_W + 3)'(high) << 3) + ((FLAT_W + 3)'(high) << 1) + (FLAT_W + 3)'(high);
      point_word_r[point] <= ADDRESS_W'(scaled >> 9);
      point_base_r[point] <= (flat_t'(ADDRESS_W'(scaled >> 9)) << 7)
          + (flat_t'(ADDRESS_W'(scaled >> 9)) << 6);
    end
    buffer_end_r <= (flat_t'(shape_r.zc) << 5) + (flat_t'(shape_r.zc) << 4)
        + (flat_t'(shape_r.zc) << 1);
  end

  // Flat positions are ready from load stage 2, words and bases from stage 3
  assign parity_place = '{
          flat: point_flat_r[PARITY_POINT],
          word: point_word_r[PARITY_POINT],
          base: point_base_r[PARITY_POINT]
      };

  always_comb begin
    for (int row = 0; row < QM_MAX; row++) begin
      first_place[row] = '{
          flat: point_flat_r[row],
          word: point_word_r[row],
          base: point_base_r[row]
      };
    end
  end

  // Step the rows chunk by chunk
  assign prime = load_r[LOAD_STAGES-1];

  always_comb begin
    for (int row = 0; row < QM_MAX; row++) begin
      row_active[row] = (3'(row) < qm_r);
      chunk_ahead[row] = chunk_at(
        prime ? first_place[row] : after_r[row],
        shape_r.has_filler,
        point_flat_r[FILLER_POINT],
        buffer_end_r,
        parity_place
      );
    end
  end

  // Read the word that the emptiest row needs and give it to every row that needs it
  // A row takes a chunk only when the chunk fits beside what it holds and awaits, so an
  // arriving chunk always has room. Ties go to the lower row. The rows are compared in a tree,
  // and the word matches of every pair of rows are formed beside it, to keep the choice short.
  always_comb begin
    candidate = '{default: '0};
    for (int row = 0; row < QM_MAX; row++) begin
      taken[row] = (FILL_W + 1)'(reserved_r[row]) + (FILL_W + 1)'(length_r[row]);
      can_take[row] = run_r && row_active[row] && sent_r != segments_r
          && taken[row] <= (FILL_W + 1)'(ROW_BITS);
      candidate[0][row] = '{take: can_take[row], row: ROW_W'(row), reserved: reserved_r[row]};
      for (int other = 0; other < QM_MAX; other++) begin
        same_word[row][other] = (place_r[row].word == place_r[other].word);
      end
    end
    for (int level = 1; level <= ROW_W; level++) begin
      for (int node = 0; node < (QM_MAX >> level); node++) begin
        candidate[level][node] = emptier(candidate[level-1][2*node], candidate[level-1][2*node+1]);
      end
    end
    choice = candidate[ROW_W][0].row;
    read = (can_take != '0);
    read_word = place_r[choice].word;
    for (int row = 0; row < QM_MAX; row++) begin
      subscribe[row] = can_take[row] && same_word[row][choice];
    end
  end

  // Run from the stage that has the word of every point until the last segment is taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_load) begin
      run_r  <= 1'b0;
      sent_r <= '0;
    end else begin
      if (prime) begin
        run_r <= 1'b1;
      end else if (pop && sent_r + 1'b1 == segments_r) begin
        run_r <= 1'b0;
      end
      if (pop) sent_r <= sent_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int row = 0; row < QM_MAX; row++) begin
      if (prime) begin
        place_r[row]  <= first_place[row];
        length_r[row] <= chunk_ahead[row].length;
        after_r[row]  <= chunk_ahead[row].after;
      end else if (subscribe[row]) begin
        place_r[row]  <= after_r[row];
        length_r[row] <= chunk_ahead[row].length;
        after_r[row]  <= chunk_ahead[row].after;
      end
    end
  end

  // Register the read ahead of the bank address pins
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_load) begin
      read_r <= 1'b0;
    end else begin
      read_r <= read;
    end
  end

  always_ff @(posedge i_clk) begin
    read_word_r <= read_word;
  end

  // Follow every read with the offset and length of each row's chunk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_load) begin
      for (int row = 0; row < QM_MAX; row++) tag_valid_r[row] <= '0;
    end else begin
      for (int row = 0; row < QM_MAX; row++) begin
        tag_valid_r[row] <= {tag_valid_r[row][TAG_STAGES-2:0], subscribe[row]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int row = 0; row < QM_MAX; row++) begin
      tag_r[row][0] <= '{
          offset: BIT_W'(place_r[row].flat - place_r[row].base),
          length: length_r[row]
      };
      for (int stage = 1; stage < TAG_STAGES; stage++) tag_r[row][stage] <= tag_r[row][stage-1];
    end
  end

  assign read_data = bank_data[engine_r][bank_r];

  // Cut each row's chunk out of the word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_load) begin
      for (int row = 0; row < QM_MAX; row++) piece_valid_r[row] <= 1'b0;
    end else begin
      for (int row = 0; row < QM_MAX; row++) begin
        piece_valid_r[row] <= tag_valid_r[row][TAG_STAGES-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int row = 0; row < QM_MAX; row++) begin
      tag_t tag;
      tag = tag_r[row][TAG_STAGES-1];
      piece_length_r[row] <= tag.length;
      piece_r[row] <= (read_data >> tag.offset) & ~({WORD_W{1'b1}} << tag.length);
    end
  end

  // Deliver a segment once every row holds 32 bits
  always_comb begin
    segment_valid = run_r && sent_r != segments_r;
    for (int row = 0; row < QM_MAX; row++) begin
      if (row_active[row] && held_r[row] < FILL_W'(SEGMENT_N)) segment_valid = 1'b0;
      o_segment_bits[row] = row_active[row] ? row_bits_r[row][SEGMENT_N-1:0] : '0;
    end
  end

  assign pop = segment_valid && i_segment_ready;
  assign o_segment_valid = segment_valid;
  assign o_idle = !run_r && (load_r == '0);

  // Append the chunks behind the held bits and drop a segment when it is taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_load) begin
      for (int row = 0; row < QM_MAX; row++) begin
        held_r[row] <= '0;
        reserved_r[row] <= '0;
      end
    end else begin
      for (int row = 0; row < QM_MAX; row++) begin
        held_r[row] <= held_r[row] + (piece_valid_r[row] ? FILL_W'(piece_length_r[row]) : '0)
            - (pop ? FILL_W'(SEGMENT_N) : '0);
        if (subscribe[row]) begin
          reserved_r[row] <= FILL_W'(taken[row]) - (pop ? FILL_W'(SEGMENT_N) : '0);
        end else begin
          reserved_r[row] <= reserved_r[row] - (pop ? FILL_W'(SEGMENT_N) : '0);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int row = 0; row < QM_MAX; row++) begin
      logic [ROW_BITS-1:0] kept;
      logic [  FILL_W-1:0] fill;
      kept = pop ? (row_bits_r[row] >> SEGMENT_N) : row_bits_r[row];
      fill = held_r[row] - (pop ? FILL_W'(SEGMENT_N) : '0);
      if (i_load) begin
        row_bits_r[row] <= '0;
      end else if (piece_valid_r[row]) begin
        row_bits_r[row] <= kept | (ROW_BITS'(piece_r[row]) << fill);
      end else begin
        row_bits_r[row] <= kept;
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar row = 0; row < QM_MAX; row++) begin : g_row_checks
    a_piece_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      piece_valid_r[row] |-> (FILL_W + 1)'(held_r[row]) + (FILL_W + 1)'(piece_length_r[row])
        <= (FILL_W + 1)'(ROW_BITS) + (pop ? (FILL_W + 1)'(SEGMENT_N) : '0));

    a_held_within_reserved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r[row] <= reserved_r[row]);

    a_chunk_not_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      subscribe[row] |-> length_r[row] != '0 && place_r[row].flat < buffer_end_r);

    a_first_position_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load && 3'(row) < i_qm |-> i_positions[row].lane < i_shape.zc
        && i_positions[row].column < COLUMN_W'(LLR_COLUMNS));
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine_checks
    a_one_write_a_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_now[engine] && flush_valid_r[engine] |-> column_r[engine].pass[0]
        != flush_bank_r[engine]);

    a_walked_bank_untouched :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (run_r || load_r[LOAD_STAGES-1:1] != '0) && engine_r == ENGINE_W'(engine)
        |-> !bank_write[engine][bank_r]);
  end

  a_load_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> o_idle);

  a_segments_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load |-> i_segments != '0 && i_segments <= COUNT_W'(SEGMENT_N));

  a_segment_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_segment_valid && !i_segment_ready |=> o_segment_valid && $stable(
      o_segment_bits
  ));

  a_engine_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> 32'(i_engine) < NUM_ENGINES);
`endif

endmodule
