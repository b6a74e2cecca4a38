# Transaction model self-test

include dv/model/model.mk

# Seeds of the random mix of both directions
model_txn_seeds := $(shell seq 1 20)

$(eval $(call hmd_model_test,model_txn,dv/tests/model_txn/test_txn.cpp dv/tests/model_txn/txn_bench.cpp,$(model_txn_seeds)))
