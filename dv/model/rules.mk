# Row selector and defect map self-test
SELECT_BUILD := $(BUILD)/select
SELECT_SRC := $(addprefix dv/model/,test_select.cpp ols_select.cpp defect_map.cpp ols_codec.cpp)

.PHONY: test-select test-select-build
TEST_TARGETS += test-select

$(SELECT_BUILD)/test_select: $(SELECT_SRC) $(wildcard dv/model/*.h)
	@mkdir -p $(SELECT_BUILD)
	@echo "select: building $@"
	@$(CXX) -O2 -std=c++17 -Wall -Wextra -o $@ $(SELECT_SRC)

test-select-build: $(SELECT_BUILD)/test_select

test-select: test-select-build
	@$(SELECT_BUILD)/test_select
