# Apply idle from every antenna count and group size into a 64x16 job and
# back, in each direction and mode, for the pairs whose outgoing group applies
# for at least the 64x16 weight build

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_reconfig_sweep,+test=reconfig_sweep +seed=93 +verilator+seed+93))
