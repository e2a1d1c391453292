// Burst timeline monitor

module pbd_tb_timeline
  import pbd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [63:0] i_sample_count,
    input logic i_burst_valid,
    input burst_t i_burst,
    input logic i_fill_valid,
    input logic i_fill_ready,
    input pool_fill_t i_fill,
    input logic i_dp_symbol_valid,
    input logic i_dp_symbol_ready,
    input symbol_beat_t i_dp_symbol,
    input logic i_track_symbol_valid,
    input logic i_track_symbol_ready,
    input symbol_beat_t i_track_symbol,
    input logic i_llr_valid,
    input logic i_llr_ready,
    input llr_beat_t i_llr,
    input logic i_chunk_done_valid,
    input ctx_t i_chunk_done,
    input logic i_job_valid,
    input logic i_job_ready,
    input decode_job_t i_job,
    input logic [NUM_ENGINES-1:0] i_engine_job_valid,
    input logic [NUM_ENGINES-1:0] i_engine_job_ready,
    input engine_job_t [NUM_ENGINES-1:0] i_engine_job,
    input logic [NUM_ENGINES-1:0] i_engine_release_valid,
    input logic [NUM_ENGINES-1:0] i_hard_valid,
    input logic [NUM_ENGINES-1:0] i_hard_ready,
    input hard_beat_t [NUM_ENGINES-1:0] i_hard,
    input logic [NUM_ENGINES-1:0] i_result_valid,
    input logic [NUM_ENGINES-1:0] i_result_ready,
    input engine_result_t [NUM_ENGINES-1:0] i_result,
    input logic i_esn0_valid,
    input logic i_esn0_ready,
    input esn0_metrics_t i_esn0,
    input logic i_awvalid,
    input logic i_awready,
    input logic i_ctx_release_valid,
    input ctx_t i_ctx_release,
    input logic i_stop_pending,
    input logic i_step
);

  localparam int CONTEXTS = 2 ** CTX_W;

  bit enabled;
  longint unsigned cycle;
  logic [CONTEXTS-1:0] uw_alone;
  bit stop_pending_last;
  bit step_last;
  stime_t end_time[CONTEXTS];
  logic [15:0] tag[CONTEXTS];
  bit tail[CONTEXTS];
  bit dp_started[CONTEXTS];
  bit track_started[CONTEXTS];
  ctx_t engine_ctx[NUM_ENGINES];

  initial begin
    enabled = $test$plusargs("timeline");
    cycle   = 0;
    foreach (tail[ctx]) begin
      tail[ctx] = 0;
      dp_started[ctx] = 0;
      track_started[ctx] = 0;
    end
  end

  // Print one event of a burst with its cycle and its distance from the end time
  function automatic void event_line(ctx_t ctx, string text);
    int signed since_end;
    since_end = int'(i_sample_count[31:0] - end_time[ctx]);
    $display("[%0d] timeline ctx %0d tag %h end%0s%0d: %s", cycle, ctx, tag[ctx],
             since_end < 0 ? "" : "+", since_end, text);
  endfunction

  // Count the stops and steps issued while a chunk that holds a UW alone is in progress, from
  // its first UW symbol on DATAPATH_SYMBOL to its end on TRACK_SYMBOL
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      uw_alone = '0;
      stop_pending_last = 0;
      step_last = 0;
    end else begin
      if (i_dp_symbol_valid && i_dp_symbol_ready) begin
        if (i_dp_symbol.kind == SYM_UW) uw_alone[i_dp_symbol.ctx] = 1'b1;
        if (i_dp_symbol.kind == SYM_DATA) uw_alone[i_dp_symbol.ctx] = 1'b0;
      end
      if ((i_stop_pending && !stop_pending_last) || (i_step && !step_last)) begin
        if (uw_alone != '0) begin
          pbd_tb_pkg::uw_chunk_stops++;
          $display("[%0d] timeline: %0s while a UW chunk is in progress", cycle,
                   i_step ? "step" : "stop");
        end
      end
      stop_pending_last = i_stop_pending;
      step_last = i_step;
      if (i_track_symbol_valid && i_track_symbol_ready && i_track_symbol.chunk_last) begin
        if (enabled && uw_alone[i_track_symbol.ctx] && i_track_symbol.kind == SYM_UW)
          $display(
              "[%0d] timeline ctx %0d: UW chunk ended on TRACK_SYMBOL", cycle, i_track_symbol.ctx
          );
        uw_alone[i_track_symbol.ctx] = 1'b0;
      end
    end
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (enabled && i_rst_n) begin

      // Remember each burst's end time
      if (i_burst_valid) begin
        end_time[i_burst.ctx] = i_burst.end_time;
        tag[i_burst.ctx] = i_burst.tag;
        tail[i_burst.ctx] = 0;
        dp_started[i_burst.ctx] = 0;
        track_started[i_burst.ctx] = 0;
      end

      // Follow the pool fill after the end time
      if (i_fill_valid && i_fill_ready
          && int'(i_sample_count[31:0] - end_time[i_fill.ctx]) >= 0) begin
        tail[i_fill.ctx] = 1;
        event_line(i_fill.ctx, $sformatf(
                   "pool fill %0d samples%0s", i_fill.samples, i_fill.complete ? " complete" : ""));
      end

      // Mark the datapath and tracking streams of the tail
      if (i_dp_symbol_valid && i_dp_symbol_ready && tail[i_dp_symbol.ctx]) begin
        if (!dp_started[i_dp_symbol.ctx]) begin
          dp_started[i_dp_symbol.ctx] = 1;
          event_line(i_dp_symbol.ctx, $sformatf("datapath first symbol (kind %0d)", i_dp_symbol.kind
                     ));
        end
        if (i_dp_symbol.chunk_last || i_dp_symbol.burst_last)
          event_line(i_dp_symbol.ctx, $sformatf(
                     "datapath symbol%0s%0s (kind %0d)",
                     i_dp_symbol.chunk_last ? " chunk_last" : "",
                     i_dp_symbol.burst_last ? " burst_last" : "",
                     i_dp_symbol.kind
                     ));
      end
      if (i_track_symbol_valid && i_track_symbol_ready && tail[i_track_symbol.ctx]) begin
        if (!track_started[i_track_symbol.ctx]) begin
          track_started[i_track_symbol.ctx] = 1;
          event_line(i_track_symbol.ctx, "tracking first symbol");
        end
        if (i_track_symbol.chunk_last || i_track_symbol.burst_last)
          event_line(i_track_symbol.ctx, $sformatf(
                     "tracking symbol%0s%0s",
                     i_track_symbol.chunk_last ? " chunk_last" : "",
                     i_track_symbol.burst_last ? " burst_last" : ""
                     ));
      end

      // Follow the burst through the demapper and rate recovery
      if (i_llr_valid && i_llr_ready && i_llr.burst_last)
        event_line(i_llr.ctx, "demapper last LLR beat");
      if (i_chunk_done_valid && tail[i_chunk_done])
        event_line(i_chunk_done, "rate recovery chunk done");
      if (i_job_valid && i_job_ready)
        event_line(i_job.ctx, $sformatf("decode job queued, buffer %0d", i_job.buffer));

      // Follow the engines and the output
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (i_engine_job_valid[engine] && i_engine_job_ready[engine]) begin
          engine_ctx[engine] = i_engine_job[engine].ctx;
          event_line(i_engine_job[engine].ctx, $sformatf("engine %0d job accepted", engine));
        end
        if (i_engine_release_valid[engine])
          event_line(engine_ctx[engine], $sformatf("engine %0d buffer released", engine));
        if (i_hard_valid[engine] && i_hard_ready[engine] && i_hard[engine].last)
          event_line(i_hard[engine].ctx, $sformatf("engine %0d last hard beat", engine));
        if (i_result_valid[engine] && i_result_ready[engine])
          event_line(i_result[engine].ctx, $sformatf(
                     "engine %0d result, %0d iterations%0s",
                     engine,
                     i_result[engine].iterations,
                     i_result[engine].converged ? ", converged" : ""
                     ));
      end
      if (i_esn0_valid && i_esn0_ready) event_line(i_esn0.ctx, "Es/N0 estimate taken");
      if (i_awvalid && i_awready) $display("[%0d] timeline report write address", cycle);
      if (i_ctx_release_valid) begin
        event_line(i_ctx_release, "context released");
        tail[i_ctx_release] = 0;
      end
    end
  end

endmodule

bind pbd_top pbd_tb_timeline u_timeline (
    .i_clk                 (i_clk),
    .i_rst_n               (i_rst_n),
    .i_sample_count        (i_sample_count),
    .i_burst_valid         (tp_burst_valid),
    .i_burst               (tp_burst),
    .i_fill_valid          (pool_fill_valid_gated),
    .i_fill_ready          (dp_fill_ready),
    .i_fill                (pool_fill),
    .i_dp_symbol_valid     (dp_symbol_valid_gated),
    .i_dp_symbol_ready     (track_symbol_ready),
    .i_dp_symbol           (dp_symbol),
    .i_track_symbol_valid  (track_symbol_valid_gated),
    .i_track_symbol_ready  (demap_symbol_ready),
    .i_track_symbol        (track_symbol),
    .i_llr_valid           (demap_llr_valid_gated),
    .i_llr_ready           (rr_llr_ready),
    .i_llr                 (demap_llr),
    .i_chunk_done_valid    (rr_chunk_done_valid),
    .i_chunk_done          (rr_chunk_done),
    .i_job_valid           (rr_job_valid_gated),
    .i_job_ready           (ds_job_ready),
    .i_job                 (rr_job),
    .i_engine_job_valid    ({ds_engine_job_valid_gated[1], ds_engine_job_valid_gated[0]}),
    .i_engine_job_ready    ({ldpc_job_ready[1], ldpc_job_ready[0]}),
    .i_engine_job          ({ds_engine_job[1], ds_engine_job[0]}),
    .i_engine_release_valid({ldpc_release_valid[1], ldpc_release_valid[0]}),
    .i_hard_valid          ({ldpc_hard_valid_gated[1], ldpc_hard_valid_gated[0]}),
    .i_hard_ready          ({out_hard_ready[1], out_hard_ready[0]}),
    .i_hard                ({ldpc_hard[1], ldpc_hard[0]}),
    .i_result_valid        ({ldpc_result_valid_gated[1], ldpc_result_valid_gated[0]}),
    .i_result_ready        ({result_ready[1], result_ready[0]}),
    .i_result              ({ldpc_result[1], ldpc_result[0]}),
    .i_esn0_valid          (demap_esn0_valid_gated),
    .i_esn0_ready          (out_esn0_ready),
    .i_esn0                (demap_esn0),
    .i_awvalid             (out_awvalid),
    .i_awready             (out_awready),
    .i_ctx_release_valid   (out_ctx_release_valid),
    .i_ctx_release         (out_ctx_release),
    .i_stop_pending        (u_debug.stop_in_force_r && !u_debug.stopped_r),
    .i_step                (|gate_step)
);
