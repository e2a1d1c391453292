// Synchronous FIFO in registers

module pbd_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  logic [WIDTH-1:0] entry_r[DEPTH];
  logic [INDEX_W-1:0] head_r, head_nxt;
  logic [INDEX_W-1:0] tail_r, tail_nxt;
  logic [COUNT_W-1:0] count_r, count_nxt;
  logic push;
  logic pop;

  assign o_ready = count_r != COUNT_W'(DEPTH);
  assign o_valid = (count_r != '0);
  assign o_data = entry_r[head_r];
  assign o_count = count_r;
  assign push = i_valid && o_ready && !i_flush;
  assign pop = o_valid && i_ready && !i_flush;

  // Advance the pointers
  always_comb begin
    head_nxt  = head_r;
    tail_nxt  = tail_r;
    count_nxt = count_r;

    if (push) begin
      tail_nxt = (32'(tail_r) == DEPTH - 1) ? '0 : tail_r + 1'b1;
    end

    if (pop) begin
      head_nxt = (32'(head_r) == DEPTH - 1) ? '0 : head_r + 1'b1;
    end

    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end

    // Empty on a flush, dropping any entry offered in the same cycle
    if (i_flush) begin
      head_nxt  = '0;
      tail_nxt  = '0;
      count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_nxt;
      tail_r  <= tail_nxt;
      count_r <= count_nxt;
    end
  end

  // Store the entry
  always_ff @(posedge i_clk) begin
    if (push) begin
      entry_r[tail_r] <= i_data;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready && !i_flush |=> o_valid && $stable(
      o_data
  ));

  a_flush_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> !o_valid && o_ready);
`endif

endmodule
