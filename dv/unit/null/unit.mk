# Nulling solver unit

NULL_OUT := $(TEST_DIR)/null

# Solver reference alone: tables, worked example, Newton steps, scale invariance
test-null-solver-selftest:
	@mkdir -p $(NULL_OUT)
	$(call run_test,null_solver_selftest,sh -c "g++ -O2 -std=c++17 -Idv/models \
		-o $(NULL_OUT)/solver_selftest dv/models/bw_solver_selftest.cpp dv/models/bw_solver.cpp \
		&& $(NULL_OUT)/solver_selftest")

NULL_TESTS := test-null-solver-selftest

UNIT_TESTS += test-null
.PHONY: test-null $(NULL_TESTS)
test-null: $(NULL_TESTS)
