// Pipelined CORDIC, rotation or vectoring per beat

module pbd_coarse_cordic
  import pbd_detect_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                       i_valid,
    input logic                       i_vector,
    input logic signed [CORDIC_W-1:0] i_x,
    input logic signed [CORDIC_W-1:0] i_y,
    input logic signed [ ANGLE_W-1:0] i_z,

    output logic                       o_valid,
    output logic signed [CORDIC_W-1:0] o_x,
    output logic signed [CORDIC_W-1:0] o_y,
    output logic signed [ ANGLE_W-1:0] o_z
);

  localparam logic signed [ANGLE_W-1:0] QUARTER = ANGLE_W'(1 << (ANGLE_W - 2));
  localparam int LOW_W = CORDIC_W / 2;

  // Arctangent of 2^-i, full circle 2^20
  localparam int ATAN[CORDIC_STAGES] = '{
      131072,
      77376,
      40884,
      20753,
      10417,
      5213,
      2607,
      1304,
      652,
      326,
      163,
      81,
      41,
      20,
      10,
      5,
      3,
      1
  };

  logic [CORDIC_STAGES:0] valid_r;
  logic mode_r[CORDIC_STAGES+1];
  logic signed [CORDIC_W-1:0] x_r[CORDIC_STAGES+1];
  logic signed [CORDIC_W-1:0] y_r[CORDIC_STAGES+1];
  logic signed [ANGLE_W-1:0] z_r[CORDIC_STAGES+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[CORDIC_STAGES-1:0], i_valid};
    end
  end

  // Fold into the right half plane
  always_ff @(posedge i_clk) begin
    mode_r[0] <= i_vector;
    if (i_vector) begin
      if (i_x >= 0) begin
        x_r[0] <= i_x;
        y_r[0] <= i_y;
        z_r[0] <= '0;
      end else if (i_y >= 0) begin
        x_r[0] <= i_y;
        y_r[0] <= -i_x;
        z_r[0] <= QUARTER;
      end else begin
        x_r[0] <= -i_y;
        y_r[0] <= i_x;
        z_r[0] <= -QUARTER;
      end
    end else begin
      if (i_z > QUARTER) begin
        x_r[0] <= -i_y;
        y_r[0] <= i_x;
        z_r[0] <= i_z - QUARTER;
      end else if (i_z < -QUARTER) begin
        x_r[0] <= i_y;
        y_r[0] <= -i_x;
        z_r[0] <= i_z + QUARTER;
      end else begin
        x_r[0] <= i_x;
        y_r[0] <= i_y;
        z_r[0] <= i_z;
      end
    end
  end

  // Add in two halves, the upper one for either carry, to halve the carry chain
  function automatic logic [CORDIC_W-1:0] split_add(
      input logic [CORDIC_W-1:0] a, input logic [CORDIC_W-1:0] b, input logic carry);
    logic [LOW_W:0] low;
    logic [CORDIC_W-LOW_W-1:0] high;
    logic [CORDIC_W-LOW_W-1:0] high_carry;
    low = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]} + (LOW_W + 1)'(carry);
    high = a[CORDIC_W-1:LOW_W] + b[CORDIC_W-1:LOW_W];
    high_carry = a[CORDIC_W-1:LOW_W] + b[CORDIC_W-1:LOW_W] + 1'b1;
    return {low[LOW_W] ? high_carry : high, low[LOW_W-1:0]};
  endfunction

  // Rotate by plus or minus atan(2^-i) in each stage
  for (genvar stage = 0; stage < CORDIC_STAGES; stage++) begin : g_stage
    logic clockwise;
    logic [CORDIC_W-1:0] x_shifted;
    logic [CORDIC_W-1:0] y_shifted;

    assign clockwise = mode_r[stage] ? (y_r[stage] >= 0) : (z_r[stage] < 0);
    assign x_shifted = x_r[stage] >>> stage;
    assign y_shifted = y_r[stage] >>> stage;

    // Subtract as an add of the inverse with a carry in
    always_ff @(posedge i_clk) begin
      mode_r[stage+1] <= mode_r[stage];
      x_r[stage+1] <= split_add(x_r[stage], clockwise ? y_shifted : ~y_shifted, !clockwise);
      y_r[stage+1] <= split_add(y_r[stage], clockwise ? ~x_shifted : x_shifted, clockwise);
      if (clockwise) begin
        z_r[stage+1] <= z_r[stage] + ANGLE_W'(ATAN[stage]);
      end else begin
        z_r[stage+1] <= z_r[stage] - ANGLE_W'(ATAN[stage]);
      end
    end
  end

  assign o_valid = valid_r[CORDIC_STAGES];
  assign o_x = x_r[CORDIC_STAGES];
  assign o_y = y_r[CORDIC_STAGES];
  assign o_z = z_r[CORDIC_STAGES];

endmodule
