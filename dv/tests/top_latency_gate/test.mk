# Latency of the estimate gate's cases at 64x16, from the handshake of a
# group's last estimate beat to the first cycle its first LLR beat is valid

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_latency_gate,+test=latency_gate +seed=131 +verilator+seed+131))
