# RAM wrapper: the macro mapping against the behavioural array
RAM_BUILD := $(BUILD)/ram

test-ram:
	@mkdir -p $(RAM_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -DKPD_MACROS --top-module tb_ram \
	  -Mdir $(RAM_BUILD)/obj $(ROOT)/rtl/common/kpd_ram_sp.v $(ROOT)/dv/macros/*.v \
	  $(ROOT)/dv/unit/ram/tb_ram.sv > $(RAM_BUILD)/build.log 2>&1 || (cat $(RAM_BUILD)/build.log; exit 1)
	$(RAM_BUILD)/obj/Vtb_ram
