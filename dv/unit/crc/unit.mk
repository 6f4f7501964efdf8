# kpd_crc unit test

.PHONY: test-crc test-crc-poppy

test-crc:
	$(PYTHON) $(ROOT)/dv/unit/crc/run_tests.py --build $(ROOT)/build/crc --seed $(SEED)

test-crc-poppy:
	$(PYTHON) $(ROOT)/dv/unit/crc/run_tests.py --build $(ROOT)/build/crc/poppy --seed $(SEED) --simulator poppy
