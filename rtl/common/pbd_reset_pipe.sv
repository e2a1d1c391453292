// Unit reset register

module pbd_reset_pipe (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  logic rst_n_r;

  // Keep every copy. Without the attribute synthesis merges the copies into one register,
  // and every unit's reset tree would start at the same flop again.
  (* keep *)
  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
  end

`ifdef SYNTHESIS
  assign o_rst_n = rst_n_r;
`else
  // Show the copy as in reset until the first clock edge. Its power-up value is random in
  // simulation, and the assertions behind it would otherwise check random state at that edge.
  // The start value exists only in simulation, so its lint warning is waived here.
  /* verilator lint_off PROCASSINIT */
  logic clocked = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge i_clk) clocked <= 1'b1;

  assign o_rst_n = rst_n_r && clocked;
`endif

endmodule
