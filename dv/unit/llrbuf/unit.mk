# LLR buffer unit tests, built into build/llrbuf
LLRBUF_BUILD := $(ROOT)/build/llrbuf
LLRBUF_SEEDS ?= 1 2 3
LLRBUF_SRCS := $(ROOT)/rtl/common/kpd_fifo.v $(ROOT)/rtl/common/kpd_ram_sp.v \
	$(wildcard $(ROOT)/rtl/llrbuf/*.v) $(ROOT)/dv/sva/kpd_llrbuf_checker.sv \
	$(ROOT)/dv/unit/llrbuf/tb_llrbuf.sv

$(LLRBUF_BUILD)/obj/tb_llrbuf: $(LLRBUF_SRCS)
	mkdir -p $(LLRBUF_BUILD)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
		-I$(ROOT)/rtl/common -I$(ROOT)/rtl/tables --top-module tb_llrbuf \
		-Mdir $(LLRBUF_BUILD)/obj -o tb_llrbuf $(LLRBUF_SRCS)

.PHONY: test-llrbuf
test-llrbuf: $(LLRBUF_BUILD)/obj/tb_llrbuf
	set -e; for seed in $(LLRBUF_SEEDS); do \
		echo "seed $$seed"; $(LLRBUF_BUILD)/obj/tb_llrbuf +seed=$$seed; done
