# Apply idle at every boundary into and out of a K-best job

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_reconfig_kbest,+test=reconfig_kbest +seed=107 +verilator+seed+107))
