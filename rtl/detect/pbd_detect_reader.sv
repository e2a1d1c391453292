// Pool reader for sample pairs

module pbd_detect_reader
  import pbd_pkg::*;
  import pbd_detect_pkg::*;
#(
    parameter int OUTSTANDING = READ_OUTSTANDING
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job
    input  logic      i_job_valid,
    output logic      o_job_ready,
    input  read_job_t i_job,

    // Pool read port
    output logic                         o_read_valid,
    input  logic                         i_read_ready,
    output pool_read_t                   o_read,
    input  logic                         i_data_valid,
    input  logic       [POOL_DATA_W-1:0] i_data,

    // Sample pairs in burst order
    output logic         o_pair_valid,
    input  logic         i_pair_ready,
    output sample_pair_t o_pair,

    output logic o_busy
);

  localparam int CREDIT_W = $clog2(OUTSTANDING + 1);
  localparam int WORDS_W = PAIR_COUNT_W;

  // Job state
  logic busy_r, busy_nxt;
  ctx_t ctx_r, ctx_nxt;
  logic [15:0] word_r, word_nxt;
  logic [WORDS_W-1:0] words_left_r, words_left_nxt;
  logic [PAIR_COUNT_W-1:0] pairs_left_r, pairs_left_nxt;
  logic half_r, half_nxt;
  logic [CREDIT_W-1:0] credits_r, credits_nxt;

  // Response queue
  logic fifo_ready;
  logic fifo_valid;
  logic fifo_pop;
  logic [POOL_DATA_W-1:0] fifo_data;
  logic [CREDIT_W-1:0] fifo_count;

  logic job_take;
  logic read_take;
  logic pair_take;
  logic [PAIR_COUNT_W:0] half_words;
  logic pair_last;

  assign o_job_ready = !busy_r;
  assign job_take = i_job_valid && o_job_ready;
  assign o_read_valid = busy_r && (words_left_r != '0) && (credits_r != '0);
  assign o_read.ctx = ctx_r;
  assign o_read.word = word_r;
  assign read_take = o_read_valid && i_read_ready;
  assign o_pair_valid = busy_r && fifo_valid && (pairs_left_r != '0);
  assign o_pair = half_r ? fifo_data[2*2*SAMPLE_W+:2*2*SAMPLE_W] : fifo_data[0+:2*2*SAMPLE_W];
  assign pair_last = (pairs_left_r == PAIR_COUNT_W'(1));
  assign pair_take = o_pair_valid && i_pair_ready;
  assign fifo_pop = pair_take && (half_r || pair_last);
  assign o_busy = busy_r;
  assign half_words = {1'b0, i_job.pairs} + {{PAIR_COUNT_W{1'b0}}, i_job.skip_half} + 1'b1;

  // Track the job
  always_comb begin
    busy_nxt = busy_r;
    ctx_nxt = ctx_r;
    word_nxt = word_r;
    words_left_nxt = words_left_r;
    pairs_left_nxt = pairs_left_r;
    half_nxt = half_r;
    credits_nxt = credits_r;

    if (job_take) begin
      busy_nxt = 1'b1;
      ctx_nxt = i_job.ctx;
      word_nxt = i_job.first_word;
      words_left_nxt = WORDS_W'(half_words >> 1);
      pairs_left_nxt = i_job.pairs;
      half_nxt = i_job.skip_half;
    end

    if (read_take) begin
      word_nxt = word_r + 1'b1;
      words_left_nxt = words_left_r - 1'b1;
    end

    if (pair_take) begin
      half_nxt = !half_r;
      pairs_left_nxt = pairs_left_r - 1'b1;
      if (pair_last) begin
        busy_nxt = 1'b0;
      end
    end

    // Return a credit per word leaving the queue
    if (read_take && !fifo_pop) begin
      credits_nxt = credits_r - 1'b1;
    end else if (fifo_pop && !read_take) begin
      credits_nxt = credits_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      words_left_r <= '0;
      pairs_left_r <= '0;
      credits_r <= CREDIT_W'(OUTSTANDING);
    end else begin
      busy_r <= busy_nxt;
      words_left_r <= words_left_nxt;
      pairs_left_r <= pairs_left_nxt;
      credits_r <= credits_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    ctx_r  <= ctx_nxt;
    word_r <= word_nxt;
    half_r <= half_nxt;
  end

  pbd_fifo #(
      .WIDTH(POOL_DATA_W),
      .DEPTH(OUTSTANDING)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(i_data_valid),
      .o_ready(fifo_ready),
      .i_data (i_data),
      .o_valid(fifo_valid),
      .i_ready(fifo_pop),
      .o_data (fifo_data),
      .o_count(fifo_count)
  );

`ifndef SYNTHESIS
  a_response_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_data_valid |-> fifo_ready);

  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(fifo_count) + 32'(credits_r) <= OUTSTANDING);

  a_read_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_read_valid && !i_read_ready |=> o_read_valid && $stable(
      o_read
  ));

  a_pair_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pair_valid && !i_pair_ready |=> o_pair_valid && $stable(
      o_pair
  ));

  a_no_response_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_data_valid |-> busy_r);
`endif

endmodule
