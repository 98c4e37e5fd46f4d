# Gate-level checks of the synthesized block

SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c

ROOT := $(abspath ../..)
BUILD ?= $(ROOT)/build/gl
JOBS ?= $(shell nproc)
NETLIST ?= $(ROOT)/build/syn/results/asap7/oyx_top/base/1_2_yosys.v
TEST ?= job_2x2_qpsk_start
VERILATOR ?= verilator
YOSYS ?= yosys
IVERILOG ?= iverilog
VVP ?= vvp

STDCELL := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_DIR := $(ROOT)/dv/gl
TB_DIR := $(ROOT)/dv/tb
MODEL_DIR := $(ROOT)/dv/model
MACROS := $(wildcard $(ROOT)/rtl/macros/*.sv)

# Harness of dv/tb on the netlist instead of the RTL
TB_SRCS := $(filter-out %/model_dut.cpp,$(wildcard $(TB_DIR)/*.cpp)) $(MODEL_DIR)/oyx_model.cpp
TB_HDRS := $(wildcard $(TB_DIR)/*.h) $(MODEL_DIR)/oyx_model.h $(ROOT)/sw/oyx_regs.h
GL_BIN := $(BUILD)/verilator/oyx_tb
FLAT := $(BUILD)/oyx_top_flat.v
TEST_ARGS = $(shell awk '$$1 == "$(TEST)" { $$1 = ""; print; exit }' $(TB_DIR)/tests.txt)

# Combinational cells come from the PDK. Defining the guards of its
# user-defined primitives skips them, and dv/gl/asap7_seq.v supplies the flops.
COMB_CELLS := $(foreach f,AO OA SIMPLE INVBUF,$(STDCELL)/asap7sc7p5t_$(f)_RVT_TT_201020.v)
UDP_GUARDS := altos_latch_ altos_latch_r_ altos_latch_s_ altos_latch_sr_0 altos_latch_sr_1 \
  altos_dff_ altos_dff_err_ altos_dff_r_ altos_dff_r_err_ altos_dff_s_ altos_dff_s_err_ \
  altos_dff_sr_0 altos_dff_sr_1 altos_dff_sr_err_

MACRO_LIBS := $(foreach m,64x64 128x64 32x46,$(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_$(m).lib)

# Flatten the cells into their gates
# Verilator inlines cell instances in a time that grows much faster than
# their number (ten times as long for twice the cells of oyx_demap), so Yosys
# replaces every cell of the netlist by the gates of its model first. Yosys
# cannot read the specify blocks of the PDK models, which are dropped.
YOSYS_SCRIPT = read_verilog $(addprefix -D_udp_def_,$(UDP_GUARDS)) \
  $(addprefix $(BUILD)/cells/,$(notdir $(COMB_CELLS))) $(GL_DIR)/asap7_seq.v; \
  read_liberty -lib $(MACRO_LIBS); read_verilog $(NETLIST); hierarchy -check -top oyx_top; \
  proc; flatten; opt_clean -purge; write_verilog -noattr $(FLAT)

# Build for compile time, because the netlist has about half a million cells.
# At -O1 the C++ of a 38,000-cell unit took four times as long to compile as
# at -O0, and the test runs only a few thousand cycles. Small files and
# functions let every core compile.
VFLAGS := --cc --exe --top-module oyx_top \
  --x-initial unique --x-assign unique --no-timing --no-assert \
  --output-split 20000 --output-split-cfuncs 5000 \
  -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD \
  --Mdir $(BUILD)/verilator -o oyx_tb \
  -CFLAGS "-std=c++17 -I$(TB_DIR) -I$(MODEL_DIR) -I$(ROOT)/sw"
CXX_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# Icarus reads the PDK models whole, primitives included
ICARUS_CELLS := $(wildcard $(STDCELL)/*RVT*.v) $(STDCELL)/empty.v
RESET_VVP := $(BUILD)/icarus/oyx_gl_reset.vvp

.PHONY: all test reset flow clean

all: test reset

flow:
	@test -n "$(FLOW_HOME)" -a -d "$(STDCELL)" || \
	  { echo "gl: FAIL, FLOW_HOME does not point to the OpenROAD flow scripts" >&2; exit 1; }

$(NETLIST):
	@echo "gl: FAIL, no netlist at $@, run make synth first" >&2
	@exit 1

# Top-level test on the netlist in Verilator
$(FLAT): $(NETLIST) $(GL_DIR)/asap7_seq.v | flow
	@echo "gl: flattening the netlist in Yosys, log in $(BUILD)/yosys.log"
	@mkdir -p $(BUILD)/cells
	@for cell in $(COMB_CELLS); do \
	  sed '/^\s*specify/,/^\s*endspecify/d' $$cell >$(BUILD)/cells/$$(basename $$cell); \
	done
	@start=$$(date +%s); \
	$(YOSYS) -q -l $(BUILD)/yosys.log -p "$(YOSYS_SCRIPT)" >/dev/null 2>&1 || \
	  { tail -20 $(BUILD)/yosys.log; exit 1; }; \
	echo "gl: flattened in $$(( $$(date +%s) - start )) s"

$(GL_BIN): $(FLAT) $(MACROS) $(TB_SRCS) $(TB_HDRS)
	@echo "gl: verilating the netlist with the harness, log in $(BUILD)/verilator.log"
	@mkdir -p $(BUILD)/verilator
	@start=$$(date +%s); \
	$(VERILATOR) $(VFLAGS) $(FLAT) $(MACROS) \
	  $(TB_SRCS) >$(BUILD)/verilator.log 2>&1 || { tail -20 $(BUILD)/verilator.log; exit 1; }; \
	echo "gl: verilated in $$(( $$(date +%s) - start )) s"
	@echo "gl: compiling the C++ with $(JOBS) jobs, log in $(BUILD)/compile.log"
	@start=$$(date +%s); \
	$(MAKE) -C $(BUILD)/verilator -f Voyx_top.mk -j $(JOBS) $(CXX_OPT) \
	  >$(BUILD)/compile.log 2>&1 || { tail -20 $(BUILD)/compile.log; exit 1; }; \
	echo "gl: compiled in $$(( $$(date +%s) - start )) s"

test: $(GL_BIN)
	@test -n "$(TEST_ARGS)" || { echo "gl: FAIL, $(TEST) is not in dv/tb/tests.txt" >&2; exit 1; }
	@echo "gl: $(TEST) on the netlist"
	@start=$$(date +%s); \
	$(GL_BIN) +test=$(TEST) $(TEST_ARGS) +verilator+rand+reset+2 | tee $(BUILD)/$(TEST).log; \
	echo "gl: ran in $$(( $$(date +%s) - start )) s"
	@grep -q "^PASS $(TEST) " $(BUILD)/$(TEST).log
	@echo "gl: PASS, $(TEST) on the netlist"

# Reset from unknown state in Icarus
$(RESET_VVP): $(NETLIST) $(GL_DIR)/oyx_gl_reset_tb.sv $(MACROS) | flow
	@echo "gl: compiling the netlist in Icarus, log in $(BUILD)/icarus.log"
	@mkdir -p $(BUILD)/icarus
	$(IVERILOG) -g2012 -o $@ -s oyx_gl_reset_tb $(GL_DIR)/oyx_gl_reset_tb.sv $(NETLIST) \
	  $(MACROS) $(ICARUS_CELLS) >$(BUILD)/icarus.log 2>&1 || { tail -20 $(BUILD)/icarus.log; exit 1; }

reset: $(RESET_VVP)
	@echo "gl: reset from unknown state"
	$(VVP) -n $(RESET_VVP) | tee $(BUILD)/reset.log
	@grep -q "^gl_reset: PASS" $(BUILD)/reset.log

clean:
	rm -rf $(BUILD)
