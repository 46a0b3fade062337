# Checks of continuous integration, each a make of its own on one job server, timed apart
SHELL := /bin/bash
LOG := build/ci
STEPS ?= formal coverage lint elab test

.PHONY: all $(STEPS)
all: $(STEPS)

# Bash's time counts the CPU of every process below the step's make, whatever else loads the machine
$(STEPS):
	+@mkdir -p $(LOG)
	+@TIMEFORMAT='%R %U %S'; \
	{ time $(MAKE) --no-print-directory $@ > $(LOG)/$@.log 2>&1; } 2> $(LOG)/$@.time; \
	status=$$?; echo $$status > $(LOG)/$@.status; \
	echo "$@ finished (exit $$status)"; exit $$status
