# The head handover of every input port: a head that finishes, one that ends
# by a port error and a job aborted in line, each with the next job's beats
# right behind

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_handover,+test=handover +seed=97 +verilator+seed+97))
