// Decision-directed phase refinement for 16APSK

module pbd_track_dd
  import pbd_pkg::*;
  import pbd_symdp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Symbols after pilot interpolation
    input logic               i_valid,
    input symbol_beat_t       i_beat,
    input logic               i_first,
    input logic               i_refine,
    input logic         [7:0] i_gain,

    // Refined symbols
    output logic         o_valid,
    output symbol_beat_t o_beat
);

  localparam int SLOTS = DD_DELAY;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int UPDATE_W = 16;
  localparam int ERROR_LATENCY = 21;

  // Side data of a symbol on its way through the rotation
  typedef struct packed {
    symbol_beat_t beat;
    logic [SLOT_W-1:0] slot;
    logic refine;
  } entry_t;

  // Slot and segment of an update on its way back
  typedef struct packed {
    logic valid;
    logic [SLOT_W-1:0] slot;
    logic refine;
  } update_tag_t;

  logic [SYMBOL_INDEX_W-1:0] count_r;
  logic [PHASE_W-1:0] phase_r;
  logic [PHASE_W-1:0] phase_next;
  logic signed [UPDATE_W-1:0] slot_r[SLOTS];
  logic enter_r;
  entry_t enter_entry_r;
  logic [PHASE_W-1:0] enter_phase_r;
  logic rotated_valid;
  logic signed [SYMBOL_W+1:0] rotated_real;
  logic signed [SYMBOL_W+1:0] rotated_imag;
  entry_t rotated_entry;
  logic out_valid_r;
  symbol_beat_t out_beat_r;
  update_tag_t out_tag_r;
  logic phase_valid;
  logic [15:0] measured;
  update_tag_t tag_r[ERROR_LATENCY];
  logic signed [15:0] error_r;
  logic signed [UPDATE_W+8:0] update_product;
  logic [SLOT_W-1:0] read_slot;

  // Add the update of the symbol DD_DELAY places back, within the segment
  assign read_slot = count_r[SLOT_W-1:0];
  always_comb begin
    phase_next = phase_r;
    if (i_first) begin
      phase_next = '0;
    end else if (count_r >= SYMBOL_INDEX_W'(SLOTS)) begin
      phase_next = phase_r + PHASE_W'(slot_r[read_slot]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      phase_r <= '0;
      enter_r <= 1'b0;
    end else begin
      enter_r <= i_valid;
      if (i_valid) begin
        phase_r <= phase_next;
        count_r <= i_first ? SYMBOL_INDEX_W'(1) : count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    enter_entry_r.beat   <= i_beat;
    enter_entry_r.slot   <= i_first ? '0 : read_slot;
    enter_entry_r.refine <= i_refine && (i_beat.kind == SYM_DATA);
    enter_phase_r        <= phase_next;
  end

  // Rotate by the refinement phase
  pbd_symdp_rotate #(
      .IN_W (SYMBOL_W),
      .TAG_W($bits(entry_t))
  ) u_rotate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(enter_r),
      .i_real (enter_entry_r.beat.symbol.i),
      .i_imag (enter_entry_r.beat.symbol.q),
      .i_phase(enter_phase_r),
      .i_tag  (enter_entry_r),
      .o_valid(rotated_valid),
      .o_real (rotated_real),
      .o_imag (rotated_imag),
      .o_tag  (rotated_entry)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r     <= 1'b0;
      out_tag_r.valid <= 1'b0;
    end else begin
      out_valid_r     <= rotated_valid;
      out_tag_r.valid <= rotated_valid;
    end
    out_beat_r          <= rotated_entry.beat;
    out_beat_r.symbol.i <= saturate_symbol(40'(rotated_real));
    out_beat_r.symbol.q <= saturate_symbol(40'(rotated_imag));
    out_tag_r.slot      <= rotated_entry.slot;
    out_tag_r.refine    <= rotated_entry.refine;
  end

  // Measure the angle of the refined symbol
  pbd_track_cordic #(
      .IN_W      (CORR_W + 2),
      .ITERATIONS(16)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_valid_r),
      .i_real ((CORR_W + 2)'(out_beat_r.symbol.i)),
      .i_imag ((CORR_W + 2)'(out_beat_r.symbol.q)),
      .o_valid(phase_valid),
      .o_phase(measured)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < ERROR_LATENCY; stage++) begin
        tag_r[stage].valid <= 1'b0;
      end
    end else begin
      tag_r[0] <= out_tag_r;
      for (int stage = 1; stage < ERROR_LATENCY; stage++) begin
        tag_r[stage] <= tag_r[stage-1];
      end
    end
  end

  // Scale the angle by 12 so that every direction at 15 + 30k degrees lands on half a cycle, which
  // leaves 12 times the error to the nearest direction after subtracting half a cycle
  always_ff @(posedge i_clk) begin
    error_r <= $signed((measured << 3) + (measured << 2) - 16'h8000);
  end

  pbd_symdp_mult #(
      .A_W(UPDATE_W),
      .B_W(9)
  ) u_gain (
      .i_clk    (i_clk),
      .i_a      (error_r),
      .i_b      ($signed({1'b0, i_gain})),
      .o_product(update_product)
  );

  // Store the update in the slot of its symbol
  always_ff @(posedge i_clk) begin
    update_tag_t tag;
    tag = tag_r[ERROR_LATENCY-1];
    if (tag.valid) begin
      slot_r[tag.slot] <= tag.refine ? UPDATE_W'(update_product >>> DD_SHIFT) : '0;
    end
  end

  assign o_valid = out_valid_r;
  assign o_beat  = out_beat_r;

`ifndef SYNTHESIS
  localparam int SEGMENT_QUEUE_DEPTH = 64;
  localparam int SEGMENT_QUEUE_W = $clog2(SEGMENT_QUEUE_DEPTH);

  logic segment_r;
  logic segment_queue_r[SEGMENT_QUEUE_DEPTH];
  logic [SEGMENT_QUEUE_W-1:0] segment_write_r;
  logic [SEGMENT_QUEUE_W-1:0] segment_read_r;
  logic slot_segment_r[SLOTS];

  // Follow each symbol's segment in order to the store of its update, which keeps the
  // segment bit out of the datapath
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      segment_r       <= 1'b0;
      segment_write_r <= '0;
      segment_read_r  <= '0;
    end else begin
      if (i_valid) begin
        segment_r <= i_first ? !segment_r : segment_r;
        segment_queue_r[segment_write_r] <= i_first ? !segment_r : segment_r;
        segment_write_r <= segment_write_r + 1'b1;
      end
      if (tag_r[ERROR_LATENCY-1].valid) begin
        slot_segment_r[tag_r[ERROR_LATENCY-1].slot] <= segment_queue_r[segment_read_r];
        segment_read_r <= segment_read_r + 1'b1;
      end
    end
  end

  a_update_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !i_first && count_r >= SYMBOL_INDEX_W'(SLOTS) |-> slot_segment_r[read_slot] == segment_r);

  a_segment_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> segment_write_r + 1'b1 != segment_read_r);

  a_error_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_r[17].valid == phase_valid);
`endif

endmodule
