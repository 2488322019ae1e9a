# Common blocks

COMMON_SIM = $(SIM_RUN) -f rtl/common.f -f rtl/macros.f -f rtl/common_sva.f

COMMON_TESTS := test-common-fifo-small test-common-fifo-wide test-common-fifo-sliced \
	test-common-fifo-banked test-common-ram-registers test-common-ram-deep \
	test-common-ram-short test-common-ram-banked test-common-ram-odd test-common-square

UNIT_TESTS += test-common
.PHONY: test-common $(COMMON_TESTS)
test-common: $(COMMON_TESTS)

# FIFO in registers, and in RAM of each tiling
test-common-fifo-small:
	$(call run_test,common_fifo_small,$(COMMON_SIM) dv/unit/common/tb_bw_fifo.sv --top tb_bw_fifo -G WIDTH=32 -G DEPTH=16 --seed 1 $(call SIM_RANDOM_INIT,bw_fifo,1))

test-common-fifo-wide:
	$(call run_test,common_fifo_wide,$(COMMON_SIM) dv/unit/common/tb_bw_fifo.sv --top tb_bw_fifo -G WIDTH=256 -G DEPTH=256 --seed 2 $(call SIM_RANDOM_INIT,bw_fifo,2))

test-common-fifo-sliced:
	$(call run_test,common_fifo_sliced,$(COMMON_SIM) dv/unit/common/tb_bw_fifo.sv --top tb_bw_fifo -G WIDTH=40 -G DEPTH=300 --seed 3 $(call SIM_RANDOM_INIT,bw_fifo,3))

test-common-fifo-banked:
	$(call run_test,common_fifo_banked,$(COMMON_SIM) dv/unit/common/tb_bw_fifo.sv --top tb_bw_fifo -G WIDTH=8 -G DEPTH=1000 --seed 4 $(call SIM_RANDOM_INIT,bw_fifo,4))

# RAM wrapper in registers, and on each macro
test-common-ram-registers:
	$(call run_test,common_ram_registers,$(COMMON_SIM) dv/unit/common/tb_bw_ram_sp.sv --top tb_bw_ram_sp -G DEPTH=64 -G WIDTH=32 --seed 5 $(call SIM_RANDOM_INIT,bw_ram_sp,5))

test-common-ram-deep:
	$(call run_test,common_ram_deep,$(COMMON_SIM) dv/unit/common/tb_bw_ram_sp.sv --top tb_bw_ram_sp -G DEPTH=4096 -G WIDTH=39 --seed 6 $(call SIM_RANDOM_INIT,bw_ram_sp,6))

test-common-ram-short:
	$(call run_test,common_ram_short,$(COMMON_SIM) dv/unit/common/tb_bw_ram_sp.sv --top tb_bw_ram_sp -G DEPTH=60 -G WIDTH=300 --seed 7 $(call SIM_RANDOM_INIT,bw_ram_sp,7))

test-common-ram-banked:
	$(call run_test,common_ram_banked,$(COMMON_SIM) dv/unit/common/tb_bw_ram_sp.sv --top tb_bw_ram_sp -G DEPTH=640 -G WIDTH=256 --seed 8 $(call SIM_RANDOM_INIT,bw_ram_sp,8))

# RAM wrapper in registers with a depth that is not a power of two
test-common-ram-odd:
	$(call run_test,common_ram_odd,$(COMMON_SIM) dv/unit/common/tb_bw_ram_sp.sv --top tb_bw_ram_sp -G DEPTH=14 -G WIDTH=32 --seed 9 $(call SIM_RANDOM_INIT,bw_ram_sp,9))

# Pipelined square, every input value
test-common-square:
	$(call run_test,common_square,$(COMMON_SIM) dv/unit/common/tb_bw_square.sv --top tb_bw_square --seed 10)

# Coverage of each FIFO and RAM tiling
COMMON_COV_FIFO := -f rtl/common.f -f rtl/macros.f -f rtl/common_sva.f dv/unit/common/tb_bw_fifo.sv \
	--top tb_bw_fifo
COMMON_COV_RAM := -f rtl/common.f -f rtl/macros.f -f rtl/common_sva.f dv/unit/common/tb_bw_ram_sp.sv \
	--top tb_bw_ram_sp

COV_TESTS += common_fifo_small common_fifo_wide common_fifo_sliced common_fifo_banked
COV_SOURCES_common_fifo_small := $(COMMON_COV_FIFO) -G WIDTH=32 -G DEPTH=16
COV_SEED_common_fifo_small := 1
COV_SOURCES_common_fifo_wide := $(COMMON_COV_FIFO) -G WIDTH=256 -G DEPTH=256
COV_SEED_common_fifo_wide := 2
COV_SOURCES_common_fifo_sliced := $(COMMON_COV_FIFO) -G WIDTH=40 -G DEPTH=300
COV_SEED_common_fifo_sliced := 3
COV_SOURCES_common_fifo_banked := $(COMMON_COV_FIFO) -G WIDTH=8 -G DEPTH=1000
COV_SEED_common_fifo_banked := 4

COV_TESTS += common_ram_registers common_ram_deep common_ram_short common_ram_banked
COV_SOURCES_common_ram_registers := $(COMMON_COV_RAM) -G DEPTH=64 -G WIDTH=32
COV_SEED_common_ram_registers := 5
COV_SOURCES_common_ram_deep := $(COMMON_COV_RAM) -G DEPTH=4096 -G WIDTH=39
COV_SEED_common_ram_deep := 6
COV_SOURCES_common_ram_short := $(COMMON_COV_RAM) -G DEPTH=60 -G WIDTH=300
COV_SEED_common_ram_short := 7
COV_SOURCES_common_ram_banked := $(COMMON_COV_RAM) -G DEPTH=640 -G WIDTH=256
COV_SEED_common_ram_banked := 8
