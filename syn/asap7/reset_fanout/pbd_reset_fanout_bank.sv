// Reset fan-out check, one bank of loads

module pbd_reset_fanout_bank #(
    parameter int WORDS  = 250,
    parameter int WORD_W = 16
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [WORD_W-1:0] i_data,
    output logic [WORD_W-1:0] o_data
);

  localparam int CHAIN_W = WORDS * WORD_W;

  logic [CHAIN_W-1:0] chain_r;

  // Shift the words, every flop reset from the port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_r <= '0;
    end else begin
      chain_r <= {chain_r[CHAIN_W-WORD_W-1:0], i_data} ^ {WORDS{i_data}};
    end
  end

  assign o_data = chain_r[CHAIN_W-1-:WORD_W];

endmodule
