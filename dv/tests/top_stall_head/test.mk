# Long TREADY-low stretches on the LLR and TX ports while beats of K-best,
# downlink and uplink jobs wait at the heads of the output stores, every
# output beat against the model

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_stall_head,+test=stall_head +seed=131 +verilator+seed+131))
