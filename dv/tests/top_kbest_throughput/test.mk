# K-best throughput and latency at 64, 32, 16 and 8 antennas with the LLR
# port ready 95%

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_kbest_throughput,+test=kbest_throughput +seed=106 +verilator+seed+106 +groups=24))
$(eval $(call hmd_top_run,test-top_kbest_throughput_reduced,top_kbest_throughput_reduced,+test=kbest_throughput +seed=106 +verilator+seed+106 +groups=24,,reduced))
