# Latency of mixed exact, Jacobi and K-best uplink streams at 64x16, from the
# handshake of a group's last estimate beat, LLR port ready 95%

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_latency_gate_mix_full,+test=latency_gate_mix +seed=137 +verilator+seed+137 +sequences=6 +groups=10))
