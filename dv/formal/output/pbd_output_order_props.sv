// Report and payload order properties of the output unit

`include "pbd_formal_defs.svh"

module pbd_output_order_props
  import pbd_pkg::*;
  import pbd_output_pkg::*;
#(
    parameter int CONTEXTS = NUM_CONTEXTS,
    parameter int PAYLOAD_BUFFERS = NUM_PAYLOAD_BUFFERS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic checking,

    input logic   i_burst_valid,
    input burst_t i_burst,

    input logic     i_verdict_valid,
    input verdict_t i_verdict,

    input logic     i_reject_valid,
    input outcome_t i_reject,

    input logic          o_report_valid,
    input logic          i_report_ready,
    input report_entry_t o_report,

    input logic        o_stream_valid,
    input logic        i_stream_ready,
    input stream_job_t o_stream,

    input logic o_idle,

    // Arms the order watch on the accepted burst of this cycle (free in a proof)
    input logic i_watch
);

  // Track accepted bursts until their report leaves
  logic [CONTEXTS-1:0] pending_r;
  logic [CONTEXTS-1:0] pending_before_r;
  logic [CONTEXTS-1:0] verdict_seen_r;
  logic [PAYLOAD_BUFFERS-1:0] payload_owed_r;
  logic report_out;
  logic burst_report_out;
  logic payload_out;
  logic pass_verdict;

  assign report_out = o_report_valid && i_report_ready;
  assign burst_report_out = report_out && o_report.has_ctx;
  assign payload_out = o_stream_valid && i_stream_ready;
  assign pass_verdict = i_verdict_valid && (i_verdict.status == STATUS_CRC_PASS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r        <= '0;
      pending_before_r <= '0;
      verdict_seen_r   <= '0;
      payload_owed_r   <= '0;
    end else begin
      pending_before_r <= pending_r;
      if (burst_report_out) pending_r[o_report.ctx] <= 1'b0;
      if (i_burst_valid) begin
        pending_r[i_burst.ctx]      <= 1'b1;
        verdict_seen_r[i_burst.ctx] <= 1'b0;
      end
      if (i_verdict_valid) verdict_seen_r[i_verdict.ctx] <= 1'b1;
      if (payload_out) payload_owed_r[o_stream.payload_buffer] <= 1'b0;
      if (pass_verdict) payload_owed_r[i_verdict.payload_buffer] <= 1'b1;
    end
  end

  // Follow one accepted burst and the next one of its carrier, then start again
  typedef enum logic [1:0] {
    WATCH_IDLE,
    WATCH_FIRST,
    WATCH_BOTH
  } watch_e;

  watch_e   watch_r;
  carrier_t watch_carrier_r;
  ctx_t first_ctx_r, second_ctx_r;
  logic first_report_r, second_report_r;
  logic first_payload_r, second_payload_r;
  paybuf_t first_buffer_r, second_buffer_r;
  logic second_report_out;
  logic second_payload_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r          <= WATCH_IDLE;
      first_report_r   <= 1'b0;
      second_report_r  <= 1'b0;
      first_payload_r  <= 1'b0;
      second_payload_r <= 1'b0;
    end else begin
      case (watch_r)
        WATCH_IDLE: begin
          if (i_burst_valid && i_watch) begin
            watch_r         <= WATCH_FIRST;
            watch_carrier_r <= i_burst.carrier;
            first_ctx_r     <= i_burst.ctx;
            first_report_r  <= 1'b1;
          end
        end
        WATCH_FIRST: begin
          if (i_burst_valid && i_burst.carrier == watch_carrier_r) begin
            watch_r         <= WATCH_BOTH;
            second_ctx_r    <= i_burst.ctx;
            second_report_r <= 1'b1;
          end
        end
        default: begin
          if (!first_report_r && !second_report_r && !first_payload_r && !second_payload_r) begin
            watch_r <= WATCH_IDLE;
          end
        end
      endcase

      if (burst_report_out && first_report_r && o_report.ctx == first_ctx_r) begin
        first_report_r <= 1'b0;
      end
      if (burst_report_out && second_report_r && o_report.ctx == second_ctx_r) begin
        second_report_r <= 1'b0;
      end

      if (pass_verdict && first_report_r && i_verdict.ctx == first_ctx_r) begin
        first_payload_r <= 1'b1;
        first_buffer_r  <= i_verdict.payload_buffer;
      end else if (payload_out && first_payload_r && o_stream.payload_buffer == first_buffer_r) begin
        first_payload_r <= 1'b0;
      end
      if (pass_verdict && second_report_r && i_verdict.ctx == second_ctx_r) begin
        second_payload_r <= 1'b1;
        second_buffer_r  <= i_verdict.payload_buffer;
      end else if (payload_out && second_payload_r && o_stream.payload_buffer == second_buffer_r) begin
        second_payload_r <= 1'b0;
      end
    end
  end

  assign second_report_out = burst_report_out && second_report_r && o_report.ctx == second_ctx_r;
  assign second_payload_out = payload_out && second_payload_r &&
      o_stream.payload_buffer == second_buffer_r;

  // Contract of the neighbours: contexts are reused only after their report, one verdict
  // a burst, a payload buffer holds one payload at a time, rejections carry no context
  `PBD_ASSUME(m_burst_on_free_context, !i_burst_valid || !pending_r[i_burst.ctx])
  `PBD_ASSUME(m_verdict_once,
              !i_verdict_valid || (pending_r[i_verdict.ctx] && !verdict_seen_r[i_verdict.ctx]))
  `PBD_ASSUME(m_verdict_not_with_burst,
              !(i_verdict_valid && i_burst_valid && i_verdict.ctx == i_burst.ctx))
  `PBD_ASSUME(m_payload_buffer_free, !pass_verdict || !payload_owed_r[i_verdict.payload_buffer])
  `PBD_ASSUME(m_reject_without_context, !i_reject_valid || !i_reject.has_ctx)

  // Exactly one report for every accepted burst, none for another context
  `PBD_ASSERT(p_report_once, !burst_report_out || pending_r[o_report.ctx])
  `PBD_ASSERT(p_report_after_verdict, !burst_report_out || verdict_seen_r[o_report.ctx])
  // The idle flag is registered, so it answers for the cycle before
  `PBD_ASSERT(p_idle_without_pending, !o_idle || (pending_before_r == '0))

  // At most one payload, and only for a burst that passed its CRC
  `PBD_ASSERT(p_payload_once, !payload_out || payload_owed_r[o_stream.payload_buffer])

  // Reports and payloads in acceptance order per carrier
  `PBD_ASSERT(p_report_order, !second_report_out || !first_report_r)
  `PBD_ASSERT(p_payload_order, !second_payload_out || !first_payload_r)

endmodule
