UNIT_TESTS += model

MODEL_BUILD := $(BUILD)/model
MODEL_LIB_SRC := dv/model/gb_arith.cpp dv/model/gb_formats.cpp dv/model/gb_engine.cpp \
	dv/model/gb_build.cpp
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Werror -Idv/model

.PHONY: test-model test-model-long model-build
model-build:
	@mkdir -p $(MODEL_BUILD)
	$(CXX) $(MODEL_CXXFLAGS) $(MODEL_LIB_SRC) dv/model/gb_selftest.cpp -o $(MODEL_BUILD)/gbm_selftest
	$(CXX) $(MODEL_CXXFLAGS) $(MODEL_LIB_SRC) dv/model/gb_cli.cpp -o $(MODEL_BUILD)/gbm_cli

test-model: model-build
	$(PYTHON) dv/py/check_model.py --selftest $(MODEL_BUILD)/gbm_selftest \
		--cases dv/tests/cases --cli $(MODEL_BUILD)/gbm_cli \
		--work $(MODEL_BUILD)/py

# Relinearization with fused rescale at every level and dnum of the first use case
test-model-long: model-build
	$(PYTHON) dv/py/check_model.py --selftest $(MODEL_BUILD)/gbm_selftest --sweep 12 --sweep 13
