// Es/N0 report of one burst

module pbd_demap_report
  import pbd_pkg::*;
  import pbd_demap_pkg::*;
  import pbd_demap_tables_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_valid,
    output logic          o_ready,
    input  esn0_final_t   i_sums,
    output logic          o_esn0_valid,
    input  logic          i_esn0_ready,
    output esn0_metrics_t o_esn0
);

  localparam logic signed [15:0] REFIT_FROM = 16'sd1536;
  localparam logic signed [16:0] AIDED_MARGIN = 17'sd256;

  typedef enum logic [1:0] {
    REPORT_IDLE,
    REPORT_AIDED,
    REPORT_REFIT,
    REPORT_OUTPUT
  } report_state_e;

  report_state_e state_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The LLR scale, known-symbol and segment fields were used before this stage
  esn0_sums_t sums_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic refit_r;
  logic sent_r;
  refit_t refit_ratio_r;
  logic start;
  esn0_request_t request;
  logic convert_done;
  logic signed [15:0] convert_db;
  logic signed [15:0] combined_db_r;
  logic below_combined;
  logic signed [15:0] esn0_db_r;

  // Choose the whole-burst or the refitted conversion
  // A fit over the sent points takes the refit conversion through the QPSK table, which is the
  // identity, whatever the modulation.
  always_comb begin
    request.aided = 1'b1;
    request.refit = (state_r == REPORT_REFIT);
    request.refit_ratio = refit_ratio_r;
    request.modulation = sent_r ? MOD_QPSK : sums_r.modulation;
    request.ring = sums_r.ring;
    request.correlation = sums_r.correlation;
    request.power = sums_r.power;
    request.energy = sums_r.energy;
  end

  pbd_demap_esn0 u_convert (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (start),
      .i_request(request),
      .o_done   (convert_done),
      .o_esn0_db(convert_db)
  );

  assign o_ready = (state_r == REPORT_IDLE);

  // Sequence the conversions of one burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= REPORT_IDLE;
      start   <= 1'b0;
    end else begin
      start <= 1'b0;
      case (state_r)
        // Present the combined estimate, formed when the sums were stored, at once
        REPORT_IDLE: begin
          if (i_valid && i_sums.sent) begin
            start   <= 1'b1;
            state_r <= REPORT_REFIT;
          end else if (i_valid) begin
            start   <= i_sums.sums.aided;
            state_r <= i_sums.sums.aided ? REPORT_AIDED : REPORT_OUTPUT;
          end
        end
        // Refit only from 6 dB, where a slow residual error starts to matter
        REPORT_AIDED: begin
          if (convert_done) begin
            if (refit_r && (convert_db >= REFIT_FROM)) begin
              start   <= 1'b1;
              state_r <= REPORT_REFIT;
            end else begin
              state_r <= REPORT_OUTPUT;
            end
          end
        end
        REPORT_REFIT: begin
          if (convert_done) state_r <= REPORT_OUTPUT;
        end
        REPORT_OUTPUT: begin
          if (i_esn0_ready) state_r <= REPORT_IDLE;
        end
        default: state_r <= REPORT_IDLE;
      endcase
    end
  end

  // Fall back to the combined estimate more than 1 dB above a decoder-aided one
  // A tracking error that turns decisions adds to the disagreement sum as if it were noise, and
  // the combined estimate, which does not use that sum, then reads well above. A fit over the
  // sent points takes no such noise and is reported as it is.
  assign below_combined = (17'(convert_db) + AIDED_MARGIN) < 17'(combined_db_r);

  always_ff @(posedge i_clk) begin
    if (o_ready && i_valid) begin
      sums_r <= i_sums.sums;
      refit_r <= i_sums.refit;
      sent_r <= i_sums.sent;
      refit_ratio_r <= i_sums.refit_ratio;
      combined_db_r <= i_sums.combined_db;
      esn0_db_r <= i_sums.combined_db;
    end
    if ((state_r == REPORT_AIDED || state_r == REPORT_REFIT) && convert_done) begin
      esn0_db_r <= (below_combined && !sent_r) ? combined_db_r : convert_db;
    end
  end

  assign o_esn0_valid = (state_r == REPORT_OUTPUT);
  assign o_esn0.ctx = sums_r.ctx;
  assign o_esn0.esn0_db = esn0_db_r;

`ifndef SYNTHESIS
  a_not_below_combined :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_esn0_valid && !sent_r |-> (17'(esn0_db_r) + AIDED_MARGIN) >= 17'(combined_db_r));

  a_esn0_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_esn0_valid && !i_esn0_ready |=> o_esn0_valid && $stable(
      o_esn0
  ));
`endif

endmodule
