# Latency of the 256-QAM throughput streams at 16x2 in every uplink mode, from
# the handshake of a group's last estimate beat, LLR port ready 95%

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_latency_gate_smallest,+test=latency_gate_smallest +seed=133 +verilator+seed+133 +groups=24,,smallest))
