// Decoder scheduler netlist with the RTL ports

module pbd_decsched
  import pbd_pkg::*;
#(
    parameter int QUEUE_DEPTH = NUM_LLR_BUFFERS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [ITER_W-1:0] i_iteration_limit,
    input logic              i_early_stop_disable,

    input  logic        i_job_valid,
    output logic        o_job_ready,
    input  decode_job_t i_job,

    output logic        o_engine_job_valid[NUM_ENGINES],
    input  logic        i_engine_job_ready[NUM_ENGINES],
    output engine_job_t o_engine_job      [NUM_ENGINES],

    input logic    i_paybuf_release_valid,
    input paybuf_t i_paybuf_release,

    output logic o_idle,

    output logic [QUEUE_DEPTH-1:0] o_debug_queue_valid,
    output ctx_t                   o_debug_queue_ctx  [QUEUE_DEPTH],
    output logic [            7:0] o_debug_state
);

  // The netlist packs each unpacked array with element 0 in the top bits
  logic [NUM_ENGINES-1:0] engine_job_valid;
  logic [NUM_ENGINES-1:0] engine_job_ready;
  logic [NUM_ENGINES*$bits(engine_job_t)-1:0] engine_job;
  logic [QUEUE_DEPTH*$bits(ctx_t)-1:0] debug_queue_ctx;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    localparam int BIT = NUM_ENGINES - 1 - engine;
    assign o_engine_job_valid[engine] = engine_job_valid[BIT];
    assign engine_job_ready[BIT] = i_engine_job_ready[engine];
    assign o_engine_job[engine] = engine_job[BIT*$bits(engine_job_t)+:$bits(engine_job_t)];
  end

  for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : g_slot
    localparam int BIT = QUEUE_DEPTH - 1 - slot;
    assign o_debug_queue_ctx[slot] = debug_queue_ctx[BIT*$bits(ctx_t)+:$bits(ctx_t)];
  end

  pbd_decsched_netlist netlist (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_iteration_limit     (i_iteration_limit),
      .i_early_stop_disable  (i_early_stop_disable),
      .i_job_valid           (i_job_valid),
      .o_job_ready           (o_job_ready),
      .i_job                 (i_job),
      .o_engine_job_valid    (engine_job_valid),
      .i_engine_job_ready    (engine_job_ready),
      .o_engine_job          (engine_job),
      .i_paybuf_release_valid(i_paybuf_release_valid),
      .i_paybuf_release      (i_paybuf_release),
      .o_idle                (o_idle),
      .o_debug_queue_valid   (o_debug_queue_valid),
      .o_debug_queue_ctx     (debug_queue_ctx),
      .o_debug_state         (o_debug_state)
  );

endmodule
