# Event order without the window_near clears

set work $::env(NEAR_WORK)
set include $::env(NEAR_INCLUDE)

# Read both versions under their own names
yosys read_verilog -I$include $work/gold.v
yosys prep -top hl_msr_order
yosys rename hl_msr_order gold
yosys design -stash gold
yosys read_verilog -I$include $::env(NEAR_GATE)
yosys prep -top hl_msr_order
yosys rename hl_msr_order gate
yosys design -stash gate
yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate

# Leave window_near unmatched, because the two versions hold different values in it
# while the window is closed. The induction then rests on the matched source_valid,
# which carries window_near whenever the window is open.
set blacklist [open $work/unmatched.txt w]
puts $blacklist "window_near_reg\nwindow_near_next"
close $blacklist
yosys equiv_make -blacklist $work/unmatched.txt gold gate equiv
yosys hierarchy -top equiv
yosys equiv_simple -seq 2
yosys equiv_induct -seq 2
yosys equiv_status -assert
