# Apply idle from one 12-subcarrier group at 8 antennas and 1 to 8 layers
# into a 64x16 job, in each direction and mode, from an idle block

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_reconfig_short_jobs,+test=reconfig_short_jobs +seed=96 +verilator+seed+96))
