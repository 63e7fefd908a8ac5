# SymbiYosys runs of the page pool, work directories under BUILD
SBY ?= sby
BUILD ?= ../build/formal

export TMPDIR := /tmp

.PHONY: all pool_prove pool_bmc

all: pool_prove pool_bmc

pool_prove pool_bmc: pool_%:
	mkdir -p $(BUILD)
	$(SBY) -f -d $(BUILD)/pool_$* pool.sby $*
