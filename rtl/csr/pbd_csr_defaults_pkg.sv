// Register reset tables, written by scripts/csr_defaults.py

package pbd_csr_defaults_pkg;

  import pbd_pkg::*;

  // Root-raised cosine, roll-off 0.25, 2 samples per symbol, unit energy, Q1.15, tap 0 at the centre
  localparam logic [MF_UNIQUE_TAPS-1:0][MF_TAP_W-1:0] MF_TAPS_RESET = {
    16'h01EC, 16'hFE58, 16'hFC9B, 16'h05E9, 16'h04CD, 16'hF095, 16'hFA2F, 16'h384A, 16'h60B5
  };

  // Ring ratio 2.85 in Q4.12 and a quadrant-Gray label for every rate index
  localparam logic [15:0] APSK_RATIO_RESET = 16'h2D9A;
  localparam logic [63:0] APSK_LABELS_RESET = 64'h2310AF94CD76BE85;

endpackage
