# Completion records of jobs that wait, die in the queue or end on a port
# error, with stray counts checked exactly and at saturation

include dv/harness/harness.mk

# The job waiting behind 70,000 leftover samples outputs nothing for longer
# than the default watchdog
$(eval $(call hmd_top_test,top_stats,+test=stats +seed=101 +verilator+seed+101 +watchdog=200000))
