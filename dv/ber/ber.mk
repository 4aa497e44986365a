# ==============================================================================
# ber.mk
# Error-rate comparison of the model with float decoders
# ==============================================================================

BER_DIR   := dv/ber
BER_BUILD := build/ber
BER_CXX   := g++ -std=c++17 -O2 -Wall -Wextra
BER_LISTS ?= 8,4
BER_JOBS  ?= 3
PYTHON    ?= python3

.PHONY: ber ber-check ber-list ber-py3gpp

# ------------------------------------------------------------------------------
# Model tool and float decoder
# ------------------------------------------------------------------------------
$(BER_BUILD)/mrn_model_cli: dv/model/mrn_model_cli.cpp dv/model/mrn_model.cpp dv/model/*.h
	mkdir -p $(BER_BUILD)
	$(BER_CXX) -o $@ dv/model/mrn_model_cli.cpp dv/model/mrn_model.cpp

$(BER_BUILD)/fl_cascl.so: $(BER_DIR)/fl_cascl.cpp
	mkdir -p $(BER_BUILD)
	$(BER_CXX) -shared -fPIC -o $@ $<

# ------------------------------------------------------------------------------
# Runs, outside CI
# ------------------------------------------------------------------------------
BER_ENV := MRN_MODEL_CLI=$(BER_BUILD)/mrn_model_cli MRN_FL_CASCL=$(BER_BUILD)/fl_cascl.so

ber-check: $(BER_BUILD)/mrn_model_cli $(BER_BUILD)/fl_cascl.so
	$(BER_ENV) $(PYTHON) $(BER_DIR)/ber.py --jobs $(BER_JOBS) --check --blocks 300

ber-py3gpp: ber-check
	$(BER_ENV) $(PYTHON) $(BER_DIR)/ber.py --jobs $(BER_JOBS) --lists 1 --out $(BER_BUILD)/py3gpp

ber-list: ber-check
	$(BER_ENV) $(PYTHON) $(BER_DIR)/ber.py --jobs $(BER_JOBS) --lists $(BER_LISTS) --out $(BER_BUILD)/list

ber: ber-py3gpp ber-list
