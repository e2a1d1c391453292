// Symbol store for the fit over decoded symbols

module pbd_demap_store
  import pbd_pkg::*;
  import pbd_demap_pkg::*;
#(
    parameter int CONTEXTS = NUM_CONTEXTS
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_write_valid,
    input  ctx_t                               i_write_ctx,
    input  logic           [ DATA_COUNT_W-1:0] i_write_index,
    input  symbol_t                            i_write_symbol,
    input  logic                               i_read_valid,
    input  ctx_t                               i_read_ctx,
    input  logic           [STORE_INDEX_W-2:0] i_read_pair,
    output logic                               o_read_valid,
    output stored_symbol_t                     o_read_even,
    output stored_symbol_t                     o_read_odd
);

  localparam int CONTEXT_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam int PAIR_W = STORE_INDEX_W - 1;
  localparam int DEPTH = CONTEXTS << PAIR_W;
  localparam int ADDRESS_W = CONTEXT_W + PAIR_W;
  localparam int BIASED_W = SYMBOL_W + 1;
  localparam int ROUNDED_W = BIASED_W - STORE_ROUND_SHIFT;
  localparam int SYMBOL_MAX = (1 << (STORE_SYMBOL_W - 1)) - 1;

  logic write_even;
  logic write_odd;
  logic [ADDRESS_W-1:0] write_address;
  stored_symbol_t write_symbol;
  logic write_even_r;
  logic write_odd_r;
  logic [ADDRESS_W-1:0] even_address_r;
  logic [ADDRESS_W-1:0] odd_address_r;
  stored_symbol_t even_symbol_r;
  stored_symbol_t odd_symbol_r;
  logic read_valid_r;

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

  // Register the rounded symbol and its entry for the memory of its parity
  // Each memory gets registers of its own, because the ASAP7 build tiles each one from 128
  // macros and a shared register would drive 256 macro pins.
  assign write_even = i_write_valid && (i_write_index < DATA_COUNT_W'(STORE_LIMIT))
      && !i_write_index[0];
  assign write_odd = i_write_valid && (i_write_index < DATA_COUNT_W'(STORE_LIMIT))
      && i_write_index[0];
  assign write_address = {CONTEXT_W'(i_write_ctx), i_write_index[STORE_INDEX_W-1:1]};
  assign write_symbol.i = round_component(i_write_symbol.i);
  assign write_symbol.q = round_component(i_write_symbol.q);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_even_r <= 1'b0;
      write_odd_r  <= 1'b0;
    end else begin
      write_even_r <= write_even;
      write_odd_r  <= write_odd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_even) begin
      even_address_r <= write_address;
      even_symbol_r  <= write_symbol;
    end
    if (write_odd) begin
      odd_address_r <= write_address;
      odd_symbol_r  <= write_symbol;
    end
  end

  // Keep even and odd symbols apart, so that a pair is read in one cycle
  // Entries are never cleared, so a walk must read only entries that its own burst wrote since
  // the last reset.
  pbd_ram_1r1w #(
      .DEPTH       (DEPTH),
      .WIDTH       ($bits(stored_symbol_t)),
      .READ_LATENCY(STORE_READ_LATENCY)
  ) u_even (
      .i_clk          (i_clk),
      .i_write        (write_even_r),
      .i_write_address(even_address_r),
      .i_write_data   (even_symbol_r),
      .i_read         (i_read_valid),
      .i_read_address ({CONTEXT_W'(i_read_ctx), i_read_pair}),
      .o_read_data    (o_read_even)
  );

  pbd_ram_1r1w #(
      .DEPTH       (DEPTH),
      .WIDTH       ($bits(stored_symbol_t)),
      .READ_LATENCY(STORE_READ_LATENCY)
  ) u_odd (
      .i_clk          (i_clk),
      .i_write        (write_odd_r),
      .i_write_address(odd_address_r),
      .i_write_data   (odd_symbol_r),
      .i_read         (i_read_valid),
      .i_read_address ({CONTEXT_W'(i_read_ctx), i_read_pair}),
      .o_read_data    (o_read_odd)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= i_read_valid;
    end
  end

  assign o_read_valid = read_valid_r;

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
    assert (STORE_READ_LATENCY == 1)
    else $fatal(1, "pbd_demap_store: a read takes one memory cycle");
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
