# Structural checks of one build

set build [lindex $argv 0]

# Read the build as the synthesis flow does, with the hierarchy kept
yosys read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
    -f rtl/pfh_${build}.f --top pfh_top
yosys hierarchy -check -top pfh_top
yosys proc

# Check each module before flattening, where a net driven by two instances shows as a conflict
yosys check -assert

# Check the flattened design for loops and latches across module boundaries
yosys flatten
yosys opt_clean
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
puts "elab $build: no latch, loop, undriven or multiply driven net"
