# Arithmetic model self-test

include dv/model/model.mk

$(eval $(call hmd_model_test,model_arith,dv/tests/model_arith/test_arith.cpp,))
