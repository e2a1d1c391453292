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

  assign o_rst_n = rst_n_r;

endmodule
