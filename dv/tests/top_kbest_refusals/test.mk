# Refused K-best pushes, with the reasons that CONFIG[27] of the build calls for

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_kbest_refusals,+test=kbest_refusals +seed=103 +verilator+seed+103))
$(eval $(call hmd_top_run,test-top_kbest_refusals_reduced,top_kbest_refusals_reduced,+test=kbest_refusals +seed=103 +verilator+seed+103,,reduced))
