# Apply idle after one 12-subcarrier group at 8 antennas, then a 64x16 job,
# from an idle block

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_reconfig_r12,+test=reconfig_r12 +seed=92 +verilator+seed+92))
