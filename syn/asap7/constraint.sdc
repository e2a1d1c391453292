# Timing constraints for Petropolis-BDM, ASAP7 units (ps)

# Set 600 MHz, rounded down so that the check is never looser than the specified clock. The
# flow reads clk_period by name as the mapping target.
set clk_period 1666

create_clock -name core_clock -period $clk_period [get_ports i_clk]

# Margin for clock tree skew and jitter that an ideal clock before placement does not show
set_clock_uncertainty 30 [get_clocks core_clock]

# Time the ports from the clock pin of one of the design's own flops. Every port of a unit, and
# of the whole instance in the payload chip, meets a register on the same clock tree, which sees
# about the insertion delay that the flops inside see. After clock tree synthesis this moves
# input launch and output capture later by that delay, so input setup and output hold get
# tighter, output setup gets looser, and the inputs no longer need hold buffers worth the whole
# insertion delay. Nothing changes while the clock is ideal. The first flop by name is taken, so
# no unit needs a number of its own, and its skew to the other flops stands for the skew to the
# register outside.
set flop_clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    lappend flop_clock_pins [get_full_name $pin]
  }
}
if {![llength $flop_clock_pins]} {
  error "constraint.sdc: no flop to time the ports from"
}
set reference [get_pins [lindex [lsort -dictionary $flop_clock_pins] 0]]

# Port groups
set sample_inputs [get_ports {s_axis_sample_tvalid s_axis_sample_tdata* s_axis_sample_tid* \
  s_axis_sample_tuser*}]
set time_inputs [get_ports {i_sample_count* i_frame_pulse}]
set axi_inputs [get_ports {m_axi_awready m_axi_wready m_axi_bvalid m_axi_bid* m_axi_bresp* \
  m_axi_arready m_axi_rvalid m_axi_rid* m_axi_rdata* m_axi_rresp* m_axi_rlast \
  m_axis_payload_tready}]
set apb_inputs [get_ports {s_apb_*}]
set apb_inputs [delete_from_list $apb_inputs [get_ports {s_apb_pready s_apb_prdata* \
  s_apb_pslverr}]]
set event_inputs [get_ports i_debug_event]
set reset_inputs [get_ports i_rst_n]

set data_outputs [get_ports {s_axis_sample_tready m_axi_aw* m_axi_w* m_axi_bready m_axi_ar* \
  m_axi_rready m_axis_payload_tvalid m_axis_payload_tdata* m_axis_payload_tkeep* \
  m_axis_payload_tlast m_axis_payload_tid* m_axis_payload_tuser*}]
set data_outputs [delete_from_list $data_outputs [get_ports {m_axi_awready m_axi_wready \
  m_axi_arready}]]
set apb_outputs [get_ports {s_apb_pready s_apb_prdata* s_apb_pslverr o_irq}]
set event_outputs [get_ports o_debug_event]

# Ports of a unit synthesized alone, outside the groups above, take the sample path's values
set unit_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set unit_outputs [all_outputs]
foreach group [list $sample_inputs $time_inputs $axi_inputs $apb_inputs $event_inputs \
  $reset_inputs] {
  set unit_inputs [delete_from_list $unit_inputs $group]
}
foreach group [list $data_outputs $apb_outputs $event_outputs] {
  set unit_outputs [delete_from_list $unit_outputs $group]
}

# The channelizer and the system timer drive from a register next to the instance. The 40%
# maximum leaves 60% of the cycle to the input logic. The minimum is the fastest clock-to-output
# of an ASAP7 flop with no wire, which keeps the hold check honest at the fast corner.
set_input_delay -clock core_clock -reference_pin $reference -max [expr {0.40 * $clk_period}] \
  $sample_inputs
set_input_delay -clock core_clock -reference_pin $reference -min 20 $sample_inputs
set_input_delay -clock core_clock -reference_pin $reference -max [expr {0.40 * $clk_period}] \
  $time_inputs
set_input_delay -clock core_clock -reference_pin $reference -min 20 $time_inputs

# Unit inputs, as the sample path
set_input_delay -clock core_clock -reference_pin $reference -max [expr {0.40 * $clk_period}] \
  $unit_inputs
set_input_delay -clock core_clock -reference_pin $reference -min 20 $unit_inputs

# AXI ready and response signals come through the chip interconnect, which may decode them
# combinationally from its own registers, so half the cycle is given to the outside. The minimum
# is one flop's clock-to-output, as for every input.
set_input_delay -clock core_clock -reference_pin $reference -max [expr {0.50 * $clk_period}] \
  $axi_inputs
set_input_delay -clock core_clock -reference_pin $reference -min 20 $axi_inputs

# The APB bridge and the debug event network of the payload chip register their outputs, but
# cross more of the die than the sample path, so they get the same 50% as the interconnect.
set_input_delay -clock core_clock -reference_pin $reference -max [expr {0.50 * $clk_period}] \
  $apb_inputs
set_input_delay -clock core_clock -reference_pin $reference -min 20 $apb_inputs
set_input_delay -clock core_clock -reference_pin $reference -max [expr {0.50 * $clk_period}] \
  $event_inputs
set_input_delay -clock core_clock -reference_pin $reference -min 20 $event_inputs

# The reset comes from a register of the chip-level reset synchronizer next to the instance, so
# it takes the sample path's values. Inside, i_rst_n reaches only the port registers and one
# reset pipeline register per unit, and each unit's own reset tree starts at its pipeline
# register with a whole cycle. No valid, ready or enable is gated with the reset.
set_input_delay -clock core_clock -reference_pin $reference -max [expr {0.40 * $clk_period}] \
  $reset_inputs
set_input_delay -clock core_clock -reference_pin $reference -min 20 $reset_inputs

# Every output of the instance leaves a register, s_axis_sample_tready and
# m_axis_payload_tvalid through the AND of their stop gate. The exception is s_apb_prdata,
# which ORs the debug window's read register with a read multiplexer selected by the
# registered address. The multiplexer picks either the setup-phase sample of a live word or a
# word that only APB writes change. It would otherwise sit behind s_apb_paddr, which leaves it
# only half the cycle. The receiver needs 40% of the cycle for its own routing
# and setup. The minimum output delay of 0 requires only that the receiving flop's hold is met
# with no added wire, the usual case for abutted blocks.
set_output_delay -clock core_clock -reference_pin $reference -max [expr {0.40 * $clk_period}] \
  $data_outputs
set_output_delay -clock core_clock -reference_pin $reference -min 0 $data_outputs
set_output_delay -clock core_clock -reference_pin $reference -max [expr {0.40 * $clk_period}] \
  $apb_outputs
set_output_delay -clock core_clock -reference_pin $reference -min 0 $apb_outputs
set_output_delay -clock core_clock -reference_pin $reference -max [expr {0.40 * $clk_period}] \
  $event_outputs
set_output_delay -clock core_clock -reference_pin $reference -min 0 $event_outputs

# Unit outputs, as every other output
set_output_delay -clock core_clock -reference_pin $reference -max [expr {0.40 * $clk_period}] \
  $unit_outputs
set_output_delay -clock core_clock -reference_pin $reference -min 0 $unit_outputs
