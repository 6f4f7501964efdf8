# BLER of the bit-true Fast-SSCL chain against floating-point list-8 references

BLER_BUILD   := $(ROOT)/build/bler
BLER_SOURCES := $(ROOT)/dv/model/kpd_model_fields.cpp $(ROOT)/dv/model/kpd_model_decode.cpp \
                $(ROOT)/dv/model/kpd_model_plan.cpp $(ROOT)/dv/model/kpd_model_fsscl.cpp \
                $(ROOT)/dv/model/kpd_model_cli.cpp
BLER_CXX     ?= g++
BLER_WORKERS ?= 8
BLER_VENV    := $(BLER_BUILD)/venv
BLER_PYTHON  := $(BLER_VENV)/bin/python

.PHONY: bler bler-short

# Sionna brings PyTorch and its CUDA libraries, several GB, so it lives in a venv
$(BLER_VENV)/installed:
	python3 -m venv $(BLER_VENV)
	$(BLER_VENV)/bin/pip install --quiet sionna==2.2.0 py3gpp==0.6.0
	$(BLER_PYTHON) -c "import sionna.phy.fec.polar, py3gpp"
	touch $@

$(BLER_BUILD)/kpd_model_cli: $(BLER_SOURCES) $(ROOT)/dv/model/kpd_model.h $(ROOT)/dv/model/kpd_model_tables.inc
	@mkdir -p $(BLER_BUILD)
	$(BLER_CXX) -std=c++17 -O2 -Wall -Wextra -Werror -I$(ROOT)/dv/model $(BLER_SOURCES) -o $@

# one torch thread a worker, so that BLER_WORKERS is the core count
BLER_RUN := OMP_NUM_THREADS=1 $(BLER_PYTHON) $(ROOT)/dv/unit/model/bler.py

# three payload sizes, 4,000 frames a point
bler: $(BLER_BUILD)/kpd_model_cli $(BLER_VENV)/installed
	$(BLER_RUN) $< --workers $(BLER_WORKERS) --frames 4000 \
	  > $(BLER_BUILD)/bler.log 2>&1; status=$$?; cat $(BLER_BUILD)/bler.log; exit $$status

# smoke run: K = 36 only, compared at 10 % BLER
bler-short: $(BLER_BUILD)/kpd_model_cli $(BLER_VENV)/installed
	$(BLER_RUN) $< --workers $(BLER_WORKERS) --k 36 --frames 400 \
	  --target 0.1 --grid -5.5 -5.0 -4.5 -4.0 > $(BLER_BUILD)/bler-short.log 2>&1; \
	  status=$$?; cat $(BLER_BUILD)/bler-short.log; exit $$status
