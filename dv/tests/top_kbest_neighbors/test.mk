# K-best jobs next to exact, Jacobi and downlink jobs in both orders, and
# consecutive K-best jobs 6 dB apart with another noise variance (KB4)

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_kbest_neighbors,+test=kbest_neighbors +seed=105 +verilator+seed+105))
