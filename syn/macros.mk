# ASAP7 fake RAM macros that rtl/common/kpd_ram_sp.v places under KPD_MACROS

ASAP7_PLATFORM  ?= $(FLOW_HOME)/platforms/asap7

KPD_MACRO_CELLS := fakeram7_256x32 fakeram_256x64 fakeram_256x128 fakeram7_2048x39
KPD_MACRO_LEFS  := $(foreach cell,$(KPD_MACRO_CELLS),$(ASAP7_PLATFORM)/lef/$(cell).lef)
KPD_MACRO_LIBS  := $(foreach cell,$(KPD_MACRO_CELLS),$(ASAP7_PLATFORM)/lib/NLDM/$(cell).lib)
