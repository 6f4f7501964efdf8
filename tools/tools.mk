# Commands of the team's synthesis, router, simulator and equivalence tools

SYNTH        ?= gatesyn
SIM          ?= poppy
ROUTER       ?= laypnr
EQUIV        ?= eqcheck

# design rule check of the whole RTL: no latch, loop, undriven or multiply driven net
SYNTH_ELAB    = $(SYNTH) lint --top kpd_top --rules chip --no-latches --no-async --portable \
                $(addprefix -I ,$(RTL_INC)) -f $(RTL_F)

# the same check of the channel estimator
SYNTH_ELAB_CEQ = $(SYNTH) lint --top kpd_ceq_top --rules chip --no-latches --no-async --portable \
                 $(addprefix -I ,$(CEQ_RTL_INC)) -f $(CEQ_RTL_F)

# the same check of the LDPC decoder
SYNTH_ELAB_LDPC = $(SYNTH) lint --top kpd_ldpc_top --rules chip --no-latches --no-async --portable \
                  $(addprefix -I ,$(LDPC_RTL_INC)) -f $(LDPC_RTL_F)

# the simulator's own run of a testbench: include folders, files, top, seed
SIM_TB        = $(SIM) sim $(addprefix +incdir+,$(1)) --timescale 1ns/1ps $(2) --top $(3) --seed $(4)

# the same as a template for test scripts that fill in the fields themselves
SIM_TB_TEMPLATE = $(SIM) sim --timescale 1ns/1ps -f {files} {tb} --top {top} --seed {seed}

# the simulator's Verilator-compatible build of a C++ harness
SIM_VERILATE  = $(SIM) verilate
include tools/synth.mk
include tools/pnr.mk
