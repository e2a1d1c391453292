// Symbol store for the fit over decoded symbols

module pbd_demap_store
  import pbd_pkg::*;
  import pbd_demap_pkg::*;
#(
    parameter int CONTEXTS = NUM_CONTEXTS
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_write_valid,
    input  ctx_t                                  i_write_ctx,
    input  logic            [   DATA_COUNT_W-1:0] i_write_index,
    input  symbol_t                               i_write_symbol,
    input  logic                                  i_read_valid,
    input  ctx_t                                  i_read_ctx,
    input  logic            [SEGMENT_INDEX_W-1:0] i_read_segment,
    output logic                                  o_read_valid,
    output stored_segment_t                       o_read_symbols
);

  localparam int CONTEXT_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam int DEPTH = CONTEXTS * FIT_SEGMENTS;
  localparam int ADDRESS_W = $clog2(DEPTH);
  localparam int BIASED_W = SYMBOL_W + 1;
  localparam int ROUNDED_W = BIASED_W - STORE_ROUND_SHIFT;
  localparam int SYMBOL_MAX = (1 << (STORE_SYMBOL_W - 1)) - 1;

  logic [ADDRESS_W-1:0] write_address;
  logic [ADDRESS_W-1:0] read_address;
  logic [FIT_SEGMENT_W-1:0] write_group;
  logic write_stored;
  stored_symbol_t write_symbol;
  logic [1:0] read_valid_r;

  // Round one component to the store's resolution
  function automatic logic signed [STORE_SYMBOL_W-1:0] round_component(input symbol_comp_t value);
    logic signed [ BIASED_W-1:0] biased;
    logic signed [ROUNDED_W-1:0] rounded;
    biased  = BIASED_W'(value) + BIASED_W'(1 << (STORE_ROUND_SHIFT - 1));
    rounded = ROUNDED_W'(biased >>> STORE_ROUND_SHIFT);
    if (rounded > ROUNDED_W'(SYMBOL_MAX)) return STORE_SYMBOL_W'(SYMBOL_MAX);
    if (rounded < -ROUNDED_W'(SYMBOL_MAX)) return -STORE_SYMBOL_W'(SYMBOL_MAX);
    return STORE_SYMBOL_W'(rounded);
  endfunction

  // Place symbol j in group j mod 32 at the entry of its segment
  assign write_group = i_write_index[FIT_SEGMENT_W-1:0];
  assign write_address = ADDRESS_W'({
    CONTEXT_W'(i_write_ctx), i_write_index[STORE_INDEX_W-1:FIT_SEGMENT_W]
  });
  assign read_address = ADDRESS_W'({CONTEXT_W'(i_read_ctx), i_read_segment});
  assign write_stored = i_write_valid && (i_write_index < DATA_COUNT_W'(STORE_LIMIT));
  assign write_symbol.i = round_component(i_write_symbol.i);
  assign write_symbol.q = round_component(i_write_symbol.q);

  // Give every group registers of its own
  // One register cannot drive the address pins of the 256 macros that the ASAP7 build tiles
  // the store from within the clock, so each group registers its own copy of the write and of
  // the read, and the copies are kept apart in synthesis. The read therefore takes one cycle
  // more than the memory.
  for (genvar group = 0; group < FIT_SEGMENT; group++) begin : g_group
    logic write_r;
    logic read_r;
    logic [ADDRESS_W-1:0] write_address_r;
    logic [ADDRESS_W-1:0] read_address_r;
    stored_symbol_t write_symbol_r;

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        write_r <= 1'b0;
        read_r  <= 1'b0;
      end else begin
        write_r <= write_stored && (write_group == FIT_SEGMENT_W'(group));
        read_r  <= i_read_valid;
      end
    end

    (* keep *)
    always_ff @(posedge i_clk) begin
      write_address_r <= write_address;
      read_address_r  <= read_address;
      write_symbol_r  <= write_symbol;
    end

    pbd_ram_1r1w #(
        .DEPTH       (DEPTH),
        .WIDTH       ($bits(stored_symbol_t)),
        .READ_LATENCY(1)
    ) u_memory (
        .i_clk          (i_clk),
        .i_write        (write_r),
        .i_write_address(write_address_r),
        .i_write_data   (write_symbol_r),
        .i_read         (read_r),
        .i_read_address (read_address_r),
        .o_read_data    (o_read_symbols[group])
    );
  end

  // Follow the reads through the group registers and the memories
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) read_valid_r <= '0;
    else read_valid_r <= {read_valid_r[0], i_read_valid};
  end

  assign o_read_valid = read_valid_r[1];

`ifndef SYNTHESIS
  logic order_known_r[CONTEXTS];
  logic [DATA_COUNT_W-1:0] next_index_r[CONTEXTS];

  // Track the next index of every ctx for the order check
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) order_known_r[ctx] <= 1'b0;
    end else if (i_write_valid) begin
      order_known_r[CONTEXT_W'(i_write_ctx)] <= 1'b1;
      next_index_r[CONTEXT_W'(i_write_ctx)]  <= i_write_index + 1'b1;
    end
  end

  initial begin
    assert (STORE_READ_LATENCY == 2)
    else $fatal(1, "pbd_demap_store: a read takes the group register and one memory cycle");
    assert (FIT_SEGMENTS << FIT_SEGMENT_W == STORE_LIMIT)
    else $fatal(1, "pbd_demap_store: the stored symbols must fill whole segments");
  end

  a_write_ctx_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write_valid |-> 32'(i_write_ctx) < CONTEXTS);

  a_read_ctx_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read_valid |-> 32'(i_read_ctx) < CONTEXTS);

  a_write_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write_valid && i_write_index != '0 && order_known_r[CONTEXT_W'(i_write_ctx)]
      |-> i_write_index == next_index_r[CONTEXT_W'(i_write_ctx)]);

  a_symbol_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write_valid |-> write_symbol.i >= -STORE_SYMBOL_W'(SYMBOL_MAX)
      && write_symbol.q >= -STORE_SYMBOL_W'(SYMBOL_MAX));
`endif

endmodule
