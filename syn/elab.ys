# Elaboration checks
# Run after read_slang. Fails on an inferred latch, a combinational loop, or a
# net that is undriven or driven more than once.

hierarchy -check
proc
flatten
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_*
stat
