# A WIN_CLOSE written while the window drops a burst of beats on each input
# port, at every offset of the close from the last dropped beat

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_winclose,+test=winclose +seed=99 +verilator+seed+99))
