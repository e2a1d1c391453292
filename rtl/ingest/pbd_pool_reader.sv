// Pool read port

module pbd_pool_reader
  import pbd_pkg::*;
  import pbd_ingest_pkg::*;
#(
    parameter  int QUEUE_DEPTH     = 8,
    parameter  int CONTEXTS        = NUM_CONTEXTS,
    localparam int CTX_INDEX_W     = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1,
    localparam int TABLE_ADDRESS_W = CTX_INDEX_W + TABLE_INDEX_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic       i_read_valid,
    output logic       o_read_ready,
    input  pool_read_t i_read,

    input logic                        i_table_write,
    input logic  [TABLE_ADDRESS_W-1:0] i_table_address,
    input page_t                       i_table_page,

    output logic          o_request_valid,
    output bank_request_t o_request,
    input  logic          i_grant,

    output logic o_busy
);

  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);

  logic accept;
  logic ready_r;
  logic [COUNT_W-1:0] in_flight_r, in_flight_nxt;
  logic [1:0] lookup_valid_r;
  logic [PAGE_OFFSET_W-1:0] offset_r[2];
  page_t page;
  bank_request_t lookup;
  logic queue_ready;
  logic pop;

  assign accept = i_read_valid && ready_r;
  assign pop = o_request_valid && i_grant;

  // Translate the burst word through the page table
  pbd_ram_1r1w #(
      .DEPTH(CONTEXTS * PAGE_TABLE_ENTRIES),
      .WIDTH(PAGE_W)
  ) u_table (
      .i_clk          (i_clk),
      .i_write        (i_table_write),
      .i_write_address(i_table_address),
      .i_write_data   (i_table_page),
      .i_read         (accept),
      .i_read_address ({CTX_INDEX_W'(i_read.ctx), i_read.word[PAGE_OFFSET_W+:TABLE_INDEX_W]}),
      .o_read_data    (page)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_r <= '0;
    end else begin
      lookup_valid_r <= {lookup_valid_r[0], accept};
    end
  end

  always_ff @(posedge i_clk) begin
    offset_r[0] <= i_read.word[PAGE_OFFSET_W-1:0];
    offset_r[1] <= offset_r[0];
  end

  assign lookup.bank = offset_r[1][BANK_W-1:0];
  assign lookup.address = {page, offset_r[1][PAGE_OFFSET_W-1:BANK_W]};

  // Queue bank requests in order
  // The credit counter bounds the queue, so its own count is left open.
  /* verilator lint_off PINCONNECTEMPTY */
  pbd_fifo #(
      .WIDTH($bits(bank_request_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(lookup_valid_r[1]),
      .o_ready(queue_ready),
      .i_data (lookup),
      .o_valid(o_request_valid),
      .i_ready(i_grant),
      .o_data (o_request),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Grant credit for the lookup stages and the queue
  always_comb begin
    in_flight_nxt = in_flight_r + COUNT_W'(accept) - COUNT_W'(pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
      ready_r     <= 1'b0;
    end else begin
      in_flight_r <= in_flight_nxt;
      ready_r     <= in_flight_nxt < COUNT_W'(QUEUE_DEPTH);
    end
  end

  assign o_read_ready = ready_r;
  assign o_busy = in_flight_r != '0;

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_valid_r[1] |-> queue_ready);

  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read_valid && !ready_r |=> i_read_valid && $stable(
      i_read
  ))
  else $error("pbd_pool_reader: read request withdrawn or changed before acceptance");
`endif

endmodule
