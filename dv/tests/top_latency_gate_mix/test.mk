# Latency of mixed exact, Jacobi and K-best uplink streams at 16x2, from the
# handshake of a group's last estimate beat, LLR port ready 95%

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_latency_gate_mix,+test=latency_gate_mix +seed=134 +verilator+seed+134 +sequences=8 +groups=10,,smallest))
