# Steps of continuous integration, each a command of its own on one job server, timed apart
SHELL := /bin/bash
LOG := build/ci
STEPS ?= formal lint elab test

# Every step is a make target of the project, but the install
COMMAND.install := bash .ci/install

.PHONY: all $(STEPS)
all: $(STEPS)

# Bash's time counts the CPU of every process below the step, whatever else loads the machine
$(STEPS):
	+@mkdir -p $(LOG)
	+@TIMEFORMAT='%R %U %S'; \
	{ time $(or $(COMMAND.$@),$(MAKE) --no-print-directory $@) > $(LOG)/$@.log 2>&1; } 2> $(LOG)/$@.time; \
	status=$$?; echo $$status > $(LOG)/$@.status; \
	echo "$@ finished (exit $$status)"; exit $$status
