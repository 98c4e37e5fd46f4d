# DMA unit testbench

SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c

ROOT := $(abspath ../../..)
RTL := $(ROOT)/rtl
BUILD_DIR ?= $(ROOT)/build/unit/dma
JOBS ?= 2
SEEDS ?= 1 2 3

SOURCES := \
	$(RTL)/oyx_pkg.sv \
	$(RTL)/oyx_dma_pkg.sv \
	$(RTL)/oyx_fifo.sv \
	$(RTL)/oyx_ram_1r1w.sv \
	$(RTL)/macros/fakeregfile_64x64.sv \
	$(RTL)/oyx_dma_pending.sv \
	$(RTL)/oyx_dma_rd.sv \
	$(RTL)/oyx_dma_wr.sv \
	$(RTL)/oyx_dma.sv

SIM := $(BUILD_DIR)/obj/Voyx_dma

.PHONY: run test build clean

test: run

run: $(SIM)
	@echo "dma: running seeds $(SEEDS) from random initial state"
	@if $(SIM) +verilator+rand+reset+2 +verilator+seed+7 $(addprefix --seed=,$(SEEDS)); then \
	  echo "dma: PASS"; \
	else \
	  echo "dma: FAIL"; exit 1; \
	fi

build: $(SIM)

$(SIM): $(SOURCES) tb_dma.cpp Makefile
	@echo "dma: building with Verilator in $(BUILD_DIR)"
	@mkdir -p $(BUILD_DIR)
	verilator --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style -I$(RTL) --top-module oyx_dma \
	  -Mdir $(BUILD_DIR)/obj -CFLAGS "-O2 -std=c++17" \
	  $(SOURCES) tb_dma.cpp > $(BUILD_DIR)/build.log 2>&1 || { tail -40 $(BUILD_DIR)/build.log; exit 1; }

clean:
	rm -rf $(BUILD_DIR)
