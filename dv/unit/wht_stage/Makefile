# Paired-row whitening testbench of the 16-antenna build

SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c

ROOT := $(abspath ../../..)
RTL := $(ROOT)/rtl
MODEL := $(ROOT)/dv/model
JOBS ?= 2
SEEDS ?= 1 2 3 4
BUILD_DIR ?= $(ROOT)/build/unit/wht_stage

# The unit whitens M up to 16 only with IRC built past 8 antennas
BUILD_FLAGS := +define+OYX_RX16 +define+OYX_IRC16

SOURCES := \
	$(RTL)/oyx_pkg.sv \
	$(RTL)/oyx_wht_pkg.sv \
	$(RTL)/oyx_ram_1r1w.sv \
	$(wildcard $(RTL)/macros/*.sv) \
	$(RTL)/oyx_wht_stage_pair.sv \
	oyx_wht_stage_pair_tb.sv

CXX_SOURCES := tb_wht_stage.cpp $(MODEL)/oyx_model.cpp

SIM := $(BUILD_DIR)/obj/Voyx_wht_stage_pair_tb

.PHONY: run test build clean

test: run

run: $(SIM)
	@echo "wht_stage: running seeds $(SEEDS) from random initial state"
	@if $(SIM) +verilator+rand+reset+2 +verilator+seed+13 $(addprefix --seed=,$(SEEDS)); then \
	  echo "wht_stage: PASS"; \
	else \
	  echo "wht_stage: FAIL"; exit 1; \
	fi

build: $(SIM)

$(SIM): $(SOURCES) $(CXX_SOURCES) $(wildcard $(MODEL)/*.h) Makefile
	@echo "wht_stage: building with Verilator in $(BUILD_DIR)"
	@mkdir -p $(BUILD_DIR)
	verilator --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style -I$(RTL) --top-module oyx_wht_stage_pair_tb $(BUILD_FLAGS) \
	  -Mdir $(BUILD_DIR)/obj -CFLAGS "-O2 -std=c++17 -I$(MODEL)" \
	  $(SOURCES) $(CXX_SOURCES) > $(BUILD_DIR)/build.log 2>&1 || { tail -40 $(BUILD_DIR)/build.log; exit 1; }

clean:
	rm -rf $(BUILD_DIR)
