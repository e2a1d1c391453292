// Property macros shared by the proofs and the simulations

`ifndef PBD_FORMAL_DEFS_SVH
`define PBD_FORMAL_DEFS_SVH

// Write a property once: an immediate assertion at the clock edge for SymbiYosys, whose
// front end takes no implication or delay, and a concurrent assertion for Verilator
`ifdef FORMAL
`define PBD_ASSERT(label, expr) \
  always_ff @(posedge i_clk) if (i_rst_n && checking) label: assert (expr);
`define PBD_ASSUME(label, expr) \
  always_comb if (i_rst_n && checking) label: assume (expr);
`else
`define PBD_ASSERT(label, expr) \
  label: assert property (@(posedge i_clk) disable iff (!i_rst_n) (expr));
// The neighbours' contract is checked in simulation rather than assumed
`define PBD_ASSUME(label, expr) \
  label: assert property (@(posedge i_clk) disable iff (!i_rst_n) (expr));
`endif

`endif
