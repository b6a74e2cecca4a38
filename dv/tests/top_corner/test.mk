# Corner cases: a single layer, rank-deficient channels with zero
# regularization on the uplink and the downlink, saturating LLRs

include dv/harness/harness.mk

top_corner_dir := $(BUILD_DIR)/top_corner

$(top_corner_dir)/rank.groups: dv/scripts/gen_groups.py
	@mkdir -p $(@D)
	@$(PYTHON) dv/scripts/gen_groups.py --preset rank --count 21 --seed 31 --out $@.part && mv $@.part $@

$(top_corner_dir)/rank_downlink.groups: dv/scripts/gen_groups.py
	@mkdir -p $(@D)
	@$(PYTHON) dv/scripts/gen_groups.py --preset rank_downlink --count 21 --seed 31 --out $@.part && mv $@.part $@

$(top_corner_dir)/rank.ref: $(top_corner_dir)/rank.groups dv/scripts/mmse_ref.py
	@$(PYTHON) dv/scripts/mmse_ref.py $< --out $@.part && mv $@.part $@

# The test reads rank_downlink.groups from the folder of its +cases file
$(eval $(call hmd_top_test,top_corner,+test=corner +seed=31 +verilator+seed+31 +cases=rank.groups +ref=rank.ref,\
    $(top_corner_dir)/rank.groups $(top_corner_dir)/rank_downlink.groups $(top_corner_dir)/rank.ref))
