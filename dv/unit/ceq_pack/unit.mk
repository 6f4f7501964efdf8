# kpd_ceq_pack unit tests: the testbench with the bound checker, built by
# Verilator on the behavioural RAM and on the RAM macro model, and run by the
# simulator as well where its command is defined
CEQ_PACK_BUILD := $(ROOT)/build/ceq_pack
CEQ_PACK_RTL   := $(ROOT)/rtl/common/kpd_ram_sp.v $(ROOT)/rtl/ceq/kpd_ceq_pack.v
CEQ_PACK_DV    := $(ROOT)/dv/sva/kpd_ceq_pack_checker.sv $(ROOT)/dv/unit/ceq_pack/tb_kpd_ceq_pack.sv
CEQ_PACK_INC   := -I$(ROOT)/rtl/ceq
CEQ_PACK_SEEDS ?= 1 2 3
CEQ_PACK_SEED  ?= 1
VERILATOR      ?= verilator
SLANG          ?= slang

.PHONY: test-ceq_pack lint-ceq_pack test-ceq_pack-sim

lint-ceq_pack:
	$(VERILATOR) --lint-only -Wall $(CEQ_PACK_INC) --top-module kpd_ceq_pack $(CEQ_PACK_RTL)
	$(SLANG) $(CEQ_PACK_INC) --top kpd_ceq_pack $(CEQ_PACK_RTL)

test-ceq_pack: lint-ceq_pack
	@mkdir -p $(CEQ_PACK_BUILD)
	$(VERILATOR) --binary --timing --assert -j 4 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	  $(CEQ_PACK_INC) --top-module tb_kpd_ceq_pack -Mdir $(CEQ_PACK_BUILD)/obj \
	  $(CEQ_PACK_RTL) $(CEQ_PACK_DV) \
	  > $(CEQ_PACK_BUILD)/build.log 2>&1 || (cat $(CEQ_PACK_BUILD)/build.log; exit 1)
	$(VERILATOR) --binary --timing --assert -j 4 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	  -DKPD_MACROS $(CEQ_PACK_INC) --top-module tb_kpd_ceq_pack -Mdir $(CEQ_PACK_BUILD)/obj_macros \
	  $(CEQ_PACK_RTL) $(ROOT)/dv/macros/fakeram_256x128.v $(CEQ_PACK_DV) \
	  > $(CEQ_PACK_BUILD)/build_macros.log 2>&1 || (cat $(CEQ_PACK_BUILD)/build_macros.log; exit 1)
	cd $(CEQ_PACK_BUILD) && status=0; \
	for seed in $(CEQ_PACK_SEEDS); do echo "seed $$seed"; ./obj/Vtb_kpd_ceq_pack +seed=$$seed || status=1; done; \
	echo "seed $(CEQ_PACK_SEED), RAM macro model"; ./obj_macros/Vtb_kpd_ceq_pack +seed=$(CEQ_PACK_SEED) || status=1; \
	if [ -n "$(SIM)" ]; then $(MAKE) -C $(ROOT) --no-print-directory test-ceq_pack-sim || status=1; fi; \
	exit $$status

test-ceq_pack-sim:
	@mkdir -p $(CEQ_PACK_BUILD)
	cd $(CEQ_PACK_BUILD) && $(call SIM_TB,$(ROOT)/rtl/ceq,$(CEQ_PACK_RTL) $(CEQ_PACK_DV),tb_kpd_ceq_pack,$(CEQ_PACK_SEED))
