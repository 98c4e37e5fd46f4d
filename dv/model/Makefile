# Bit-exact model

ROOT  := $(abspath ../..)
BUILD ?= $(ROOT)/build/model
CXX   ?= g++
CXXFLAGS ?= -std=c++17 -O2 -g -Wall -Wextra -Werror -fPIC

SOURCES := oyx_model.cpp oyx_model_capi.cpp
OBJECTS := $(SOURCES:%.cpp=$(BUILD)/%.o)
HEADERS := $(wildcard *.h)

.PHONY: all lib shared selftest clean

all: lib shared

lib: $(BUILD)/liboyx_model.a

shared: $(BUILD)/liboyx_model.so

$(BUILD)/%.o: %.cpp $(HEADERS)
	@mkdir -p $(BUILD)
	$(CXX) $(CXXFLAGS) -c $< -o $@

$(BUILD)/liboyx_model.a: $(OBJECTS)
	rm -f $@
	ar rcs $@ $^

$(BUILD)/liboyx_model.so: $(OBJECTS)
	$(CXX) -shared -o $@ $^

$(BUILD)/oyx_model_selftest: oyx_model_selftest.cpp $(BUILD)/liboyx_model.a
	$(CXX) $(CXXFLAGS) $< $(BUILD)/liboyx_model.a -o $@

selftest: $(BUILD)/oyx_model_selftest
	$(BUILD)/oyx_model_selftest

clean:
	rm -rf $(BUILD)
