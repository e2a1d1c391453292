// Reciprocal by table

module pbd_detect_recip
  import pbd_detect_pkg::*;
#(
    parameter int WIDTH = 32
) (
    input logic i_clk,

    input  logic [        WIDTH-1:0] i_value,
    output logic [      RECIP_W-1:0] o_mantissa,
    output logic [$clog2(WIDTH)-1:0] o_exponent
);

  localparam int EXP_W = $clog2(WIDTH);
  localparam int ENTRIES = 1 << RECIP_INDEX_W;
  localparam int SCALE_BITS = RECIP_W - 1 + RECIP_INDEX_W;

  typedef logic [ENTRIES-1:0][RECIP_W-1:0] table_t;

  // Tabulate 1 / (1 + index / ENTRIES) in Q16, rounded
  function automatic table_t build_table();
    table_t result;
    for (int index = 0; index < ENTRIES; index++) begin
      result[index] = RECIP_W'(((64'd1 << SCALE_BITS) + 64'(ENTRIES + index) / 2) / 64'(ENTRIES + index));
    end
    return result;
  endfunction

  localparam table_t RECIPROCAL = build_table();

  logic [WIDTH-1:0] value_r;
  logic [EXP_W-1:0] lead;
  logic [EXP_W-1:0] lead_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the bits below the leading one index the table
  logic [WIDTH-1:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RECIP_INDEX_W-1:0] index_r;
  logic [EXP_W-1:0] exponent_r;
  logic [EXP_W-1:0] exponent_d_r;
  logic [RECIP_W-1:0] mantissa_r;

  // Find the leading one
  always_comb begin
    lead = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      if (i_value[bit_index]) begin
        lead = EXP_W'(bit_index);
      end
    end
  end

  // Normalise, then look up
  assign shifted = value_r << (EXP_W'(WIDTH - 1) - lead_r);

  always_ff @(posedge i_clk) begin
    value_r <= i_value;
    lead_r <= lead;
    index_r <= shifted[WIDTH-2-:RECIP_INDEX_W];
    exponent_r <= lead_r;
    exponent_d_r <= exponent_r;
    mantissa_r <= RECIPROCAL[index_r];
  end

  assign o_mantissa = mantissa_r;
  assign o_exponent = exponent_d_r;

endmodule
