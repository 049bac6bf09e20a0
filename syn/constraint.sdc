# 480 MHz on the single clock
set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports i_clk]
# Jitter and margin on setup; a hold check compares one edge, so it keeps only a skew margin
set_clock_uncertainty -setup 50 [get_clocks core_clock]
set_clock_uncertainty -hold 20 [get_clocks core_clock]

# PORTS
# The neighbour of every port is a register on the same clock tree. Its logic takes up to 30% of
# the period. Delays are taken from the clock pin of one of our own registers, so that after clock
# tree synthesis the neighbour is clocked with our insertion delay rather than at the clock port.
# The minimum delays are a register's clock-to-output time (input) and its hold time (output).
set io_max [expr {$clk_period * 0.30}]
set io_min_in 20
set io_min_out -20
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]

set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max $io_max -clock core_clock -reference_pin $reference $inputs
set_input_delay -min $io_min_in -clock core_clock -reference_pin $reference $inputs
set_output_delay -max $io_max -clock core_clock -reference_pin $reference [all_outputs]
set_output_delay -min $io_min_out -clock core_clock -reference_pin $reference [all_outputs]

# UNIT BUDGETS
# A sub-module laid out alone whose port faces logic of its parent, not a register, takes the delay that the
# synthesis of the parent gives that port (make budget), rounded up to 5 ps, in place of 30% of the period.
set unit ""
foreach name {DESIGN_NAME KD_TOP} {
  if {$unit eq "" && [info exists ::env($name)]} { set unit $::env($name) }
}
switch -- $unit {
  kd_rs_enc {
    # The CRC symbols come through the CRC logic of kd_tx_fec (1,287.1 ps), and the parity passes only the
    # insertion select before the output register of kd_tx_fec (112.4 ps)
    set_input_delay -max 1290 -clock core_clock -reference_pin $reference [get_ports {i_crc_symbols*}]
    set_output_delay -max 115 -clock core_clock -reference_pin $reference [get_ports {o_parity*}]
  }
}
