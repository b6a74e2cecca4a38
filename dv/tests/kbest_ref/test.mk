# Double-precision K-best reference against exhaustive max-log ML

TESTS += kbest_ref

.PHONY: test-kbest_ref
test-kbest_ref:
	@echo "[kbest_ref] running"
	@cd dv/scripts && $(PYTHON) kbest_ref.py --self-test --seed 5 && echo "PASS kbest_ref" \
	    || { echo "FAIL kbest_ref"; exit 1; }
