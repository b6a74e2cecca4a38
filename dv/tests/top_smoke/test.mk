# Top-level smoke test: one 64x4 QPSK group

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_smoke,+test=smoke +seed=1 +verilator+seed+1))
