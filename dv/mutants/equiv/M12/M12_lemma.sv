// Larger of two magnitudes, original and mutant M12 statement

module M12_lemma
  import pbd_detect_pkg::*;
(
    input logic [ZSEG_W:0] i_abs_i,
    input logic [ZSEG_W:0] i_abs_q
);

  logic [ZSEG_W:0] gold_big;
  logic [ZSEG_W:0] gate_big;

  assign gold_big = (i_abs_i > i_abs_q) ? i_abs_i : i_abs_q;
  assign gate_big = (i_abs_i >= i_abs_q) ? i_abs_i : i_abs_q;

  always_comb assert (gold_big == gate_big);

endmodule
