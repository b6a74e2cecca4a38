# Random uplink jobs held bit-exact to the model

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_bitexact,+test=bitexact +seed=11 +verilator+seed+11 +groups=150))
$(eval $(call hmd_top_run,top-bitexact-500,top_bitexact_500,+test=bitexact +seed=12 +verilator+seed+12 +groups=500))
