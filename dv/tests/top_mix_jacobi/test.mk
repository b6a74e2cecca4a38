# Random job sequences with errors, most of their uplink jobs in Jacobi mode,
# every output beat and completion record against the model

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_mix_jacobi,+test=mix_jacobi +seed=83 +verilator+seed+83 +sequences=24))
