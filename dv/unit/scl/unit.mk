# List decoder: Verilator testbench against the reference model and py3gpp
SCL_BUILD     := $(ROOT)/build/scl
SCL_RTL       := $(ROOT)/rtl/scl/kpd_scl.v $(ROOT)/rtl/scl/kpd_scl_dec.v $(ROOT)/rtl/scl/kpd_scl_sort.v \
                 $(ROOT)/rtl/scl/kpd_scl_pe.v $(ROOT)/rtl/scl/kpd_scl_ps.v $(ROOT)/rtl/scl/kpd_scl_mem.v \
                 $(ROOT)/rtl/scl/kpd_scl_node.v $(ROOT)/rtl/scl/kpd_scl_min.v $(ROOT)/rtl/scl/kpd_scl_slot.v $(ROOT)/rtl/scl/kpd_scl_path.v \
                 $(ROOT)/rtl/scl/kpd_scl_llr.v \
                 $(ROOT)/rtl/common/kpd_fifo.v
SCL_CHECKER   := $(ROOT)/dv/sva/kpd_scl_checker.sv
SCL_MODEL     := $(ROOT)/dv/model/kpd_model_fields.cpp $(ROOT)/dv/model/kpd_model_decode.cpp \
                 $(ROOT)/dv/model/kpd_model_plan.cpp $(ROOT)/dv/model/kpd_model_fsscl.cpp
SCL_VERILATOR ?= verilator

# The benches run for a second or two, so only the per-cycle code is optimized.
# The rest of the generated C++ is most of the build and runs once.
SCL_OPT       := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: test-scl

$(SCL_BUILD)/encoded.txt: $(ROOT)/dv/unit/scl/gen_encoded.py
	@mkdir -p $(SCL_BUILD)
	python3 $< $@ --seed 1

$(SCL_BUILD)/obj/Vkpd_scl: $(SCL_RTL) $(SCL_CHECKER) $(SCL_MODEL) $(ROOT)/dv/unit/scl/tb_scl.cpp $(ROOT)/dv/model/kpd_model.h
	@mkdir -p $(SCL_BUILD)
	$(SCL_VERILATOR) --cc --exe --build --assert -j 4 -O2 --top-module kpd_scl \
	  -I$(ROOT)/rtl/common -I$(ROOT)/rtl/tables -Mdir $(SCL_BUILD)/obj \
	  -CFLAGS "-std=c++17 -I$(ROOT)/dv/model" $(SCL_OPT) \
	  $(SCL_RTL) $(SCL_CHECKER) $(ROOT)/dv/unit/scl/tb_scl.cpp $(SCL_MODEL) \
	  > $(SCL_BUILD)/build.log 2>&1 || (cat $(SCL_BUILD)/build.log; exit 1)

# the same bench on two decoders, for the dispatcher's ordering
$(SCL_BUILD)/obj2/Vkpd_scl: $(SCL_RTL) $(SCL_CHECKER) $(SCL_MODEL) $(ROOT)/dv/unit/scl/tb_scl.cpp $(ROOT)/dv/model/kpd_model.h
	@mkdir -p $(SCL_BUILD)
	$(SCL_VERILATOR) --cc --exe --build --assert -j 4 -O2 --top-module kpd_scl -GDECODERS=2 \
	  -I$(ROOT)/rtl/common -I$(ROOT)/rtl/tables -Mdir $(SCL_BUILD)/obj2 \
	  -CFLAGS "-std=c++17 -I$(ROOT)/dv/model" $(SCL_OPT) \
	  $(SCL_RTL) $(SCL_CHECKER) $(ROOT)/dv/unit/scl/tb_scl.cpp $(SCL_MODEL) \
	  > $(SCL_BUILD)/build2.log 2>&1 || (cat $(SCL_BUILD)/build2.log; exit 1)

test-scl: $(SCL_BUILD)/obj/Vkpd_scl $(SCL_BUILD)/obj2/Vkpd_scl $(SCL_BUILD)/encoded.txt
	$(SCL_BUILD)/obj/Vkpd_scl $(SCL_BUILD)/encoded.txt 1
	$(SCL_BUILD)/obj2/Vkpd_scl $(SCL_BUILD)/encoded.txt 2
