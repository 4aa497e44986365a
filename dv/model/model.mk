# ==============================================================================
# model.mk
# Model command-line tool, DPI binding test and Python checks
# ==============================================================================

MODEL_DIR    := dv/model
MODEL_BUILD  := build/model
MODEL_SRC    := $(MODEL_DIR)/mrn_model.cpp
MODEL_DPI    := $(MODEL_DIR)/mrn_model_dpi.cpp $(MODEL_SRC)
MODEL_CXX    := g++ -std=c++17 -O2 -Wall -Wextra
MODEL_TB     := $(MODEL_DIR)/test/mrn_model_dpi_tb.sv
PYTHON       ?= python3

.PHONY: model-cli model-dpi model-py

# Command-line tool used by the Python checks
model-cli: $(MODEL_BUILD)/mrn_model_cli

$(MODEL_BUILD)/mrn_model_cli: $(MODEL_DIR)/mrn_model_cli.cpp $(MODEL_SRC) $(MODEL_DIR)/*.h
	mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) -o $@ $(MODEL_DIR)/mrn_model_cli.cpp $(MODEL_SRC)

# DPI binding under the simulator and under Verilator, outputs compared. Both
# run inside the build folder because their compilers leave files in it.
MODEL_ABS_TB  = $(abspath $(MODEL_TB))
MODEL_ABS_DPI = $(abspath $(MODEL_DPI))

model-dpi:
	mkdir -p $(MODEL_BUILD)/sim $(MODEL_BUILD)/vlt
	cd $(MODEL_BUILD)/sim && $(SIM_RUN) $(MODEL_ABS_TB) $(MODEL_ABS_DPI) +incdir+$(abspath $(MODEL_DIR)) \
	  --top mrn_model_dpi_tb $(SIM_SEED) 1 > run.log
	cd $(MODEL_BUILD)/vlt && verilator --binary -Wall --top-module mrn_model_dpi_tb -I$(abspath $(MODEL_DIR)) \
	  $(MODEL_ABS_TB) $(MODEL_ABS_DPI) -CFLAGS "-std=c++17 -O1" --Mdir obj > build.log
	$(MODEL_BUILD)/vlt/obj/Vmrn_model_dpi_tb | grep -v -e '^- ' > $(MODEL_BUILD)/vlt/run.log
	grep -q 'PASS mrn_model_dpi_tb' $(MODEL_BUILD)/sim/run.log
	diff $(MODEL_BUILD)/sim/run.log $(MODEL_BUILD)/vlt/run.log

# Reference checks against py3gpp and the independent Python implementations
model-py: model-cli
	$(PYTHON) dv/py/check_encoder.py
	$(PYTHON) dv/py/check_construction.py
	$(PYTHON) dv/py/sc_ref.py
	$(PYTHON) dv/py/list_ref.py
	$(PYTHON) dv/py/fl_cascl.py
