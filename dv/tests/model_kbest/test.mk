# K-best model self-test

include dv/model/model.mk

$(eval $(call hmd_model_test,model_kbest,dv/tests/model_kbest/test_kbest.cpp,))

# K-best jobs in the transaction model
$(eval $(call hmd_model_test,model_kbest_txn,dv/tests/model_kbest/test_kbest_txn.cpp,))
