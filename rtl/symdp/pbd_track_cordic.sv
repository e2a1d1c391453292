// Vectoring CORDIC for the phase of a correlation

module pbd_track_cordic #(
    parameter int IN_W = 28,
    parameter int ITERATIONS = 16,
    localparam int ANGLE_FRACTION = 20,
    localparam int LATENCY = ITERATIONS + 2
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  logic signed [IN_W-1:0] i_real,
    input  logic signed [IN_W-1:0] i_imag,
    output logic                   o_valid,
    output logic        [    15:0] o_phase
);

  localparam int W = IN_W + 2;

  typedef logic [ANGLE_FRACTION-1:0] angle_table_t[ITERATIONS];

  // Angles of atan(2^-i) in 2^-20 cycles
  function automatic angle_table_t make_angles();
    angle_table_t angles;
    for (int i = 0; i < ITERATIONS; i++) begin
      angles[i] = ANGLE_FRACTION
          '($rtoi($floor($atan(1.0 / (64'd1 << i)) / (2.0 * 3.141592653589793) * 1048576.0 + 0.5)));
    end
    return angles;
  endfunction

  localparam angle_table_t ANGLES = make_angles();

  logic [LATENCY-1:0] valid_r;
  logic signed [W-1:0] x_r[ITERATIONS+1];
  logic signed [W-1:0] y_r[ITERATIONS+1];
  logic [ANGLE_FRACTION-1:0] z_r[ITERATIONS+1];
  logic [15:0] phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  // Fold the left half plane onto the right
  always_ff @(posedge i_clk) begin
    if (i_real < 0) begin
      x_r[0] <= -W'(i_real);
      y_r[0] <= -W'(i_imag);
      z_r[0] <= ANGLE_FRACTION'(1) << (ANGLE_FRACTION - 1);
    end else begin
      x_r[0] <= W'(i_real);
      y_r[0] <= W'(i_imag);
      z_r[0] <= '0;
    end
  end

  // Rotate towards the real axis
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < ITERATIONS; i++) begin
      if (y_r[i] >= 0) begin
        x_r[i+1] <= x_r[i] + (y_r[i] >>> i);
        y_r[i+1] <= y_r[i] - (x_r[i] >>> i);
        z_r[i+1] <= z_r[i] + ANGLES[i];
      end else begin
        x_r[i+1] <= x_r[i] - (y_r[i] >>> i);
        y_r[i+1] <= y_r[i] + (x_r[i] >>> i);
        z_r[i+1] <= z_r[i] - ANGLES[i];
      end
    end
  end

  // Round to 2^-16 cycles
  /* verilator lint_off UNUSEDSIGNAL */
  // The rounding drops the low bits of the angle
  always_ff @(posedge i_clk) begin
    logic [ANGLE_FRACTION-1:0] rounded;
    rounded = z_r[ITERATIONS] + ANGLE_FRACTION'(1 << (ANGLE_FRACTION - 17));
    phase_r <= rounded[ANGLE_FRACTION-1-:16];
  end
  /* verilator lint_on UNUSEDSIGNAL */

  assign o_valid = valid_r[LATENCY-1];
  assign o_phase = phase_r;

endmodule
