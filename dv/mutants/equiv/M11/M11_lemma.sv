// Bank load loop, original and mutant M11 statement

module M11_lemma
  import pbd_detect_pkg::*;
(
    input logic signed [NUM_LAGS-1:0][SEGMENT_SUM_W-1:0] i_acc,
    input logic signed [SEGMENT_SYMBOLS-1:0][GROUP_LAGS-1:0][PRODUCT_IN_W-1:0] i_bank
);

  // Full-size instance of the correlator
  localparam int LAGS = NUM_LAGS;
  localparam int GROUP_LANES = GROUP_LAGS;

  typedef logic signed [PRODUCT_IN_W-1:0] seg_t;
  typedef logic signed [SEGMENT_SUM_W-1:0] acc_t;

  seg_t [SEGMENT_SYMBOLS-1:0][GROUP_LANES-1:0] gold_bank;
  seg_t [SEGMENT_SYMBOLS-1:0][GROUP_LANES-1:0] gate_bank;

  // Load the bank as pbd_detect_correlator does, with the original and the mutated lane bound
  always_comb begin
    gold_bank = i_bank;
    for (int group = 0; group < SEGMENT_SYMBOLS; group++) begin
      for (int lane = 0; lane < GROUP_LANES; lane++) begin
        if (group * GROUP_LANES + lane < LAGS) begin
          gold_bank[group][lane] = seg_t'(acc_t'(i_acc[group*GROUP_LANES+lane]) >>> SEGMENT_DROP);
        end else begin
          gold_bank[group][lane] = '0;
        end
      end
    end
  end

  always_comb begin
    gate_bank = i_bank;
    for (int group = 0; group < SEGMENT_SYMBOLS; group++) begin
      for (int lane = 0; lane <= GROUP_LANES; lane++) begin
        if (group * GROUP_LANES + lane < LAGS) begin
          gate_bank[group][lane] = seg_t'(acc_t'(i_acc[group*GROUP_LANES+lane]) >>> SEGMENT_DROP);
        end else begin
          gate_bank[group][lane] = '0;
        end
      end
    end
  end

  always_comb assert (gold_bank == gate_bank);

endmodule
