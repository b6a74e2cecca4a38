# Back-to-back K-best jobs whose antenna count drops, and kills with the next
# K-best job ready, at the search input's interval (design review KS1)

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_kbest_spacing,+test=kbest_spacing +seed=111 +verilator+seed+111))
