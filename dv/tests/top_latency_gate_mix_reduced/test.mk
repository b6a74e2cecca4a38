# Latency of mixed exact, Jacobi and K-best uplink streams at 16x4, from the
# handshake of a group's last estimate beat, LLR port ready 95%

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_latency_gate_mix_reduced,+test=latency_gate_mix +seed=136 +verilator+seed+136 +sequences=8 +groups=10,,reduced))
