# Sustained 64x16 downlink with the TX port ready 95% of cycles, latency and
# job-boundary gaps

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_dl_throughput,+test=dl_throughput +seed=81 +verilator+seed+81 +groups=48))
