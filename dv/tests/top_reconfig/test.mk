# Idle cycles of the apply array at job boundaries that change the mask,
# layers, modulation, output select or direction, each against the limit

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_reconfig,+test=reconfig +seed=91 +verilator+seed+91))
