# Latency of one-block 256-QAM streams at 64x16 in every uplink mode, from the
# handshake of a group's last estimate beat, LLR port ready 95%

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_latency_gate_streams,+test=latency_gate_streams +seed=132 +verilator+seed+132))
