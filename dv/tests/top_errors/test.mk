# Aborts, port errors, discard windows, refusals and a lost completion record

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_errors,+test=errors +seed=51 +verilator+seed+51))
