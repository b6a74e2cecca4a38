# K-best model self-test

include dv/model/model.mk

$(eval $(call hmd_model_test,model_kbest,dv/tests/model_kbest/test_kbest.cpp,))
