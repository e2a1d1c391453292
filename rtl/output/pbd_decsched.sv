// Decoder scheduler

module pbd_decsched
  import pbd_pkg::*;
#(
    parameter int QUEUE_DEPTH = NUM_LLR_BUFFERS,
    parameter int PAYLOAD_BUFFERS = NUM_PAYLOAD_BUFFERS,
    localparam int SLOT_W = $clog2(QUEUE_DEPTH),
    localparam int LEVELS = $clog2(QUEUE_DEPTH),
    localparam int NODES = 2 * QUEUE_DEPTH - 1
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

  typedef struct packed {
    logic valid;
    logic [SLOT_W-1:0] slot;
    stime_t end_time;
    carrier_t carrier;
  } candidate_t;

  // Earlier end time wins, then the lower carrier
  function automatic logic first_wins(input logic first_valid, input stime_t first_end,
                                      input carrier_t first_carrier, input logic second_valid,
                                      input stime_t second_end, input carrier_t second_carrier);
    logic signed [STIME_W-1:0] difference;
    difference = $signed(first_end - second_end);
    if (!second_valid) return 1'b1;
    if (!first_valid) return 1'b0;
    if (difference < 0) return 1'b1;
    if (difference > 0) return 1'b0;
    return first_carrier <= second_carrier;
  endfunction

  // Job queue
  logic [QUEUE_DEPTH-1:0] queue_valid_r, queue_valid_nxt;
  decode_job_t queue_job_r[QUEUE_DEPTH];
  logic [SLOT_W:0] queue_count_r, queue_count_nxt;
  logic job_ready_r;
  logic push;
  logic [SLOT_W-1:0] push_slot;

  // Selection tree and dispatch
  candidate_t node[NODES];
  candidate_t node_r[QUEUE_DEPTH-1];
  logic winner_valid;
  logic [SLOT_W-1:0] winner_slot;
  logic [$clog2(LEVELS+2)-1:0] settle_r, settle_nxt;
  logic [PAYLOAD_BUFFERS-1:0] paybuf_free_r, paybuf_free_nxt;
  logic paybuf_available;
  paybuf_t paybuf_pick;
  logic engine_ready_r[NUM_ENGINES];
  logic engine_valid_r[NUM_ENGINES];
  logic engine_valid_nxt[NUM_ENGINES];
  engine_job_t engine_job_r[NUM_ENGINES];
  logic engine_open;
  logic engine_busy;
  logic [$clog2(NUM_ENGINES+1)-1:0] engine_pick;
  logic dispatch;
  // The engine takes its code parameters from the job, so the rest of code_t is left here
  /* verilator lint_off UNUSEDSIGNAL */
  decode_job_t dispatch_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic idle_r;

  assign o_job_ready = job_ready_r;
  assign push = i_job_valid && job_ready_r;

  // Find the lowest free queue slot
  always_comb begin
    push_slot = '0;
    for (int slot = QUEUE_DEPTH - 1; slot >= 0; slot--) begin
      if (!queue_valid_r[slot]) push_slot = SLOT_W'(slot);
    end
  end

  // Build the leaves from the queue
  for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : g_leaf
    assign node[QUEUE_DEPTH-1+slot] = '{
            valid: queue_valid_r[slot],
            slot: SLOT_W'(slot),
            end_time: queue_job_r[slot].end_time,
            carrier: queue_job_r[slot].carrier
        };
  end

  // Compare pairs, one tree level per cycle
  for (genvar index = 0; index < QUEUE_DEPTH - 1; index++) begin : g_node
    assign node[index] = node_r[index];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        node_r[index] <= '0;
      end else if (first_wins(
              node[2*index+1].valid,
              node[2*index+1].end_time,
              node[2*index+1].carrier,
              node[2*index+2].valid,
              node[2*index+2].end_time,
              node[2*index+2].carrier
          )) begin
        node_r[index] <= node[2*index+1];
      end else begin
        node_r[index] <= node[2*index+2];
      end
    end
  end

  assign winner_valid = node[0].valid;
  assign winner_slot  = node[0].slot;

  // Pick the lowest free payload buffer
  always_comb begin
    paybuf_available = |paybuf_free_r;
    paybuf_pick = '0;
    for (int buffer = PAYLOAD_BUFFERS - 1; buffer >= 0; buffer--) begin
      if (paybuf_free_r[buffer]) paybuf_pick = PAYBUF_W'(buffer);
    end
  end

  // Pick an engine that is idle and has no job waiting
  always_comb begin
    engine_open = 1'b0;
    engine_busy = 1'b0;
    engine_pick = '0;
    for (int engine = NUM_ENGINES - 1; engine >= 0; engine--) begin
      engine_busy = engine_busy || engine_valid_r[engine];
      if (!engine_valid_r[engine] && engine_ready_r[engine]) begin
        engine_open = 1'b1;
        engine_pick = ($bits(engine_pick))'(engine);
      end
    end
  end

  // Dispatch only from a root that has seen the last removal
  assign dispatch = winner_valid && (settle_r == '0) && paybuf_available && engine_open;
  assign dispatch_job = queue_job_r[winner_slot];

  // Update the queue and the buffer pool
  always_comb begin
    queue_valid_nxt = queue_valid_r;
    queue_count_nxt = queue_count_r;
    paybuf_free_nxt = paybuf_free_r;
    settle_nxt = (settle_r == '0) ? settle_r : settle_r - 1'b1;

    if (push) begin
      queue_valid_nxt[push_slot] = 1'b1;
    end

    if (dispatch) begin
      queue_valid_nxt[winner_slot] = 1'b0;
      paybuf_free_nxt[paybuf_pick] = 1'b0;
      settle_nxt = ($bits(settle_r))'(LEVELS);
    end

    if (push && !dispatch) begin
      queue_count_nxt = queue_count_r + 1'b1;
    end else if (dispatch && !push) begin
      queue_count_nxt = queue_count_r - 1'b1;
    end

    if (i_paybuf_release_valid) begin
      paybuf_free_nxt[i_paybuf_release] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_valid_r <= '0;
      queue_count_r <= '0;
      job_ready_r <= 1'b0;
      paybuf_free_r <= '1;
      settle_r <= ($bits(settle_r))'(LEVELS);
      idle_r <= 1'b0;
    end else begin
      queue_valid_r <= queue_valid_nxt;
      queue_count_r <= queue_count_nxt;
      job_ready_r <= 32'(queue_count_nxt) < QUEUE_DEPTH;
      paybuf_free_r <= paybuf_free_nxt;
      settle_r <= settle_nxt;
      idle_r <= (queue_count_r == '0) && (&paybuf_free_r) && !engine_busy;
    end
  end

  // Store an arriving job
  always_ff @(posedge i_clk) begin
    if (push) begin
      queue_job_r[push_slot] <= i_job;
    end
  end

  // Engine job registers
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    always_comb begin
      engine_valid_nxt[engine] = engine_valid_r[engine];
      if (engine_valid_r[engine] && i_engine_job_ready[engine]) begin
        engine_valid_nxt[engine] = 1'b0;
      end
      if (dispatch && (32'(engine_pick) == engine)) begin
        engine_valid_nxt[engine] = 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        engine_valid_r[engine] <= 1'b0;
        engine_ready_r[engine] <= 1'b0;
      end else begin
        engine_valid_r[engine] <= engine_valid_nxt[engine];
        engine_ready_r[engine] <= i_engine_job_ready[engine];
      end
    end

    always_ff @(posedge i_clk) begin
      if (dispatch && (32'(engine_pick) == engine)) begin
        engine_job_r[engine] <= '{
            ctx: dispatch_job.ctx,
            buffer: dispatch_job.buffer,
            payload_buffer: paybuf_pick,
            zc: dispatch_job.code.zc,
            ils: dispatch_job.code.ils,
            rows: dispatch_job.code.rows,
            kprime: dispatch_job.code.kprime,
            iteration_limit: i_iteration_limit,
            early_stop: !i_early_stop_disable
        };
      end
    end

    assign o_engine_job_valid[engine] = engine_valid_r[engine];
    assign o_engine_job[engine] = engine_job_r[engine];
  end

  assign o_idle = idle_r;

  // Show the waiting jobs and the dispatch state
  assign o_debug_queue_valid = queue_valid_r;
  for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : g_debug_queue
    assign o_debug_queue_ctx[slot] = queue_job_r[slot].ctx;
  end
  assign o_debug_state = {2'd0, 3'(settle_r), engine_valid_r[1], engine_valid_r[0], job_ready_r};

`ifndef SYNTHESIS
  localparam int PROGRESS_LIMIT = LEVELS + 2;

  stime_t last_end_r[NUM_CARRIERS];
  logic [NUM_CARRIERS-1:0] dispatched_r;
  logic signed [STIME_W-1:0] carrier_step;
  logic order_check;

  // Follow the end time of every carrier's last dispatched job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dispatched_r <= '0;
    end else if (dispatch) begin
      dispatched_r[dispatch_job.carrier] <= 1'b1;
      last_end_r[dispatch_job.carrier]   <= dispatch_job.end_time;
    end
  end

  assign carrier_step = $signed(dispatch_job.end_time - last_end_r[dispatch_job.carrier]);
  assign order_check  = dispatch && dispatched_r[dispatch_job.carrier];

  a_carrier_end_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_check |-> carrier_step > 0);

  logic [7:0] stall_r;

  // Count cycles in which a job could leave but does not
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_r <= '0;
    end else if (queue_count_r != '0 && paybuf_available && engine_open && !dispatch) begin
      stall_r <= stall_r + 1'b1;
    end else begin
      stall_r <= '0;
    end
  end

  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall_r <= 8'(PROGRESS_LIMIT));

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(push && (&queue_valid_r)));

  a_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_paybuf_release_valid |-> !paybuf_free_r[i_paybuf_release]);

  a_dispatch_valid_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dispatch |-> queue_valid_r[winner_slot]);

  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queue_count_r) == $countones(
      queue_valid_r
  ));

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine_check
    engine_job_t job_view;
    logic valid_view;
    logic ready_view;
    logic stalled_r;
    engine_job_t stalled_job_r;

    assign job_view   = engine_job_r[engine];
    assign valid_view = engine_valid_r[engine];
    assign ready_view = i_engine_job_ready[engine];

    // Register the stalled cycle by hand, because Verilator 5.052 gets $past, $stable and |=>
    // wrong on a signal declared in a generate loop, in every iteration but the first.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stalled_r <= 1'b0;
      end else begin
        stalled_r <= valid_view && !ready_view;
      end
      stalled_job_r <= job_view;
    end

    a_job_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stalled_r |-> valid_view && job_view == stalled_job_r);
  end
`endif

endmodule
