# Sustained throughput at 64x16 256-QAM with the LLR port ready 95% of cycles

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_throughput,+test=throughput +seed=21 +verilator+seed+21 +groups=48))
$(eval $(call hmd_top_run,top-throughput-200,top_throughput_200,+test=throughput +seed=22 +verilator+seed+22 +groups=200))
