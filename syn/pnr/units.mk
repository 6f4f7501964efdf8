# Units laid out by make pnr, with the parameters and defines of each

PNR_UNITS ?= kpd_cfg kpd_plan kpd_llrbuf kpd_sched kpd_gather kpd_rr kpd_scl kpd_crc

# units of the channel estimator, laid out by make pnr-ceq
PNR_CEQ_UNITS ?= kpd_ceq_cfg kpd_ceq_in kpd_ceq_dmrs kpd_ceq_est kpd_ceq_noise kpd_ceq_eq kpd_ceq_pack

# every unit builds the RAM wrapper on the fake macros
PNR_DEFINES := KPD_MACROS

# parameters as instantiated in kpd_top
PNR_PARAMS_kpd_scl := DECODERS=2

# The decoders are laid out at a code length of 128 in place of 512, with
# the list of 8, the 32 lanes and the 16-to-8 sorter as built. Whole, the unit
# is some 960,000 cells, and its global placement alone ran past 10 minutes
# on 4 cores in 9 GB, which puts the layout well past 45 minutes.
PNR_DEFINES_kpd_scl := KPD_NMAX=128

# The channel estimator's units are laid out whole up to 40,000 cells.
# kpd_ceq_in (41,603 cells) is laid out with a 256-bit RE group, two
# antennas' worth, so its 16-word ring is 4,096 bits in place of 8,192 and
# the unit some 27,900 cells. kpd_ceq_est (77,368 cells) is laid out with
# two antennas, which keeps the LS stage, window queue, smoother and
# interpolator with a lane for each antenna and comes to some 41,400 cells.
PNR_DEFINES_kpd_ceq_in  := KPD_CEQ_ANTENNAS=2 KPD_CEQ_RE_TDATA_W=256
PNR_DEFINES_kpd_ceq_est := KPD_CEQ_ANTENNAS=2 KPD_CEQ_RE_TDATA_W=256 KPD_CEQ_PAYLOAD_W=192

# Flow settings of single units, which override config.mk. At its reduced
# size kpd_ceq_in has 5,365 pins, the configuration and descriptor buses
# among them, and the edge of a core at 35% utilization holds only 5,110
# at a pin on every second track. At 30% they fit.
PNR_FLOW_kpd_ceq_in := CORE_UTILIZATION=30

# kpd_ceq_eq (54,970 cells) is laid out whole. Its combiner adds antennas 2
# and 3 by name, so a build with fewer antennas would not keep its logic.

PNR_RESETS         := rst_n
PNR_RESETS_kpd_crc := rst_n dp_rst_n
