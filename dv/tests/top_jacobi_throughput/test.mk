# Jacobi throughput at 64x16 for K = 1 to 4 and latency from the last estimate
# beat to the first LLR beat

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_jacobi_throughput,+test=jacobi_throughput +seed=24 +verilator+seed+24 +groups=24))
