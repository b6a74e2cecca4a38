# Design-review cases on the uplink exact path

include dv/harness/harness.mk

top_review_dir := $(BUILD_DIR)/top_review

$(top_review_dir)/review.groups: dv/scripts/gen_groups.py
	@mkdir -p $(@D)
	@$(PYTHON) dv/scripts/gen_groups.py --preset review --count 12 --seed 41 --out $@.part && mv $@.part $@

$(top_review_dir)/review.ref: $(top_review_dir)/review.groups dv/scripts/mmse_ref.py
	@$(PYTHON) dv/scripts/mmse_ref.py $< --out $@.part && mv $@.part $@

$(eval $(call hmd_top_test,top_review,+test=review +seed=41 +verilator+seed+41 +cases=review.groups +ref=review.ref,\
    $(top_review_dir)/review.groups $(top_review_dir)/review.ref))
