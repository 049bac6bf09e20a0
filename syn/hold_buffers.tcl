# Raise the buffer limit of timing repair for units whose register files need long hold delays
rename repair_timing_helper kd_repair_timing_helper
proc repair_timing_helper { args } {
  kd_repair_timing_helper {*}$args -max_buffer_percent $::env(KD_MAX_BUFFER_PERCENT)
}
