# Reference model: shared library for DPI-C and its own unit tests
BUILD ?= ../../build/model
CC ?= gcc
CFLAGS ?= -O2 -g -Wall -Wextra -std=c11 -fPIC
LDLIBS = -lz

SOURCES = mts_model.c mts_gate.c mts_merge.c

.PHONY: all test clean

all: $(BUILD)/libmts_model.so

$(BUILD)/libmts_model.so: $(SOURCES) mts_model.h mts_merge.h | $(BUILD)
	$(CC) $(CFLAGS) -shared -o $@ $(SOURCES) $(LDLIBS)

$(BUILD)/test_model: tests/test_model.c $(SOURCES) mts_model.h mts_merge.h | $(BUILD)
	$(CC) $(CFLAGS) -I. -o $@ tests/test_model.c $(SOURCES) $(LDLIBS)

test: $(BUILD)/test_model
	$(BUILD)/test_model

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
