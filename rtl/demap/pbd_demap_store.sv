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
    input  logic           [STORE_INDEX_W-1:0] i_read_index,
    output logic                               o_read_valid,
    output logic                               o_read_fresh,
    output stored_symbol_t                     o_read_symbol
);

  localparam int CONTEXT_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam int TABLE_PAGES = STORE_LIMIT >> STORE_PAGE_W;
  localparam int TABLE_PAGE_W = $clog2(TABLE_PAGES);
  localparam int TABLE_DEPTH = CONTEXTS * TABLE_PAGES;
  localparam int TABLE_ADDRESS_W = CONTEXT_W + TABLE_PAGE_W;
  localparam int SLOT_W = $clog2(STORE_PAGES);
  localparam int STORE_ADDRESS_W = SLOT_W + STORE_PAGE_W;
  localparam int BIASED_W = SYMBOL_W + 1;
  localparam int ROUNDED_W = BIASED_W - STORE_ROUND_SHIFT;
  localparam int SYMBOL_MAX = (1 << (STORE_SYMBOL_W - 1)) - 1;

  typedef logic [PAGE_SERIAL_W-1:0] serial_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [TABLE_PAGE_W-1:0] table_page_t;

  // Write side
  logic write_valid_r;
  logic [CONTEXT_W-1:0] write_ctx_r;
  logic [STORE_INDEX_W-1:0] write_index_r;
  stored_symbol_t write_symbol_r;
  serial_t serial_r;
  // Packed, so that synthesis keeps the write address register in front of the store
  slot_t [CONTEXTS-1:0] slot_r;
  logic [CONTEXTS-1:0] taken_r;
  table_page_t [CONTEXTS-1:0] first_page_r;

  logic take;
  logic keep;
  slot_t write_slot;
  table_page_t write_page;
  logic symbol_write_r;
  logic [STORE_ADDRESS_W-1:0] symbol_address_r;
  stored_symbol_t symbol_data_r;
  logic table_write_r;
  logic [TABLE_ADDRESS_W-1:0] table_address_r;
  serial_t table_data_r;

  // Read side
  logic [CONTEXT_W-1:0] read_ctx;
  table_page_t read_page;
  logic read_known;
  logic [STORE_READ_LATENCY-1:0] read_valid_r;
  logic [STORE_PAGE_W-1:0] read_offset_r[2];
  logic read_known_r;
  logic [1:0] read_fresh_r;
  serial_t read_serial;
  slot_t read_slot_r;
  serial_t read_age;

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

  // Register the symbol with its rounding
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= i_write_valid && (i_write_index < DATA_COUNT_W'(STORE_LIMIT));
    end
  end

  always_ff @(posedge i_clk) begin
    write_ctx_r <= CONTEXT_W'(i_write_ctx);
    write_index_r <= STORE_INDEX_W'(i_write_index);
    write_symbol_r.i <= round_component(i_write_symbol.i);
    write_symbol_r.q <= round_component(i_write_symbol.q);
  end

  // Take a new page at the first symbol of every 64
  // A symbol inside a page is dropped when its ctx has taken no page since reset, because its
  // page is unknown.
  assign take = write_valid_r && (write_index_r[STORE_PAGE_W-1:0] == '0);
  assign keep = take || (write_valid_r && taken_r[write_ctx_r]);
  assign write_slot = take ? slot_t'(serial_r) : slot_r[write_ctx_r];
  assign write_page = table_page_t'(write_index_r >> STORE_PAGE_W);

  // Drive the memories straight from registers
  // The ASAP7 build tiles the store from 128 macros, so every address bit has a fanout of 128 and
  // no logic is left in front of it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      symbol_write_r <= 1'b0;
      table_write_r  <= 1'b0;
    end else begin
      symbol_write_r <= keep;
      table_write_r  <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    symbol_address_r <= {write_slot, write_index_r[STORE_PAGE_W-1:0]};
    symbol_data_r <= write_symbol_r;
    table_address_r <= TABLE_ADDRESS_W'({write_ctx_r, write_page});
    table_data_r <= serial_r;
  end

  pbd_ram_1r1w #(
      .DEPTH       (STORE_DEPTH),
      .WIDTH       ($bits(stored_symbol_t)),
      .READ_LATENCY(1)
  ) u_symbols (
      .i_clk          (i_clk),
      .i_write        (symbol_write_r),
      .i_write_address(symbol_address_r),
      .i_write_data   (symbol_data_r),
      .i_read         (read_valid_r[1]),
      .i_read_address (STORE_ADDRESS_W'({read_slot_r, read_offset_r[1]})),
      .o_read_data    (o_read_symbol)
  );

  pbd_ram_1r1w #(
      .DEPTH       (TABLE_DEPTH),
      .WIDTH       (PAGE_SERIAL_W),
      .READ_LATENCY(1)
  ) u_page_table (
      .i_clk          (i_clk),
      .i_write        (table_write_r),
      .i_write_address(table_address_r),
      .i_write_data   (table_data_r),
      .i_read         (i_read_valid),
      .i_read_address (TABLE_ADDRESS_W'({read_ctx, read_page})),
      .o_read_data    (read_serial)
  );

  // Count the pages and note each burst's pages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      serial_r <= '0;
      taken_r <= '0;
      first_page_r <= '0;
    end else if (take) begin
      serial_r <= serial_r + 1'b1;
      taken_r[write_ctx_r] <= 1'b1;
      if (!taken_r[write_ctx_r] || write_page == '0) first_page_r[write_ctx_r] <= write_page;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) slot_r[write_ctx_r] <= slot_t'(serial_r);
  end

  // Look up the page, register it for the same fanout, then read the symbol
  // An entry that its ctx has not written since reset reads as not fresh, whatever the table
  // holds, so a walk after a reset skips pages of bursts that were stored before it.
  assign read_ctx   = CONTEXT_W'(i_read_ctx);
  assign read_page  = table_page_t'(i_read_index >> STORE_PAGE_W);
  assign read_known = taken_r[read_ctx] && (read_page >= first_page_r[read_ctx]);
  assign read_age   = serial_r - read_serial;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= '0;
    end else begin
      read_valid_r <= {read_valid_r[STORE_READ_LATENCY-2:0], i_read_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    read_offset_r[0] <= i_read_index[STORE_PAGE_W-1:0];
    read_offset_r[1] <= read_offset_r[0];
    read_known_r <= read_known;
    read_slot_r <= slot_t'(read_serial);
    read_fresh_r <= {read_fresh_r[0], read_known_r && (read_age <= serial_t'(FRESH_PAGES))};
  end

  assign o_read_valid = read_valid_r[STORE_READ_LATENCY-1];
  assign o_read_fresh = read_fresh_r[1];

`ifndef SYNTHESIS
  initial begin
    assert (STORE_READ_LATENCY == 3)
    else $fatal(1, "pbd_demap_store: the read takes the page table, a register and the store");
  end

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

  a_read_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read_valid |-> ##STORE_READ_LATENCY o_read_valid);

  a_symbol_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    keep |-> write_symbol_r.i >= -STORE_SYMBOL_W'(SYMBOL_MAX)
      && write_symbol_r.q >= -STORE_SYMBOL_W'(SYMBOL_MAX));
`endif

endmodule
