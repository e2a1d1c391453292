// Frame boundary test

module pbd_timeplan_frame_check
  import pbd_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_start,
    input  time_t        i_time,
    input  time_t        i_reference,
    input  logic  [31:0] i_period,
    output logic         o_busy,
    output logic         o_done,
    output logic         o_on_boundary
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_HIGH,
    ST_REDUCE,
    ST_DONE
  } state_e;

  state_e state_r, state_nxt;
  logic [31:0] low_r, low_nxt;
  logic borrow_r, borrow_nxt;
  logic [31:0] time_high_r, time_high_nxt;
  logic [31:0] reference_high_r, reference_high_nxt;
  logic [31:0] period_r, period_nxt;
  logic [TIME_W-1:0] value_r, value_nxt;
  logic negative_r, negative_nxt;
  logic [32:0] remainder_r, remainder_nxt;
  logic [5:0] bit_count_r, bit_count_nxt;
  logic [32:0] shifted;

  assign shifted = {remainder_r[31:0], value_r[TIME_W-1]};

  // Subtract the reference, then reduce one bit a cycle
  always_comb begin
    state_nxt          = state_r;
    low_nxt            = low_r;
    borrow_nxt         = borrow_r;
    time_high_nxt      = time_high_r;
    reference_high_nxt = reference_high_r;
    period_nxt         = period_r;
    value_nxt          = value_r;
    negative_nxt       = negative_r;
    remainder_nxt      = remainder_r;
    bit_count_nxt      = bit_count_r;

    case (state_r)
      ST_IDLE: begin
        if (i_start) begin
          {borrow_nxt, low_nxt} = {1'b0, i_time[31:0]} - {1'b0, i_reference[31:0]};
          time_high_nxt = i_time[63:32];
          reference_high_nxt = i_reference[63:32];
          period_nxt = i_period;
          state_nxt = ST_HIGH;
        end
      end
      ST_HIGH: begin
        value_nxt = {time_high_r - reference_high_r - 32'(borrow_r), low_r};
        negative_nxt = value_nxt[TIME_W-1];
        remainder_nxt = '0;
        bit_count_nxt = '0;
        state_nxt = ST_REDUCE;
      end
      ST_REDUCE: begin
        remainder_nxt = (shifted >= {1'b0, period_r}) ? shifted - {1'b0, period_r} : shifted;
        value_nxt = value_r << 1;
        bit_count_nxt = bit_count_r + 1'b1;
        if (bit_count_r == 6'd63) begin
          state_nxt = ST_DONE;
        end
      end
      default: begin
        state_nxt = ST_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    low_r            <= low_nxt;
    borrow_r         <= borrow_nxt;
    time_high_r      <= time_high_nxt;
    reference_high_r <= reference_high_nxt;
    period_r         <= period_nxt;
    value_r          <= value_nxt;
    negative_r       <= negative_nxt;
    remainder_r      <= remainder_nxt;
    bit_count_r      <= bit_count_nxt;
  end

  assign o_busy = state_r != ST_IDLE;
  assign o_done = state_r == ST_DONE;
  assign o_on_boundary = !negative_r && (period_r != '0) && (remainder_r == '0);

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);
`endif

endmodule
