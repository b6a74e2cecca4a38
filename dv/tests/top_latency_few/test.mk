# Latency from a group's last estimate beat to its first LLR or TX beat at 8
# and 16 antennas, in every direction and mode, on an idle block and under load

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_latency_few,+test=latency_few +seed=95 +verilator+seed+95 +groups=4))
