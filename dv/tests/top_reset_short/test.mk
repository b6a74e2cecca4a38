# Resets of one and two rising edges with the bound checkers on from the
# first cycle after each. Verilator draws the random state only at time zero,
# so each start state is a run of its own.

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_reset_short_121,+test=reset_short +first_reset=1 +seed=121 +verilator+seed+121))
$(eval $(call hmd_top_test,top_reset_short_122,+test=reset_short +first_reset=2 +seed=122 +verilator+seed+122))
$(eval $(call hmd_top_test,top_reset_short_123,+test=reset_short +first_reset=1 +seed=123 +verilator+seed+123))
$(eval $(call hmd_top_test,top_reset_short_reduced_124,+test=reset_short +first_reset=1 +seed=124 +verilator+seed+124,,reduced))
$(eval $(call hmd_top_test,top_reset_short_reduced_125,+test=reset_short +first_reset=2 +seed=125 +verilator+seed+125,,reduced))
$(eval $(call hmd_top_test,top_reset_short_smallest_126,+test=reset_short +first_reset=1 +seed=126 +verilator+seed+126,,smallest))
