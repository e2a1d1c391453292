// Pool free page list

module pbd_pool_freelist
  import pbd_pkg::*;
#(
    parameter int PAGES = NUM_PAGES,
    parameter int PREFETCH = 4,
    localparam int INDEX_W = $clog2(PAGES),
    localparam int COUNT_W = $clog2(PAGES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic               i_pop,
    output logic               o_available,
    output logic               o_pending,
    output logic [INDEX_W-1:0] o_page,

    input logic               i_push,
    input logic [INDEX_W-1:0] i_push_page,

    output logic [COUNT_W-1:0] o_free_count
);

  localparam int PREFETCH_W = $clog2(PREFETCH + 1);

  logic [COUNT_W-1:0] fresh_r;
  logic [COUNT_W-1:0] stored_r, stored_nxt;
  logic [INDEX_W-1:0] write_pointer_r;
  logic [INDEX_W-1:0] read_pointer_r;
  logic [INDEX_W-1:0] prefetch_r[PREFETCH];
  logic [INDEX_W-1:0] prefetch_nxt[PREFETCH];
  logic [PREFETCH_W-1:0] prefetch_count_r, prefetch_count_nxt;
  logic [1:0] in_flight_r;
  logic [INDEX_W-1:0] read_data;

  logic fresh_left;
  logic pop_fresh;
  logic pop_prefetch;
  logic landing;
  logic [PREFETCH_W-1:0] kept;
  logic [PREFETCH_W:0] committed;
  logic direct;
  logic store;
  logic fetch;

  assign fresh_left = fresh_r < COUNT_W'(PAGES);
  assign o_available = fresh_left || (prefetch_count_r != '0);
  assign o_page = fresh_left ? fresh_r[INDEX_W-1:0] : prefetch_r[0];
  assign o_pending = (stored_r != '0) || (in_flight_r != '0);

  assign pop_fresh = i_pop && fresh_left;
  assign pop_prefetch = i_pop && !fresh_left;
  assign landing = in_flight_r[1];
  assign kept = prefetch_count_r - PREFETCH_W'(pop_prefetch);
  assign committed = (PREFETCH_W + 1)'(kept) + (PREFETCH_W + 1)'(landing) +
      (PREFETCH_W + 1)'(in_flight_r[0]);

  // Returned pages go straight to the prefetch queue while the store is empty
  assign direct = i_push && (stored_r == '0) && (committed < (PREFETCH_W + 1)'(PREFETCH));
  assign store = i_push && !direct;
  assign fetch = (stored_r != '0) && (committed < (PREFETCH_W + 1)'(PREFETCH));

  pbd_ram_1r1w #(
      .DEPTH(PAGES),
      .WIDTH(INDEX_W)
  ) u_store (
      .i_clk          (i_clk),
      .i_write        (store),
      .i_write_address(write_pointer_r),
      .i_write_data   (i_push_page),
      .i_read         (fetch),
      .i_read_address (read_pointer_r),
      .o_read_data    (read_data)
  );

  // Shift out, then append landed and returned pages
  always_comb begin
    prefetch_nxt = prefetch_r;
    prefetch_count_nxt = prefetch_count_r;
    if (pop_prefetch) begin
      for (int i = 0; i < PREFETCH - 1; i++) begin
        prefetch_nxt[i] = prefetch_r[i+1];
      end
      prefetch_count_nxt = prefetch_count_nxt - 1'b1;
    end
    if (landing) begin
      prefetch_nxt[prefetch_count_nxt[PREFETCH_W-2:0]] = read_data;
      prefetch_count_nxt = prefetch_count_nxt + 1'b1;
    end
    if (direct) begin
      prefetch_nxt[prefetch_count_nxt[PREFETCH_W-2:0]] = i_push_page;
      prefetch_count_nxt = prefetch_count_nxt + 1'b1;
    end
    stored_nxt = stored_r + COUNT_W'(store) - COUNT_W'(fetch);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r          <= '0;
      stored_r         <= '0;
      write_pointer_r  <= '0;
      read_pointer_r   <= '0;
      prefetch_count_r <= '0;
      in_flight_r      <= '0;
    end else begin
      fresh_r          <= fresh_r + COUNT_W'(pop_fresh);
      stored_r         <= stored_nxt;
      write_pointer_r  <= write_pointer_r + INDEX_W'(store);
      read_pointer_r   <= read_pointer_r + INDEX_W'(fetch);
      prefetch_count_r <= prefetch_count_nxt;
      in_flight_r      <= {in_flight_r[0], fetch};
    end
  end

  always_ff @(posedge i_clk) begin
    prefetch_r <= prefetch_nxt;
  end

  assign o_free_count = (COUNT_W'(PAGES) - fresh_r) + stored_r + COUNT_W'(prefetch_count_r) +
      COUNT_W'(in_flight_r[0]) + COUNT_W'(in_flight_r[1]);

`ifndef SYNTHESIS
  a_pop_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_available);

  a_prefetch_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(prefetch_count_r) + 32'(in_flight_r[0]) + 32'(in_flight_r[1]) <= PREFETCH);

  a_no_excess_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> o_free_count < COUNT_W'(PAGES));
`endif

endmodule
