// Registered stream output stage

module pbd_symdp_outreg #(
    parameter int WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic valid_r;
  logic [WIDTH-1:0] data_r;

  assign o_ready = !valid_r || i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (o_ready) begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && o_ready) begin
      data_r <= i_data;
    end
  end

  assign o_valid = valid_r;
  assign o_data  = data_r;

`ifndef SYNTHESIS
  a_hold_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
