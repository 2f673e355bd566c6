# Merge identical per-instance modules before synthesis

set merge_dir [file dirname [info script]]
set merge_in $::env(RESULTS_DIR)/1_0_per_instance.rtlil
set merge_out $::env(RESULTS_DIR)/1_0_merged.rtlil

# Write the design, merge it outside Yosys and read it back
write_rtlil $merge_in
puts [exec python3 $merge_dir/merge_modules.py $merge_in $merge_out]
design -reset
read_rtlil $merge_out
hierarchy -check -top $::env(DESIGN_NAME)
