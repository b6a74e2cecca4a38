# Random uplink Jacobi jobs held bit-exact to the model, four-iteration
# streams, Jacobi jobs back to back with other modes and iteration counts, and
# aborts in the iteration loop and in the next group's weight build

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_jacobi,+test=jacobi +seed=101 +verilator+seed+101 +groups=120))
$(eval $(call hmd_top_test,top_jacobi_b2b,+test=jacobi_b2b +seed=103 +verilator+seed+103))
$(eval $(call hmd_top_run,top-jacobi-500,top_jacobi_500,+test=jacobi +seed=102 +verilator+seed+102 +groups=500))
