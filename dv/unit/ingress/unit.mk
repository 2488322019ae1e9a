# Lane ingress

INGRESS_SIM = $(SIM_RUN) -I rtl/include rtl/common/bw_sum.v -f rtl/ingress.f rtl/ingress/bw_ingress_checker.sv \
	dv/unit/ingress/bw_ingress_model_pkg.sv dv/unit/ingress/tb_bw_ingress.sv --top tb_bw_ingress

INGRESS_TESTS := test-ingress-reduced test-ingress-full test-ingress-2k test-ingress-coarse-2k \
	test-ingress-coarse-4k

UNIT_TESTS += test-ingress
.PHONY: test-ingress $(INGRESS_TESTS)
test-ingress: $(INGRESS_TESTS)

# Reduced build, N = 1,024
test-ingress-reduced:
	$(call run_test,ingress_reduced,$(INGRESS_SIM) -G LANES=4 -G LOG2N_MAX=10 -G LOG2N=10 -G SEED=1 --seed 1 $(call SIM_RANDOM_INIT,bw_ingress,1))

# Shipped build, N = 4,096
test-ingress-full:
	$(call run_test,ingress_full,$(INGRESS_SIM) -G LANES=16 -G LOG2N_MAX=12 -G LOG2N=12 -G SEED=2 --seed 2 $(call SIM_RANDOM_INIT,bw_ingress,2))

# Full widths at N = 2,048 on four lanes
test-ingress-2k:
	$(call run_test,ingress_2k,$(INGRESS_SIM) -G LANES=4 -G LOG2N_MAX=12 -G LOG2N=11 -G SEED=3 --seed 3 $(call SIM_RANDOM_INIT,bw_ingress,3))

# Coarse-frequency start alone, full widths at N = 2,048 and 4,096
test-ingress-coarse-2k:
	$(call run_test,ingress_coarse_2k,$(INGRESS_SIM) -G LANES=4 -G LOG2N_MAX=12 -G LOG2N=11 -G SEED=4 -G COARSE_ONLY=1 --seed 4 $(call SIM_RANDOM_INIT,bw_ingress,4))

test-ingress-coarse-4k:
	$(call run_test,ingress_coarse_4k,$(INGRESS_SIM) -G LANES=16 -G LOG2N_MAX=12 -G LOG2N=12 -G SEED=5 -G COARSE_ONLY=1 --seed 5 $(call SIM_RANDOM_INIT,bw_ingress,5))

# Coverage of every size: the estimate scaling differs at N = 2,048 and 4,096
INGRESS_COV := -I rtl/include rtl/common/bw_sum.v -f rtl/ingress.f rtl/ingress/bw_ingress_checker.sv \
	dv/unit/ingress/bw_ingress_model_pkg.sv dv/unit/ingress/tb_bw_ingress.sv --top tb_bw_ingress

COV_TESTS += ingress_reduced ingress_2k ingress_full
COV_SOURCES_ingress_reduced := $(INGRESS_COV) -G LANES=4 -G LOG2N_MAX=10 -G LOG2N=10 -G SEED=1
COV_SEED_ingress_reduced := 1
COV_SOURCES_ingress_2k := $(INGRESS_COV) -G LANES=4 -G LOG2N_MAX=12 -G LOG2N=11 -G SEED=3
COV_SEED_ingress_2k := 3
COV_SOURCES_ingress_full := $(INGRESS_COV) -G LANES=16 -G LOG2N_MAX=12 -G LOG2N=12 -G SEED=2
COV_SEED_ingress_full := 2
