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
set budget_in {}
set budget_out {}
switch -- $unit {
  kd_ll_join {
    # The joiner takes its inputs from registers of the CRC units, the decoder and the raw path, and its
    # verdicts pass the verdict select of kd_ll_port. Delays from make budget FROM=kd_adapter
    # INST=u_link_rx.u_join on commit 5267e2e, for every port bus but the reset.
    set budget_in {
      i_link_down 270 i_abort 120 i_raw_valid 130 i_raw_idx 125 i_raw_width 110 i_init 125 i_beat_valid 105
      i_beat 110 i_beat_idx 105 i_ll_meta2 110 i_fc_ready 970 i_status 110 i_raw_hdr 135 i_raw_desc 130
      i_raw_low 135 i_crc_valid 100 i_crc_calc 110 i_crc_rcvd 110 i_status_valid 120 i_fix_valid 95
      i_fix_delta 100 i_fix_slot 115 i_next_valid 275 i_next_slot 105 i_beat_slot 120
    }
    set budget_out {
      o_idle 945 o_vd_valid 910 o_vd_index 730 o_vd_tag 700 o_vd_reason 670 o_vd2_valid 865 o_vd2_index 660
      o_vd2_tag 650 o_vd2_reason 650 o_fc_valid 895 o_fc_hidden 895 o_fc_index 180 o_fc_tag 175 o_fc_len 125
      o_fc_data 215 o_evt_crc_fail 515 o_evt_uncorr 530 o_evt_corr_symbols 415 o_drained 905 o_slot_fec 1055
      o_slot_flit_num 560
    }
  }
  kd_rs_enc {
    # The CRC symbols come through the CRC logic of kd_tx_fec (1,287.1 ps), and the parity passes only the
    # insertion select before the output register of kd_tx_fec (112.4 ps)
    set budget_in {i_crc_symbols 1290}
    set budget_out {o_parity 115}
  }
}
foreach {bus delay} $budget_in {
  set_input_delay -max $delay -clock core_clock -reference_pin $reference [get_ports -regexp "${bus}(\\\[\[0-9\]+\\\])?"]
}
foreach {bus delay} $budget_out {
  set_output_delay -max $delay -clock core_clock -reference_pin $reference [get_ports -regexp "${bus}(\\\[\[0-9\]+\\\])?"]
}
