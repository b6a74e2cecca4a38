# K-best jobs of every layer count, modulation, antenna count and group size,
# clamped pivots and saturating LLRs, every output beat against the model

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_kbest,+test=kbest +seed=101 +verilator+seed+101 +groups=72))
$(eval $(call hmd_top_run,top-kbest-bitexact-500,top_kbest_bitexact_500,+test=kbest +seed=102 +verilator+seed+102 +groups=500))
