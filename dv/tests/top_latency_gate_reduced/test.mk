# Latency of the 256-QAM throughput streams at 16x4 in every uplink mode with
# one to four estimate beats a group, from the handshake of a group's last
# estimate beat, LLR port ready 95%

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_latency_gate_reduced,+test=latency_gate_reduced +seed=135 +verilator+seed+135 +groups=12,,reduced))
