// Shift value reducer

module pbd_ldpc_shift_reduce
  import pbd_pkg::*;
  import pbd_ldpc_pkg::*;
#(
    parameter int PAYLOAD_W = 8
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_flush,
    input  logic                 i_enable,
    input  logic                 i_valid,
    input  logic [  SHIFT_W-1:0] i_value,
    input  logic [PAYLOAD_W-1:0] i_payload,
    input  logic [     ZC_W-1:0] i_modulus,
    output logic                 o_valid,
    output logic [  SHIFT_W-1:0] o_value,
    output logic [PAYLOAD_W-1:0] o_payload
);

  // Two compare-and-subtract steps a stage, multiples 64, 32 down to 1
  localparam int STAGES = 4;
  localparam int WIDE_W = SHIFT_W + 7;

  logic [STAGES-1:0] valid_r;
  logic [SHIFT_W-1:0] value_r[STAGES];
  logic [PAYLOAD_W-1:0] payload_r[STAGES];
  logic [SHIFT_W-1:0] value_nxt[STAGES];

  function automatic logic [SHIFT_W-1:0] reduce_step(
      input logic [SHIFT_W-1:0] value, input logic [ZC_W-1:0] modulus, input int unsigned power);
    logic [WIDE_W-1:0] multiple;
    multiple = WIDE_W'(modulus) << power;
    if (WIDE_W'(value) >= multiple) begin
      return value - SHIFT_W'(multiple);
    end
    return value;
  endfunction

  // Reduce by the stage's two multiples
  always_comb begin
    for (int stage = 0; stage < STAGES; stage++) begin
      logic [SHIFT_W-1:0] source;
      source = (stage == 0) ? i_value : value_r[stage-1];
      if (stage < STAGES - 1) begin
        value_nxt[stage] =
            reduce_step(reduce_step(source, i_modulus, 6 - 2 * stage), i_modulus, 5 - 2 * stage);
      end else begin
        value_nxt[stage] = reduce_step(source, i_modulus, 0);
      end
    end
  end

  // Advance the stages together
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else if (i_enable) begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        value_r[stage]   <= value_nxt[stage];
        payload_r[stage] <= (stage == 0) ? i_payload : payload_r[stage-1];
      end
    end
  end

  assign o_valid   = valid_r[STAGES-1];
  assign o_value   = value_r[STAGES-1];
  assign o_payload = payload_r[STAGES-1];

`ifndef SYNTHESIS
  a_modulus_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> i_modulus >= ZC_W'(2));

  a_reduced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> ZC_W'(o_value) < i_modulus);
`endif

endmodule
