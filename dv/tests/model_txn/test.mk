# Transaction model self-test

include dv/model/model.mk

$(eval $(call hmd_model_test,model_txn,dv/tests/model_txn/test_txn.cpp,))
