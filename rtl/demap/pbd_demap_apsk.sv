// 16APSK ring constants

module pbd_demap_apsk
  import pbd_pkg::*;
  import pbd_demap_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_start,
    input  logic        [15:0] i_ratio,
    output logic               o_done,
    output apsk_shape_t        o_shape
);

  localparam int COS15_HALF_ROOT = 2798;
  localparam int SIN15_HALF_ROOT = 750;
  localparam int OFFSET_GAIN = 1448;
  localparam int OPERAND_W = 17;
  localparam int ENERGY_W = 40;
  localparam logic [ENERGY_W-1:0] ENERGY_LIMIT = ENERGY_W'(16) << 24;

  typedef enum logic [3:0] {
    APSK_IDLE,
    APSK_TRY,
    APSK_OUTER,
    APSK_TRIAL_SQUARE,
    APSK_OUTER_SQUARE,
    APSK_SUM,
    APSK_COMPARE,
    APSK_RADII,
    APSK_COS,
    APSK_SIN,
    APSK_INNER_SQUARE,
    APSK_OUTER_POWER,
    APSK_INNER_OFFSET,
    APSK_OUTER_OFFSET,
    APSK_DONE
  } apsk_state_e;

  apsk_state_e state_r, state_nxt;
  logic [1:0] wait_r, wait_nxt;
  logic [3:0] bit_index_r, bit_index_nxt;
  logic [15:0] ratio_r, ratio_nxt;
  logic [RADIUS_W-1:0] inner_r, inner_nxt;
  logic [RADIUS_W-1:0] trial_r, trial_nxt;
  logic [OPERAND_W-1:0] outer_r, outer_nxt;
  logic [31:0] trial_square_r, trial_square_nxt;
  logic [ENERGY_W-1:0] energy_r, energy_nxt;
  apsk_shape_t shape_r, shape_nxt;
  logic [OPERAND_W-1:0] operand_a_r, operand_a_nxt;
  logic [OPERAND_W-1:0] operand_b_r, operand_b_nxt;
  /* verilator lint_off UNUSEDSIGNAL */
  // The product of unsigned operands has no sign
  logic signed [2*OPERAND_W+1:0] product_signed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2*OPERAND_W-1:0] product;
  logic product_ready;

  // Multiply in two register stages
  pbd_demap_multiply #(
      .A_W(OPERAND_W + 1),
      .B_W(OPERAND_W + 1)
  ) u_multiply (
      .i_clk    (i_clk),
      .i_a      ({1'b0, operand_a_r}),
      .i_b      ({1'b0, operand_b_r}),
      .o_product(product_signed)
  );

  assign product = product_signed[2*OPERAND_W-1:0];

  assign product_ready = (wait_r == 2'd3);

  // Search the inner radius bit by bit so that 4 R1^2 + 12 R2^2 stays at 16
  always_comb begin
    state_nxt = state_r;
    wait_nxt = (wait_r == 2'd3) ? 2'd0 : wait_r + 1'b1;
    bit_index_nxt = bit_index_r;
    ratio_nxt = ratio_r;
    inner_nxt = inner_r;
    trial_nxt = trial_r;
    outer_nxt = outer_r;
    trial_square_nxt = trial_square_r;
    energy_nxt = energy_r;
    shape_nxt = shape_r;
    operand_a_nxt = operand_a_r;
    operand_b_nxt = operand_b_r;

    case (state_r)
      APSK_IDLE: begin
        wait_nxt = '0;
        if (i_start) begin
          ratio_nxt = i_ratio;
          inner_nxt = '0;
          bit_index_nxt = 4'(RADIUS_W - 1);
          state_nxt = APSK_TRY;
        end
      end

      APSK_TRY: begin
        trial_nxt = inner_r | RADIUS_W'(1 << bit_index_r);
        operand_a_nxt = OPERAND_W'(ratio_r);
        operand_b_nxt = OPERAND_W'(inner_r | RADIUS_W'(1 << bit_index_r));
        wait_nxt = '0;
        state_nxt = APSK_OUTER;
      end

      APSK_OUTER: begin
        if (product_ready) begin
          outer_nxt = OPERAND_W'(product >> 12);
          operand_a_nxt = OPERAND_W'(trial_r);
          operand_b_nxt = OPERAND_W'(trial_r);
          state_nxt = APSK_TRIAL_SQUARE;
        end
      end

      APSK_TRIAL_SQUARE: begin
        if (product_ready) begin
          trial_square_nxt = 32'(product);
          operand_a_nxt = outer_r;
          operand_b_nxt = outer_r;
          state_nxt = APSK_OUTER_SQUARE;
        end
      end

      APSK_OUTER_SQUARE: begin
        if (product_ready) begin
          energy_nxt = ENERGY_W'(product) * 12;
          state_nxt  = APSK_SUM;
        end
      end

      APSK_SUM: begin
        energy_nxt = energy_r + ENERGY_W'({trial_square_r, 2'b00});
        state_nxt  = APSK_COMPARE;
      end

      APSK_COMPARE: begin
        if (energy_r <= ENERGY_LIMIT) inner_nxt = trial_r;
        if (bit_index_r == '0) begin
          operand_a_nxt = OPERAND_W'(ratio_r);
          operand_b_nxt = OPERAND_W'((energy_r <= ENERGY_LIMIT) ? trial_r : inner_r);
          wait_nxt = '0;
          state_nxt = APSK_RADII;
        end else begin
          bit_index_nxt = bit_index_r - 1'b1;
          state_nxt = APSK_TRY;
        end
      end

      APSK_RADII: begin
        if (product_ready) begin
          outer_nxt = OPERAND_W'(product >> 12);
          shape_nxt.inner_half = inner_r >> 1;
          shape_nxt.outer_half = RADIUS_W'(product >> 13);
          operand_a_nxt = OPERAND_W'(product >> 12);
          operand_b_nxt = OPERAND_W'(COS15_HALF_ROOT);
          state_nxt = APSK_COS;
        end
      end

      APSK_COS: begin
        if (product_ready) begin
          shape_nxt.outer_cos = RADIUS_W'(product >> 12);
          operand_b_nxt = OPERAND_W'(SIN15_HALF_ROOT);
          state_nxt = APSK_SIN;
        end
      end

      APSK_SIN: begin
        if (product_ready) begin
          shape_nxt.outer_sin = RADIUS_W'(product >> 12);
          operand_a_nxt = OPERAND_W'(inner_r);
          operand_b_nxt = OPERAND_W'(inner_r);
          state_nxt = APSK_INNER_SQUARE;
        end
      end

      APSK_INNER_SQUARE: begin
        if (product_ready) begin
          operand_a_nxt = OPERAND_W'(product >> 12);
          operand_b_nxt = OPERAND_W'(OFFSET_GAIN);
          shape_nxt.inner_energy = RADIUS_W'(product >> 12);
          state_nxt = APSK_INNER_OFFSET;
        end
      end

      APSK_INNER_OFFSET: begin
        if (product_ready) begin
          shape_nxt.inner_offset = OFFSET_W'(product >> 12);
          operand_a_nxt = outer_r;
          operand_b_nxt = outer_r;
          state_nxt = APSK_OUTER_POWER;
        end
      end

      APSK_OUTER_POWER: begin
        if (product_ready) begin
          operand_a_nxt = OPERAND_W'(product >> 12);
          operand_b_nxt = OPERAND_W'(OFFSET_GAIN);
          shape_nxt.outer_energy = RADIUS_W'(product >> 12);
          state_nxt = APSK_OUTER_OFFSET;
        end
      end

      APSK_OUTER_OFFSET: begin
        if (product_ready) begin
          shape_nxt.outer_offset = OFFSET_W'(product >> 12);
          state_nxt = APSK_DONE;
        end
      end

      APSK_DONE: begin
        state_nxt = APSK_IDLE;
      end

      default: state_nxt = APSK_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= APSK_IDLE;
      wait_r  <= '0;
    end else begin
      state_r <= state_nxt;
      wait_r  <= wait_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    bit_index_r <= bit_index_nxt;
    ratio_r <= ratio_nxt;
    inner_r <= inner_nxt;
    trial_r <= trial_nxt;
    outer_r <= outer_nxt;
    trial_square_r <= trial_square_nxt;
    energy_r <= energy_nxt;
    shape_r <= shape_nxt;
    operand_a_r <= operand_a_nxt;
    operand_b_r <= operand_b_nxt;
  end

  assign o_done  = (state_r == APSK_DONE);
  assign o_shape = shape_r;

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == APSK_IDLE);
`endif

endmodule
