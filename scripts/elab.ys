# Elaborate the whole block and fail on latches, loops, undriven or multiply driven nets
read_slang -F rtl/pls.f --top pls_top
hierarchy -check -top pls_top
proc
flatten
opt_clean
check -assert -noinit -nolatches
stat
write_rtlil OUT.il
