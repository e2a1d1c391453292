// Burst context free list

module pbd_timeplan_contexts
  import pbd_pkg::*;
#(
    parameter int CONTEXTS = NUM_CONTEXTS
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic           i_allocate,
    output ctx_t           o_next_context,
    output gen_t           o_next_gen,
    output logic [CTX_W:0] o_free_count,
    output logic           o_all_free,

    input logic                i_release_valid,
    input ctx_t                i_release,
    input logic [CONTEXTS-1:0] i_pool_open
);

  localparam int CTX_INDEX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;

  logic [CONTEXTS-1:0] free_r, free_nxt;
  logic [CONTEXTS-1:0] closing_r, closing_nxt;
  logic [CONTEXTS-1:0] pool_open_r;
  logic [CONTEXTS-1:0] closed;
  logic [CONTEXTS-1:0] closed_lowest;
  logic closed_valid;
  logic [CTX_W:0] count_r, count_nxt;
  ctx_t next_r, next_nxt;
  logic allocate_d_r;
  gen_t gen_r[CONTEXTS];
  logic [CTX_INDEX_W-1:0] next_index;
  logic [CTX_INDEX_W-1:0] release_index;

  assign next_index = CTX_INDEX_W'(next_r);
  assign release_index = CTX_INDEX_W'(i_release);

  // Pick the lowest released context that the pool has closed
  // A released context waits here until the pool has walked its own release, because a
  // release still queued in the pool would free the pages of the next burst. The pool's open
  // bits are registered once more here. That copy can only lag a close, never an open, since a
  // context opens again only after it has been allocated.
  assign closed = closing_r & ~pool_open_r;
  assign closed_lowest = closed & (~closed + 1'b1);
  assign closed_valid = closed != '0;

  // Update the free map
  always_comb begin
    free_nxt    = free_r | closed_lowest;
    closing_nxt = closing_r & ~closed_lowest;
    if (i_allocate) begin
      free_nxt[next_index] = 1'b0;
    end
    if (i_release_valid) begin
      closing_nxt[release_index] = 1'b1;
    end
    count_nxt = count_r - (CTX_W + 1)'(i_allocate) + (CTX_W + 1)'(closed_valid);
  end

  // Pick the lowest free context for the next allocation
  always_comb begin
    logic [CONTEXTS-1:0] lowest;
    lowest   = free_r & (~free_r + 1'b1);
    next_nxt = '0;
    for (int index = 0; index < CONTEXTS; index++) begin
      if (lowest[index]) next_nxt = next_nxt | CTX_W'(index);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
      closing_r <= '0;
      pool_open_r <= '0;
      count_r <= (CTX_W + 1)'(CONTEXTS);
      next_r <= '0;
      allocate_d_r <= 1'b0;
    end else begin
      free_r <= free_nxt;
      closing_r <= closing_nxt;
      pool_open_r <= i_pool_open;
      count_r <= count_nxt;
      next_r <= next_nxt;
      allocate_d_r <= i_allocate;
    end
  end

  // Advance the generation of every allocated context
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int index = 0; index < CONTEXTS; index++) begin
        gen_r[index] <= '0;
      end
    end else if (i_allocate) begin
      gen_r[next_index] <= gen_r[next_index] + 1'b1;
    end
  end

  assign o_next_context = next_r;
  assign o_next_gen = gen_r[next_index];
  assign o_free_count = count_r;
  assign o_all_free = count_r == (CTX_W + 1)'(CONTEXTS);

`ifndef SYNTHESIS
  // The next context is one cycle old, so allocations must be two cycles apart
  a_allocate_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) allocate_d_r |-> !i_allocate);

  a_allocate_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_allocate |-> free_r[next_index]);

  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release_valid |-> !free_r[release_index] && !closing_r[release_index] &&
      !(i_allocate && next_r == i_release));

  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) == $countones(free_r));

  a_free_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (free_r & i_pool_open) == '0)
  else $error("pbd_timeplan_contexts: a free context is still open in the pool");

  a_allocate_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_allocate |-> !i_pool_open[next_index]);
`endif

endmodule
