# Input buffer review cases on every input port, and one-cycle resets in
# traffic as a test of their own

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_inbuf,+test=inbuf +seed=96 +verilator+seed+96))
$(eval $(call hmd_top_test,top_inbuf_short_reset,+test=inbuf +sequence=traffic1 +seed=96 +verilator+seed+96))

# Run the resets in traffic at the reduced size, outside the suite, for the
# mutants (make test-top_inbuf_traffic)
$(eval $(call hmd_top_run,test-top_inbuf_traffic,top_inbuf_traffic,+test=inbuf +sequence=traffic +seed=98 +verilator+seed+98,,reduced))
