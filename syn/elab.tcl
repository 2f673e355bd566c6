# Structural checks of one build

set build [lindex $argv 0]
yosys read_slang -f rtl/pfh_${build}.f --top pfh_top
yosys hierarchy -check -top pfh_top
yosys proc
yosys opt_clean
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
puts "elab $build: no latch, loop, undriven or multiply driven net"
