TESTS += model_selftest
model_selftest_TOP  := amp_model_selftest
model_selftest_F    := dv/model/model.f
model_selftest_ARGS := +seed=1
