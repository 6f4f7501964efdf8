# kpd_crc unit test

.PHONY: test-crc test-crc-sim

test-crc:
	$(PYTHON) $(ROOT)/dv/unit/crc/run_tests.py --build $(ROOT)/build/crc --seed $(SEED)

test-crc-sim:
	$(PYTHON) $(ROOT)/dv/unit/crc/run_tests.py --build $(ROOT)/build/crc/sim --seed $(SEED) --simulator second --sim-command '$(SIM_TB_TEMPLATE)'
