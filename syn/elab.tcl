# Elaboration checks
set top $::env(TOP)

# Read the whole design of one top
yosys read_slang -Irtl/include -f rtl/$top.f --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# Reject latches, loops, undriven and multiply driven nets
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys check -assert
puts "elab: $top has no latch, loop, undriven or multiply driven net"
