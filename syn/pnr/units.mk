# Units laid out by make pnr, with the parameters and defines of each

PNR_UNITS ?= kpd_cfg kpd_plan kpd_llrbuf kpd_sched kpd_gather kpd_rr kpd_scl kpd_crc

# every unit builds the RAM wrapper on the fake macros
PNR_DEFINES := KPD_MACROS

# parameters as instantiated in kpd_top
PNR_PARAMS_kpd_scl := DECODERS=2

# The decoders are laid out at a code length of 128 in place of 512, with
# the list of 8, the 32 lanes and the 16-to-8 sorter as built. Whole, the unit
# is some 960,000 cells, and its global placement alone ran past 10 minutes
# on 4 cores in 9 GB, which puts the layout well past 45 minutes.
PNR_DEFINES_kpd_scl := KPD_NMAX=128

PNR_RESETS         := rst_n
PNR_RESETS_kpd_crc := rst_n dp_rst_n
