// Descriptor field checks and code parameters

module pbd_timeplan_check
  import pbd_pkg::*;
  import pbd_timeplan_pkg::*;
#(
    parameter int CARRIERS = NUM_CARRIERS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic  [          31:0]      i_frame_period,
    input time_t                       i_frame_reference,
    input logic  [UW_ENTRIES-1:0][7:0] i_uw_length,

    input  logic      i_desc_valid,
    output logic      o_desc_ready,
    input  desc_raw_t i_desc,

    output logic     o_checked_valid,
    input  logic     i_checked_ready,
    output checked_t o_checked,

    output logic o_idle
);

  // Stages that take a late result. A quotient is taken 2 + QUOTIENT_W stages after its
  // dividend, and the pilot product three stages after the pilot block count.
  localparam int PILOT_QUOTIENT_W = 8;
  localparam int COLUMN_QUOTIENT_W = 6;
  localparam int CLAMP_STAGE = 7;
  localparam int PILOT_STAGE = 1 + PILOT_QUOTIENT_W + 2;
  localparam int TOTAL_STAGE = PILOT_STAGE + 3;
  localparam int SPAN_STAGE = TOTAL_STAGE + 1;
  localparam int ROWS_STAGE = CLAMP_STAGE + COLUMN_QUOTIENT_W + 2;
  localparam int STAGES = ROWS_STAGE + 1;

  check_work_t work_r[1:STAGES];
  check_work_t work_nxt[1:STAGES];
  logic [STAGES:1] valid_r;
  logic advance;

  // Frame boundary test for rate changes
  logic is_rate;
  logic frame_busy;
  logic frame_done;
  logic frame_on_boundary;
  logic frame_ready_r;
  logic frame_ok_r;
  logic frame_start;
  logic take;

  // Sub-unit results
  logic [PILOT_QUOTIENT_W-1:0] pilot_blocks;
  logic pilot_overflow;
  logic [COLUMN_QUOTIENT_W-1:0] column_quotient;
  logic column_overflow_unused;
  logic [11:0] pilot_product_a_r;
  logic [11:0] pilot_product_b_r;

  logic [7:0] byte_value[DESC_BYTES];

  assign advance = !valid_r[STAGES] || i_checked_ready;
  assign is_rate = i_desc.data[7:0] == TYPE_RATE_CHANGE;
  assign frame_start = i_desc_valid && is_rate && !frame_ready_r && !frame_busy;
  assign o_desc_ready = advance && (!is_rate || frame_ready_r);
  assign take = i_desc_valid && o_desc_ready;

  pbd_timeplan_frame_check u_frame_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (frame_start),
      .i_time       (i_desc.data[191:128]),
      .i_reference  (i_frame_reference),
      .i_period     (i_frame_period),
      .o_busy       (frame_busy),
      .o_done       (frame_done),
      .o_on_boundary(frame_on_boundary)
  );

  // Hold the frame result until the descriptor moves on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_ready_r <= 1'b0;
      frame_ok_r    <= 1'b0;
    end else if (take) begin
      frame_ready_r <= 1'b0;
    end else if (frame_done) begin
      frame_ready_r <= 1'b1;
      frame_ok_r    <= frame_on_boundary;
    end
  end

  for (genvar index = 0; index < DESC_BYTES; index++) begin : g_byte
    assign byte_value[index] = i_desc.data[8*index+:8];
  end

  pbd_timeplan_divide #(
      .DIVIDEND_W(14),
      .DIVISOR_W (9),
      .QUOTIENT_W(PILOT_QUOTIENT_W)
  ) u_pilot_divide (
      .i_clk     (i_clk),
      .i_advance (advance),
      .i_dividend(work_r[1].rec.data_symbols),
      .i_divisor (work_r[1].rec.pilot_pitch),
      .o_quotient(pilot_blocks),
      .o_overflow(pilot_overflow)
  );

  pbd_timeplan_divide #(
      .DIVIDEND_W(14),
      .DIVISOR_W (8),
      .QUOTIENT_W(COLUMN_QUOTIENT_W)
  ) u_column_divide (
      .i_clk     (i_clk),
      .i_advance (advance),
      .i_dividend(work_r[CLAMP_STAGE].coded_span[13:0]),
      .i_divisor (work_r[CLAMP_STAGE].rec.code.zc),
      .o_quotient(column_quotient),
      .o_overflow(column_overflow_unused)
  );

  // Multiply pilot blocks by block length over two register stages
  always_ff @(posedge i_clk) begin
    if (advance) begin
      pilot_product_a_r <= work_r[PILOT_STAGE].rec.pilot_blocks * work_r[PILOT_STAGE].rec.pilot_length;
      pilot_product_b_r <= pilot_product_a_r;
    end
  end

  always_comb begin
    logic [15:0] payload;
    logic [15:0] symbols;
    logic [15:0] pitch;
    logic [2:0] qm;
    logic [KPRIME_W-1:0] kprime;
    logic [11:0] threshold;
    logic [LIFT_SIZES-1:0] fit;
    logic [LIFT_SIZES-1:0] first_fit;
    logic bad;
    logic [15:0] total;

    for (int stage = 1; stage <= STAGES; stage++) begin
      work_nxt[stage] = (stage == 1) ? '0 : work_r[stage-1];
    end

    // Unpack the fields
    payload = {byte_value[11], byte_value[10]};
    symbols = {byte_value[13], byte_value[12]};
    pitch = {byte_value[9], byte_value[8]};
    qm = bits_per_symbol(modulation_e'(byte_value[4][1:0]));
    work_nxt[1].rec.index = i_desc.index;
    work_nxt[1].rec.type_byte = byte_value[0];
    work_nxt[1].rec.carrier = byte_value[1][CARRIER_W-1:0];
    work_nxt[1].rec.tag = {byte_value[3], byte_value[2]};
    work_nxt[1].rec.event_time = i_desc.data[191:128];
    work_nxt[1].rec.modulation = modulation_e'(byte_value[4][1:0]);
    work_nxt[1].rec.rate_index = byte_value[5][RATE_INDEX_W-1:0];
    work_nxt[1].rec.uw_index = byte_value[6][UW_INDEX_W-1:0];
    work_nxt[1].rec.uw_length = i_uw_length[byte_value[6][UW_INDEX_W-1:0]];
    work_nxt[1].rec.pilot_length = byte_value[7][3:0];
    work_nxt[1].rec.pilot_pitch = pitch[8:0];
    work_nxt[1].rec.data_symbols = symbols[13:0];
    work_nxt[1].rec.rate_k = byte_value[4][2:0];
    work_nxt[1].rec.rate_enable = byte_value[4] != '0;
    kprime = KPRIME_W'(payload) + KPRIME_W'(CRC_W);
    work_nxt[1].rec.code.payload_bits = payload[KPRIME_W-1:0];
    work_nxt[1].rec.code.kprime = kprime;
    work_nxt[1].rec.code.qm = qm;
    case (qm)
      3'd2: work_nxt[1].rec.code.e_bits = {symbols[14:0], 1'b0};
      3'd3: work_nxt[1].rec.code.e_bits = {symbols[14:0], 1'b0} + symbols;
      default: work_nxt[1].rec.code.e_bits = {symbols[13:0], 2'b0};
    endcase

    // Check the fields of each kind
    bad = 1'b0;
    if (32'(byte_value[1]) >= CARRIERS) bad = 1'b1;
    if (byte_value[0] == TYPE_BURST) begin
      work_nxt[1].rec.kind = KIND_BURST;
      if (byte_value[4] > 8'd2) bad = 1'b1;
      if (32'(byte_value[5]) >= APSK_TABLES) bad = 1'b1;
      if (32'(byte_value[6]) >= UW_ENTRIES) bad = 1'b1;
      if (byte_value[7] == '0 || 32'(byte_value[7]) > PILOT_LENGTH_MAX) bad = 1'b1;
      if (pitch == '0 || 32'(pitch) > PILOT_PITCH_MAX) bad = 1'b1;
      if (32'(payload) < PAYLOAD_MIN || 32'(payload) > PAYLOAD_MAX) bad = 1'b1;
      if (symbols == '0 || 32'(symbols) > MAX_DATA_SYMBOLS) bad = 1'b1;
      if ({byte_value[15], byte_value[14]} != '0) bad = 1'b1;
    end else if (byte_value[0] == TYPE_RATE_CHANGE) begin
      work_nxt[1].rec.kind = KIND_RATE;
      if (byte_value[4] == 8'd1 || 32'(byte_value[4]) > RATE_K_MAX) bad = 1'b1;
      if (i_desc.data[127:40] != '0) bad = 1'b1;
      if (!frame_ok_r) bad = 1'b1;
    end else begin
      work_nxt[1].rec.kind = KIND_OTHER;
      bad = 1'b1;
    end
    if (i_desc.data[255:192] != '0) bad = 1'b1;
    work_nxt[1].rec.field_invalid = bad;

    // Pick the base graph columns, check against the UW length
    if (work_r[1].rec.code.kprime > KPRIME_W'(640)) begin
      work_nxt[2].kb = 4'd10;
    end else if (work_r[1].rec.code.kprime > KPRIME_W'(560)) begin
      work_nxt[2].kb = 4'd9;
    end else if (work_r[1].rec.code.kprime > KPRIME_W'(192)) begin
      work_nxt[2].kb = 4'd8;
    end else begin
      work_nxt[2].kb = 4'd6;
    end
    work_nxt[2].ten_kprime = {work_r[1].rec.code.kprime, 3'b0} + {2'b0, work_r[1].rec.code.kprime, 1'b0};
    work_nxt[2].nine_e = {1'b0, work_r[1].rec.code.e_bits, 3'b0} + 20'(work_r[1].rec.code.e_bits);
    work_nxt[2].base_symbols = 16'(work_r[1].rec.uw_length) + 16'(work_r[1].rec.data_symbols);
    if (work_r[1].rec.kind == KIND_BURST) begin
      if (work_r[1].rec.uw_length < 8'(UW_MIN_SYMBOLS) || work_r[1].rec.uw_length > 8'(UW_MAX_SYMBOLS)) begin
        work_nxt[2].rec.field_invalid = 1'b1;
      end
      if (work_r[1].rec.pilot_pitch > {work_r[1].rec.uw_length, 1'b0}) begin
        work_nxt[2].rec.field_invalid = 1'b1;
      end
    end

    // Check the rate limit, compare with every lifting size
    if (work_r[2].rec.kind == KIND_BURST && 20'(work_r[2].ten_kprime) > work_r[2].nine_e) begin
      work_nxt[3].rec.field_invalid = 1'b1;
    end
    for (int size = 0; size < LIFT_SIZES; size++) begin
      case (work_r[2].kb)
        4'd10: threshold = 12'(10 * int'(LIFT_Z[size]));
        4'd9: threshold = 12'(9 * int'(LIFT_Z[size]));
        4'd8: threshold = 12'(8 * int'(LIFT_Z[size]));
        default: threshold = 12'(6 * int'(LIFT_Z[size]));
      endcase
      work_nxt[3].zc_fit[size] = 12'(work_r[2].rec.code.kprime) <= threshold;
    end

    // Pick the smallest lifting size that fits. The fit flags rise with the size, so the first
    // set flag is found without a priority chain.
    fit = work_r[3].zc_fit;
    fit[LIFT_SIZES-1] = 1'b1;
    first_fit = fit & ~(fit << 1);
    work_nxt[4].rec.code.zc = '0;
    work_nxt[4].rec.code.ils = '0;
    work_nxt[4].ten_zc = '0;
    work_nxt[4].rec.code.ncb = '0;
    for (int size = 0; size < LIFT_SIZES; size++) begin
      if (first_fit[size]) begin
        work_nxt[4].rec.code.zc = work_nxt[4].rec.code.zc | LIFT_Z[size];
        work_nxt[4].rec.code.ils = work_nxt[4].rec.code.ils | LIFT_SET[size];
        work_nxt[4].ten_zc = work_nxt[4].ten_zc | 12'(10 * int'(LIFT_Z[size]));
        work_nxt[4].rec.code.ncb = work_nxt[4].rec.code.ncb | NCB_W'(50 * int'(LIFT_Z[size]));
      end
    end

    // Count the filler bits
    work_nxt[5].rec.code.filler = KPRIME_W'(work_r[4].ten_zc - 12'(work_r[4].rec.code.kprime));

    // Count the coded bits that reach the circular buffer
    work_nxt[6].coded_span = 17'(work_r[5].rec.code.e_bits) + 17'(work_r[5].rec.code.filler);
    if (work_r[CLAMP_STAGE-1].coded_span > 17'(work_r[CLAMP_STAGE-1].rec.code.ncb)) begin
      work_nxt[CLAMP_STAGE].coded_span = 17'(work_r[CLAMP_STAGE-1].rec.code.ncb);
    end

    // Take the pilot block count
    work_nxt[PILOT_STAGE].rec.pilot_blocks = pilot_blocks;
    if (work_r[PILOT_STAGE-1].rec.kind == KIND_BURST && pilot_overflow) begin
      work_nxt[PILOT_STAGE].rec.field_invalid = 1'b1;
    end

    // Add up the symbols, derive the spans
    work_nxt[TOTAL_STAGE].total_wide = 17'(work_r[TOTAL_STAGE-1].base_symbols)
        + 17'(pilot_product_b_r);
    total = work_r[SPAN_STAGE-1].total_wide[15:0];
    work_nxt[SPAN_STAGE].rec.total_symbols = total;
    work_nxt[SPAN_STAGE].rec.sample_count = total + total
        + 16'(WINDOW_LEAD_SAMPLES + WINDOW_TAIL_SAMPLES - 1);
    work_nxt[SPAN_STAGE].rec.end_span = total + total - 16'd2;
    work_nxt[SPAN_STAGE].rec.edge_span = total + total + 16'(WINDOW_TAIL_SAMPLES - 2);
    if (work_r[SPAN_STAGE-1].rec.kind == KIND_BURST
        && work_r[SPAN_STAGE-1].total_wide < 17'(MIN_BURST_SYMBOLS)) begin
      work_nxt[SPAN_STAGE].rec.field_invalid = 1'b1;
    end

    // Find the rows used from the last transmitted column
    if (column_quotient <= 6'd12) begin
      work_nxt[ROWS_STAGE].rec.code.rows = ROWS_W'(BG2_CORE_ROWS);
    end else begin
      work_nxt[ROWS_STAGE].rec.code.rows = ROWS_W'(column_quotient - 6'd8);
    end

    // Look up the decode cost
    work_nxt[STAGES].rec.cost = DECODE_COST[work_r[STAGES-1].rec.code.rows];
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      for (int stage = 1; stage <= STAGES; stage++) begin
        work_r[stage] <= work_nxt[stage];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (advance) begin
      valid_r <= {valid_r[STAGES-1:1], take};
    end
  end

  assign o_checked_valid = valid_r[STAGES];
  assign o_checked = work_r[STAGES].rec;
  assign o_idle = (valid_r == '0) && !frame_busy && !frame_ready_r;

`ifndef SYNTHESIS
  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_checked_valid && !i_checked_ready |=> o_checked_valid && $stable(
      o_checked
  ));
`endif

endmodule
