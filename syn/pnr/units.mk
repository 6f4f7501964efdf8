# Units laid out by make pnr, with the parameters and defines of each

PNR_UNITS ?= kpd_cfg kpd_plan kpd_llrbuf kpd_sched kpd_gather kpd_rr kpd_scl kpd_crc

# every unit builds the RAM wrapper on the fake macros
PNR_DEFINES := KPD_MACROS

# parameters as instantiated in kpd_top
PNR_PARAMS_kpd_scl := DECODERS=2

PNR_RESETS         := rst_n
PNR_RESETS_kpd_crc := rst_n dp_rst_n
