// Reset fan-out check

module pbd_reset_fanout #(
    parameter int BANKS  = 4,
    parameter int WORDS  = 250,
    parameter int WORD_W = 16
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [WORD_W-1:0] i_data,
    output logic [WORD_W-1:0] o_data
);

  logic rst_n;
  logic [WORD_W-1:0] bank_data[BANKS+1];

  pbd_reset_pipe u_reset (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  assign bank_data[0] = i_data;

  // Chain the banks, each reset from the one copy
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    pbd_reset_fanout_bank #(
        .WORDS (WORDS),
        .WORD_W(WORD_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_rst_n(rst_n),
        .i_data (bank_data[bank]),
        .o_data (bank_data[bank+1])
    );
  end

  assign o_data = bank_data[BANKS];

endmodule
