// Decoder-aided Es/N0 correction

module pbd_demap_final
  import pbd_pkg::*;
  import pbd_demap_pkg::*;
  import pbd_demap_tables_pkg::*;
#(
    parameter int CONTEXTS = NUM_CONTEXTS
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_sums_valid,
    output logic                   o_sums_ready,
    input  esn0_sums_t             i_sums,
    input  logic                   i_decoded_valid[NUM_ENGINES],
    output logic                   o_decoded_ready[NUM_ENGINES],
    input  engine_result_t         i_decoded      [NUM_ENGINES],
    output ctx_t                   o_lookup_ctx,
    input  logic            [63:0] i_lookup_labels,
    output logic                   o_walk_valid,
    input  logic                   i_walk_ready,
    output walk_request_t          o_walk,
    input  logic                   i_fit_valid,
    output logic                   o_fit_ready,
    input  walk_result_t           i_fit,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the pass numbers of the decoded columns are checked here
    input  logic                   i_column_valid [NUM_ENGINES],
    input  decoded_column_t        i_column       [NUM_ENGINES],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   o_esn0_valid,
    input  logic                   i_esn0_ready,
    output esn0_metrics_t          o_esn0,
    output logic                   o_idle
);

  // The refit settles within 20 cycles of the disagreement, which is ready at step 5
  localparam int STEPS = 28;
  localparam int PRODUCT_W = DISAGREEMENT_W + 16;
  localparam int DELTA_W = 64;
  localparam int AMOUNT_W = 8;
  localparam int RAM_ADDR_W = $clog2(CONTEXTS);
  localparam int ENGINE_W = $clog2(NUM_ENGINES);

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_WAIT,
    SLOT_PARKED
  } slot_state_e;

  logic held_valid_r[NUM_ENGINES];
  engine_result_t held_r[NUM_ENGINES];
  logic held_take[NUM_ENGINES];
  ctx_t held_ctx_nxt[NUM_ENGINES];
  logic blocked_r[NUM_ENGINES];
  logic launch;
  logic launch_engine;
  ctx_t launch_ctx;
  logic busy_r;
  logic [STEPS-1:0] step_r;
  logic push_valid_r;
  logic push_ready;

  logic converged_r;
  logic [DISAGREEMENT_W-1:0] disagreement_r;
  esn0_sums_t record;
  esn0_sums_t record_r;
  logic [3:0] scale_msb_r;
  logic [15:0] reciprocal_r;
  logic signed [AMOUNT_W-1:0] amount_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The product of unsigned operands has no sign
  logic signed [PRODUCT_W+1:0] product_signed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PRODUCT_W-1:0] product;
  logic [DELTA_W-1:0] delta_r;
  logic [CORRELATION_W:0] difference;
  logic direct;
  refit_t refit;
  esn0_final_t push_r;

  logic sums_write;
  logic [CONTEXTS-1:0] pending_r, pending_nxt;
  logic [CONTEXTS-1:0] queued_r;
  logic queue_push;
  logic queue_room;
  logic queue_valid;
  logic [$clog2(CONTEXTS+1)-1:0] queue_count;
  logic queue_pop;
  ctx_t queue_ctx;
  logic next_valid_r;
  ctx_t next_ctx_r;
  logic early_read;
  logic early_start_r;
  logic early_active_r;
  ctx_t early_ctx_r;
  logic combined_ready;
  logic combined_done;
  ctx_t combined_ctx;
  logic signed [ESN0_DB_W-1:0] combined_db;
  logic signed [ESN0_DB_W-1:0] early_db;

  logic walk_hold_r[NUM_ENGINES];
  logic [ENGINE_W-1:0] walk_engine_r;
  logic [PASS_W-1:0] walk_pass_r;
  logic [63:0] walk_labels_r;
  logic walk_start;
  walk_request_t walk_request;
  logic walk_queue_room;
  logic walk_queued;
  walk_request_t walk_queue_head;
  logic walk_direct;
  /* verilator lint_off UNUSEDSIGNAL */
  // At most one walk per engine is queued, so the count is not needed
  logic [1:0] walk_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic walked_r;
  logic [ENGINE_W-1:0] running_engine_r;
  slot_state_e slot_state_r[NUM_ENGINES];
  esn0_final_t slot_r[NUM_ENGINES];
  logic parked_offer;
  logic report_valid;
  logic report_ready;
  esn0_final_t report_sums;

  assign sums_write = i_sums_valid && o_sums_ready;

  // Store the blind sums of every finished burst
  pbd_ram_1r1w #(
      .DEPTH       (CONTEXTS),
      .WIDTH       ($bits(esn0_sums_t)),
      .READ_LATENCY(1)
  ) u_sums_ram (
      .i_clk          (i_clk),
      .i_write        (sums_write),
      .i_write_address(RAM_ADDR_W'(i_sums.ctx)),
      .i_write_data   (i_sums),
      .i_read         (launch || early_read),
      .i_read_address (RAM_ADDR_W'(launch ? launch_ctx : next_ctx_r)),
      .o_read_data    (record)
  );

  assign o_sums_ready = 1'b1;

  // Queue each stored burst once, in arrival order
  // A ctx written again after its queue entry left is queued again, so its estimate is redone
  // from the newer sums.
  assign queue_push = sums_write && !queued_r[RAM_ADDR_W'(i_sums.ctx)];
  assign queue_pop = queue_valid && !next_valid_r;

  pbd_fifo #(
      .WIDTH($bits(ctx_t)),
      .DEPTH(CONTEXTS)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(queue_push),
      .o_ready(queue_room),
      .i_data (i_sums.ctx),
      .o_valid(queue_valid),
      .i_ready(!next_valid_r),
      .o_data (queue_ctx),
      .o_count(queue_count)
  );

  // Read the sums of the next estimate from a registered address
  // The result launch has the read port first, so an estimate waits a cycle behind it.
  assign early_read = next_valid_r && combined_ready && !launch && !early_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= '0;
      next_valid_r <= 1'b0;
      early_start_r <= 1'b0;
      early_active_r <= 1'b0;
    end else begin
      if (queue_pop) queued_r[RAM_ADDR_W'(queue_ctx)] <= 1'b0;
      if (queue_push) queued_r[RAM_ADDR_W'(i_sums.ctx)] <= 1'b1;
      if (queue_pop) next_valid_r <= 1'b1;
      else if (early_read) next_valid_r <= 1'b0;
      early_start_r <= early_read;
      if (early_read) early_active_r <= 1'b1;
      else if (combined_done) early_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_pop) next_ctx_r <= queue_ctx;
    if (early_read) early_ctx_r <= next_ctx_r;
  end

  pbd_demap_combined u_combined (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (early_start_r),
      .o_ready  (combined_ready),
      .i_sums   (record),
      .o_done   (combined_done),
      .o_ctx    (combined_ctx),
      .o_esn0_db(combined_db)
  );

  // Keep the combined estimate until the engine result
  pbd_ram_1r1w #(
      .DEPTH       (CONTEXTS),
      .WIDTH       (ESN0_DB_W),
      .READ_LATENCY(1)
  ) u_early_ram (
      .i_clk          (i_clk),
      .i_write        (combined_done),
      .i_write_address(RAM_ADDR_W'(combined_ctx)),
      .i_write_data   (combined_db),
      .i_read         (launch),
      .i_read_address (RAM_ADDR_W'(launch_ctx)),
      .o_read_data    (early_db)
  );

  // Mark each burst from its stored sums to its stored estimate
  // An estimate that finishes while its ctx is written or queued again stays pending.
  always_comb begin
    pending_nxt = pending_r;
    if (combined_done && !queued_r[RAM_ADDR_W'(combined_ctx)]
        && !(next_valid_r && (next_ctx_r == combined_ctx))) begin
      pending_nxt[RAM_ADDR_W'(combined_ctx)] = 1'b0;
    end
    if (sums_write) pending_nxt[RAM_ADDR_W'(i_sums.ctx)] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pending_r <= '0;
    else pending_r <= pending_nxt;
  end

  // Hold each result until its burst's combined estimate is stored and the pipeline is free
  // Take a new result only into an empty holding register. A result can come well after its
  // sums while estimates of other bursts are formed first, and the engine waits meanwhile.
  // An engine that may still have a walk waits with its next result, because its next pass but
  // one would write the bank that the walk reads.
  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      o_decoded_ready[engine] = !held_valid_r[engine] && !walk_hold_r[engine];
      held_take[engine] = i_decoded_valid[engine] && o_decoded_ready[engine];
      held_ctx_nxt[engine] = held_take[engine] ? i_decoded[engine].ctx : held_r[engine].ctx;
    end
  end

  // Register the blocked test of the next cycle's held results
  always_ff @(posedge i_clk) begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      blocked_r[engine] <= pending_nxt[RAM_ADDR_W'(held_ctx_nxt[engine])];
    end
  end

  assign launch_engine = !(held_valid_r[0] && !blocked_r[0]);
  assign launch = !busy_r
      && ((held_valid_r[0] && !blocked_r[0]) || (held_valid_r[1] && !blocked_r[1]));
  assign launch_ctx = held_r[launch_engine].ctx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) held_valid_r[engine] <= 1'b0;
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (held_take[engine]) held_valid_r[engine] <= 1'b1;
        else if (launch && (32'(launch_engine) == engine)) held_valid_r[engine] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (held_take[engine]) held_r[engine] <= i_decoded[engine];
    end
  end

  // Sequence one correction at a time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      step_r <= '0;
      push_valid_r <= 1'b0;
    end else begin
      if (direct) step_r <= '0;
      else step_r <= {step_r[STEPS-2:0], launch};
      if (launch) busy_r <= 1'b1;
      if (direct || step_r[STEPS-1]) push_valid_r <= 1'b1;
      else if (push_ready) push_valid_r <= 1'b0;
      if (push_valid_r && push_ready) busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (launch) begin
      converged_r <= held_r[launch_engine].converged;
      disagreement_r <= held_r[launch_engine].disagreement;
    end
  end

  // Find the reciprocal of the LLR scale
  always_ff @(posedge i_clk) begin
    if (step_r[0]) begin
      record_r <= record;
      scale_msb_r <= 4'(leading_one(64'(record.scale)));
    end
    if (step_r[1]) begin
      reciprocal_r <= reciprocal(8'({record_r.scale, 8'd0} >> scale_msb_r));
      amount_r <= AMOUNT_W'(record_r.shift) - AMOUNT_W'(scale_msb_r) - AMOUNT_W'(14);
    end
  end

  // Convert the disagreement to correlation units, two register stages
  pbd_demap_multiply #(
      .A_W(DISAGREEMENT_W + 1),
      .B_W(17)
  ) u_convert (
      .i_clk    (i_clk),
      .i_a      ({1'b0, disagreement_r}),
      .i_b      ({1'b0, reciprocal_r}),
      .o_product(product_signed)
  );

  assign product = product_signed[PRODUCT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (step_r[4]) begin
      if (amount_r >= 0) delta_r <= DELTA_W'(product) << amount_r;
      else delta_r <= DELTA_W'(product) >> (-amount_r);
    end
  end

  // Refit the decoder-aided ratio of QPSK and 8PSK over segments
  pbd_demap_refit #(
      .DELTA_W(DELTA_W)
  ) u_refit (
      .i_clk        (i_clk),
      .i_segment    (record_r.segment),
      .i_power      (record_r.power),
      .i_data_count (record_r.data_count),
      .i_correlation(record_r.correlation),
      .i_delta      (delta_r),
      .o_refit      (refit)
  );

  // Report the combined estimate at once, or correct the correlation of a decoder-aided burst
  // The correction of 16APSK holds only for labels that match the reset labels, so other labels
  // take the combined estimate even when the codeword converged. Every other burst reaches the
  // last step decoder-aided.
  assign direct = step_r[0] && !(converged_r && ((record.modulation != MOD_16APSK)
      || record.labels_match));
  assign difference = {1'b0, record_r.correlation} - (CORRELATION_W + 1)'(delta_r);

  // Keep the combined estimate, which also bounds a decoder-aided report from below
  always_ff @(posedge i_clk) begin
    if (step_r[0]) push_r.combined_db <= early_db;
    if (direct) begin
      push_r.sums <= record;
      push_r.sums.aided <= 1'b0;
      push_r.refit <= 1'b0;
      push_r.sent <= 1'b0;
    end
    if (step_r[STEPS-1]) begin
      push_r.sums <= record_r;
      push_r.sums.aided <= 1'b1;
      push_r.refit <= (record_r.modulation != MOD_16APSK);
      push_r.sent <= 1'b0;
      push_r.refit_ratio <= refit;
      if ((delta_r[DELTA_W-1:CORRELATION_W] != '0) || difference[CORRELATION_W]
          || (difference == '0)) begin
        push_r.sums.correlation <= CORRELATION_W'(1);
      end else begin
        push_r.sums.correlation <= difference[CORRELATION_W-1:0];
      end
    end
  end

  // Note the engine, pass and labels of the launched result for its walk
  assign o_lookup_ctx = launch_ctx;

  always_ff @(posedge i_clk) begin
    if (launch) begin
      walk_engine_r <= launch_engine;
      walk_pass_r   <= held_r[launch_engine].pass;
      walk_labels_r <= i_lookup_labels;
    end
  end

  // Walk every converged burst
  assign walk_start = step_r[0] && converged_r;

  // Hold an engine's next result from the launch of a converged result to the end of its walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) walk_hold_r[engine] <= 1'b0;
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (launch && (32'(launch_engine) == engine) && held_r[engine].converged) begin
          walk_hold_r[engine] <= 1'b1;
        end else if (i_fit_valid && o_fit_ready && (32'(running_engine_r) == engine)) begin
          walk_hold_r[engine] <= 1'b0;
        end
      end
    end
  end

  // Queue the walks in the order of their results, at most one per engine
  // A request that finds the queue empty and the walk idle goes to the walk in the same cycle.
  always_comb begin
    walk_request.ctx = record.ctx;
    walk_request.engine = walk_engine_r;
    walk_request.pass = walk_pass_r;
    walk_request.modulation = record.modulation;
    walk_request.labels = walk_labels_r;
    walk_request.data_count = record.data_count;
  end

  pbd_fifo #(
      .WIDTH($bits(walk_request_t)),
      .DEPTH(NUM_ENGINES)
  ) u_walk_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(walk_start && !walk_direct),
      .o_ready(walk_queue_room),
      .i_data (walk_request),
      .o_valid(walk_queued),
      .i_ready(i_walk_ready),
      .o_data (walk_queue_head),
      .o_count(walk_queue_count)
  );

  assign walk_direct = walk_start && !walk_queued && i_walk_ready;
  assign o_walk_valid = walk_queued || walk_start;
  assign o_walk = walk_queued ? walk_queue_head : walk_request;

  always_ff @(posedge i_clk) begin
    if (o_walk_valid && i_walk_ready) running_engine_r <= o_walk.engine;
  end

  // Park the finished record of a walked burst in its engine's slot until the walk ends
  // The slot is claimed when the walk is queued, so the record always finds it free and the
  // correction takes the next result at once.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walked_r <= 1'b0;
      for (int engine = 0; engine < NUM_ENGINES; engine++) slot_state_r[engine] <= SLOT_FREE;
    end else begin
      if (walk_start) walked_r <= 1'b1;
      else if (push_valid_r && push_ready) walked_r <= 1'b0;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        case (slot_state_r[engine])
          SLOT_FREE: begin
            if (walk_start && (32'(walk_engine_r) == engine)) slot_state_r[engine] <= SLOT_WAIT;
          end
          SLOT_WAIT: begin
            if (push_valid_r && walked_r && (32'(walk_engine_r) == engine)) begin
              slot_state_r[engine] <= SLOT_PARKED;
            end
          end
          SLOT_PARKED: begin
            if (i_fit_valid && o_fit_ready && (32'(running_engine_r) == engine)) begin
              slot_state_r[engine] <= SLOT_FREE;
            end
          end
          default: slot_state_r[engine] <= SLOT_FREE;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_valid_r && walked_r) slot_r[walk_engine_r] <= push_r;
  end

  // Present a parked record ahead of the correction's next one
  // A parked record comes at most once a walk, so the correction waits for one report at most.
  assign parked_offer = i_fit_valid && (slot_state_r[running_engine_r] == SLOT_PARKED);
  assign o_fit_ready  = (slot_state_r[running_engine_r] == SLOT_PARKED) && report_ready;
  assign report_valid = parked_offer || (push_valid_r && !walked_r);
  assign push_ready   = walked_r || (report_ready && !parked_offer);

  always_comb begin
    report_sums = push_r;
    if (parked_offer) begin
      report_sums = slot_r[running_engine_r];
      if (i_fit.fitted) begin
        report_sums.sent = 1'b1;
        report_sums.refit_ratio = i_fit.ratio;
      end
    end
  end

  pbd_demap_report u_report (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (report_valid),
      .o_ready     (report_ready),
      .i_sums      (report_sums),
      .o_esn0_valid(o_esn0_valid),
      .i_esn0_ready(i_esn0_ready),
      .o_esn0      (o_esn0)
  );

  assign o_idle = !busy_r && !held_valid_r[0] && !held_valid_r[1] && !o_esn0_valid
      && report_ready && (pending_r == '0) && (slot_state_r[0] == SLOT_FREE)
      && (slot_state_r[1] == SLOT_FREE);

`ifndef SYNTHESIS
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_checks
    a_blocked_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_valid_r[engine] |-> blocked_r[engine] == pending_r[RAM_ADDR_W'(held_r[engine].ctx)]);
  end

  a_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch |-> !busy_r);

  a_estimate_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    launch |-> !pending_r[RAM_ADDR_W'(launch_ctx)]
      && !(early_active_r && (early_ctx_r == launch_ctx))
      && !(sums_write && (i_sums.ctx == launch_ctx)));

  a_queued_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (queued_r & ~pending_r) == '0 && (!next_valid_r || pending_r[RAM_ADDR_W'(next_ctx_r)])
      && (!early_active_r || pending_r[RAM_ADDR_W'(early_ctx_r)]));

  a_queue_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!queue_push || queue_room) && (32'(queue_count) == $countones(
      queued_r
  )));

  a_aided_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step_r[STEPS-1] |-> converged_r
      && ((record_r.modulation != MOD_16APSK) || record_r.labels_match));

  a_one_estimate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) early_start_r |-> combined_ready);

  a_estimate_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    combined_done |-> early_active_r && (combined_ctx == early_ctx_r));

  // Count the walks of each engine without a result and the records owed to the report per ctx
  int walks_open_r[NUM_ENGINES];
  logic walk_running_r;
  logic [PASS_W-1:0] walk_pass_of_r[NUM_ENGINES];
  int owed_r[CONTEXTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_running_r <= 1'b0;
      for (int engine = 0; engine < NUM_ENGINES; engine++) walks_open_r[engine] <= 0;
      for (int index = 0; index < CONTEXTS; index++) owed_r[index] <= 0;
    end else begin
      if (o_walk_valid && i_walk_ready) walk_running_r <= 1'b1;
      else if (i_fit_valid && o_fit_ready) walk_running_r <= 1'b0;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        walks_open_r[engine] <= walks_open_r[engine]
            + ((walk_start && (32'(walk_engine_r) == engine)) ? 1 : 0)
            - ((i_fit_valid && o_fit_ready && (32'(running_engine_r) == engine)) ? 1 : 0);
      end
      for (int index = 0; index < CONTEXTS; index++) begin
        owed_r[index] <= owed_r[index]
            + ((launch && (32'(launch_ctx) == index)) ? 1 : 0)
            - ((report_valid && report_ready && (32'(report_sums.sums.ctx) == index)) ? 1 : 0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_start) walk_pass_of_r[walk_engine_r] <= walk_pass_r;
  end

  a_one_walk_per_engine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_start |-> walk_queue_room && (walks_open_r[walk_engine_r] == 0));

  a_walk_holds_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (walks_open_r[0] == 32'(slot_state_r[0] != SLOT_FREE))
      && (walks_open_r[1] == 32'(slot_state_r[1] != SLOT_FREE)));

  a_walk_holds_engine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (slot_state_r[0] == SLOT_FREE || walk_hold_r[0])
      && (slot_state_r[1] == SLOT_FREE || walk_hold_r[1]));

  a_result_of_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fit_valid |-> walk_running_r && (walks_open_r[running_engine_r] == 1));

  a_walk_after_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_valid && i_walk_ready |-> !walk_running_r);

  a_one_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid_r && walked_r |-> slot_state_r[walk_engine_r] == SLOT_WAIT);

  a_parked_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    parked_offer |-> i_fit.ctx == slot_r[running_engine_r].sums.ctx);

  a_reported_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    report_valid && report_ready |-> owed_r[RAM_ADDR_W'(report_sums.sums.ctx)] > 0);

  a_fit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fit_valid && !o_fit_ready |=> i_fit_valid && $stable(
      i_fit
  ));

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_bank_checks
    a_bank_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_column_valid[engine] && (slot_state_r[engine] != SLOT_FREE)
        |-> i_column[engine].pass[0] != walk_pass_of_r[engine][0]);
  end
`endif

endmodule
