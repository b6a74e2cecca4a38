# Latency of mixed K-best and exact streams with the LLR port ready 95%,
# behind the K-best streams of top_kbest_throughput on the same seed

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_kbest_mixed,+test=kbest_mixed +seed=106 +verilator+seed+106 +groups=24))
$(eval $(call hmd_top_run,test-top_kbest_mixed_reduced,top_kbest_mixed_reduced,+test=kbest_mixed +seed=106 +verilator+seed+106 +groups=24,,reduced))
