# Latency from a group's last estimate beat to its first LLR beat

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_latency,+test=latency +seed=23 +verilator+seed+23 +groups=8))
