// LDPC engine testbench with two state slots

module pbd_ldpc_slots_tb;

  // Two slots make the slot throttle stall the issue, which four slots never do with the
  // shipped schedule
  pbd_ldpc_tb #(.SLOTS(2)) u_testbench ();

endmodule
