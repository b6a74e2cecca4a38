# Input buffer review cases on every input port, and one-cycle resets in
# traffic as a test of their own

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_inbuf,+test=inbuf +seed=96 +verilator+seed+96))
$(eval $(call hmd_top_test,top_inbuf_short_reset,+test=inbuf +sequence=traffic1 +seed=97 +verilator+seed+97))
