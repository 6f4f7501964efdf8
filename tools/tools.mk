# Commands of the team's synthesis, router, simulator and equivalence tools

SYNTH        ?= gatesyn
SIM          ?= poppy
ROUTER       ?= laypnr
EQUIV        ?= eqcheck

# design rule check of the whole RTL: no latch, loop, undriven or multiply driven net
SYNTH_ELAB    = $(SYNTH) lint --top kpd_top --rules chip --no-latches --no-async --portable \
                $(addprefix -I ,$(RTL_INC)) -f $(RTL_F)

# the simulator's Verilator-compatible build of a C++ harness
SIM_VERILATE  = $(SIM) verilate
