# Meuse-RT build targets

SHELL := /bin/bash
BUILD ?= build
RTL_F := rtl/mrt.f
RTL_SRC := $(shell grep -v '^[+#]' $(RTL_F) 2>/dev/null)
TOP ?= mrt_top

# shipped builds: name and parameter overrides
LINT_BUILDS ?= $(shell cat rtl/builds.txt 2>/dev/null | grep -v '^\#' | tr ' ' '@')

.PHONY: all lint test test-long elab coverage model formal synth pnr gate mutants clean

all: lint test elab mutants

# Each build is linted in its own job, the mrt_top builds first because they take longest.
# A job prints its log in one piece when it ends, so that the logs do not interleave.
LINT_JOBS ?= $(shell nproc)

lint:
	@[ -n "$(LINT_BUILDS)" ] || { echo "FAIL no builds listed in rtl/builds.txt"; exit 1; }
	@mkdir -p $(BUILD)/lint
	@printf '%s\n' $(filter mrt_top%,$(LINT_BUILDS)) $(filter-out mrt_top%,$(LINT_BUILDS)) | \
	  RTL_F=$(RTL_F) LOGS=$(BUILD)/lint xargs -P $(LINT_JOBS) -I{} bash -c '\
	  build=$$1; top=$${build%%@*}; params=$$(echo "$${build#*@}" | tr "@" " "); \
	  [ "$$build" = "$$top" ] && params=""; \
	  log=$$LOGS/$$build.log; \
	  { echo "lint verilator $$top $$params" && \
	    verilator --lint-only -Wall -Irtl/include --top-module $$top -f $$RTL_F $$params && \
	    echo "lint slang $$top $$params" && \
	    slang --quiet -Irtl/include --top $$top -f $$RTL_F $$(echo $$params | sed "s/-G/-G /g"); \
	  } >$$log 2>&1; status=$$?; cat $$log; \
	  [ $$status -eq 0 ] || { echo "FAIL lint $$top $$params"; exit 1; }' _ {}
	@echo "format check"
	@verible-verilog-format --verify --inplace $(RTL_SRC) rtl/include/*.vh
	@echo "lint passed"

# the test builds carry coverage points, which make coverage reads
test:
	@COVERAGE=1 scripts/run_tests.sh

coverage:
	@scripts/coverage_report.py $${BUILD_DIR:-build/tests}

test-long:
	@LONG=1 scripts/run_tests.sh

# The enable latch of the clock gate model is the only latch allowed, because it
# stands in for the library cell. Every other latch fails.
ELAB_PASSES := proc; flatten; opt_clean; check -assert; \
  select -assert-none t:$$dlatch* t:$$sr t:$$dlatchsr %u %u a:src=*/mrt_clkgate.v:* %d

elab:
	@[ -n "$(LINT_BUILDS)" ] || { echo "FAIL no builds listed in rtl/builds.txt"; exit 1; }
	@mkdir -p $(BUILD)/elab
	@printf '%s\n' $(filter mrt_top%,$(LINT_BUILDS)) $(filter-out mrt_top%,$(LINT_BUILDS)) | \
	  RTL_F=$(RTL_F) LOGS=$(BUILD)/elab PASSES='$(ELAB_PASSES)' xargs -P $(LINT_JOBS) -I{} bash -c '\
	  build=$$1; top=$${build%%@*}; params=$$(echo "$${build#*@}" | tr "@" " "); \
	  [ "$$build" = "$$top" ] && params=""; \
	  log=$$LOGS/$$build.log; \
	  yosys -q -l $$log -p "read_slang -Irtl/include -f $$RTL_F --top $$top $$(echo $$params | sed "s/-G/-G /g"); hierarchy -top $$top; $$PASSES" \
	    >$$log.out 2>&1; status=$$?; echo "elab $$top $$params"; cat $$log.out; \
	  [ $$status -eq 0 ] || { echo "FAIL elab $$top $$params"; exit 1; }' _ {}
	@echo "elab passed"

model:
	@scripts/run_models.sh

# Every task of every proof runs as its own sby job under a wall-clock limit,
# FORMAL_JOBS at a time. A task passes only if sby writes PASS to its status
# file, so a failure, an UNKNOWN, an error or a cut by the limit fails the target.
# The limit is over twice the process time of the slowest task (mrt_lrx
# cover_ack, about 380 s), so a task still passes on a slower core or beside
# other jobs, and a hung task is stopped inside the 15 minutes the target may take.
FORMAL_JOBS ?= $(shell nproc)
FORMAL_LIMIT ?= 900
PROOFS ?= $(wildcard dv/formal/*.sby)

formal:
	@[ -n "$(PROOFS)" ] || { echo "FAIL no proofs found"; exit 1; }
	@rm -rf $(BUILD)/formal && mkdir -p $(BUILD)/formal
	@for sby_file in $(PROOFS); do \
	  name=$$(basename $$sby_file .sby); \
	  tasks=$$(cd dv/formal && sby --dumpdefaults $$name.sby) || exit 1; \
	  for task in $${tasks:-all}; do echo "$$name $$task"; done; \
	done >$(BUILD)/formal/tasks.txt
	@OUT=$(CURDIR)/$(BUILD)/formal LIMIT=$(FORMAL_LIMIT) xargs -P $(FORMAL_JOBS) -L1 bash -c '\
	  name=$$1; task=$$2; args=$$task; [ "$$task" = all ] && args=; \
	  work=$$OUT/$${name}_$$task; start=$$(date +%s); \
	  (cd dv/formal && timeout -k 10 $$LIMIT sby -f -d $$work $$name.sby $$args) >$$OUT/$${name}_$$task.log 2>&1; \
	  code=$$?; seconds=$$(( $$(date +%s) - start )); \
	  status=$$(cut -d" " -f1 $$work/status 2>/dev/null); \
	  [ $$code -eq 124 ] && status=TIMEOUT; \
	  line="$$name $$task $${status:-ERROR} $$seconds s"; \
	  echo "$$line" >>$$OUT/results.txt; \
	  if [ "$$status" = PASS ] && [ $$code -eq 0 ]; then echo "formal $$line"; \
	  else echo "FAIL formal $$line (log $$OUT/$${name}_$$task.log)"; fi' _ <$(BUILD)/formal/tasks.txt
	@expected=$$(wc -l <$(BUILD)/formal/tasks.txt); \
	passed=$$(grep -c " PASS " $(BUILD)/formal/results.txt); \
	echo "formal: $$passed of $$expected tasks passed"; \
	[ "$$passed" -eq "$$expected" ]

# the unmutated runs are taken from a fresh make test where it has them
mutants:
	@scripts/mutants.py run --out $(BUILD)/mutants --baseline $${BUILD_DIR:-build/tests}/results.txt $(if $(UNITS),--units $(UNITS))

# The OpenROAD flow: synthesis of the whole design, then timing at floorplan
SYN_REPORTS = $(BUILD)/syn/reports/asap7/mrt_top/base
ORFS = $(MAKE) -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk

synth:
	@[ -n "$$FLOW_HOME" ] || { echo "FAIL FLOW_HOME is not set"; exit 1; }
	$(ORFS) WORK_HOME=$(CURDIR)/$(BUILD)/syn DESIGN_NAME=mrt_top floorplan
	@rm -f $(SYN_REPORTS)/2_mrt_slack.rpt
	$(ORFS) WORK_HOME=$(CURDIR)/$(BUILD)/syn DESIGN_NAME=mrt_top run RUN_SCRIPT=$(CURDIR)/syn/data_paths.tcl RUN_LOG_NAME_STEM=data_paths
	@scripts/synth_table.py --stat $(SYN_REPORTS)/synth_stat.txt --slack $(SYN_REPORTS)/2_mrt_slack.rpt --units syn/pnr_blocks.txt

# Place and route unit by unit, each in its own work folder, to the step
# named in syn/pnr_blocks.txt and with the flow settings of its third column.
# UNITS picks some of them.
PNR_CORES ?= 4
PNR_BLOCKS = $(shell awk '!/^\#/ && NF { entry = $$1 ":" $$2; for (i = 3; i <= NF && $$i !~ /^\#/; i++) entry = entry ":" $$i; print entry }' syn/pnr_blocks.txt 2>/dev/null)

pnr:
	@[ -n "$$FLOW_HOME" ] || { echo "FAIL FLOW_HOME is not set"; exit 1; }
	@[ -n "$(PNR_BLOCKS)" ] || { echo "FAIL no blocks in syn/pnr_blocks.txt"; exit 1; }
	@failed=""; for entry in $(PNR_BLOCKS); do \
	  block=$${entry%%:*}; rest=$${entry#*:}; step=$${rest%%:*}; \
	  settings=""; [[ $$rest != *:* ]] || settings=$$(tr ':' ' ' <<<"$${rest#*:}"); \
	  [ -z "$(UNITS)" ] || [[ " $(UNITS) " == *" $$block "* ]] || continue; \
	  case $$step in route) target=finish ;; grt) target=grt ;; \
	    *) echo "FAIL $$block: unknown step $$step"; failed="$$failed $$block"; continue ;; esac; \
	  echo "pnr $$block to $$step$${settings:+ with $$settings}"; \
	  $(ORFS) WORK_HOME=$(CURDIR)/$(BUILD)/pnr/$$block DESIGN_NAME=$$block NUM_CORES=$(PNR_CORES) $$settings $$target \
	    || { echo "FAIL pnr $$block"; failed="$$failed $$block"; }; \
	done; \
	scripts/pnr_table.py --blocks syn/pnr_blocks.txt --work $(BUILD)/pnr $(UNITS) || failed="$$failed table"; \
	[ -z "$$failed" ] || { echo "FAIL pnr:$$failed"; exit 1; }

# Gate-level runs on the netlist of make synth: mrt_top from X in Icarus,
# then tb_top linkup in Verilator
gate:
	@GATE_DIR=$(BUILD)/gate scripts/gate.sh top $(BUILD)/syn/results/asap7/mrt_top/base/1_2_yosys.v

clean:
	rm -rf $(BUILD)
