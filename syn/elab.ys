# Whole-design elaboration check: latches, loops, undriven and multiply driven nets
read_slang -f rtl/lth_ifu.f --top lth_ifu -D SYNTHESIS
hierarchy -check -top lth_ifu
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
stat -top lth_ifu
