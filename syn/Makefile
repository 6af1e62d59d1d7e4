# Synthesis and layout of the slice through the OpenROAD flow

ROOT      := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/..)
FLOW_HOME ?= /opt/orfs/flow
SYN_BUILD ?= $(ROOT)/build/syn
NUM_CORES ?= 4
NICE      ?= nice -n 10
PYTHON    ?= python3

ORFS = $(NICE) $(MAKE) --no-print-directory -C $(FLOW_HOME) NUM_CORES=$(NUM_CORES)

# Stage summary
# report.tcl runs inside the flow's own OpenROAD environment, so it sees the
# same libraries, corners and SDC as the step it reports on.
define report
	NB_STAGE=$(2) NB_REPORT=$(1)/$(3) \
	  $(ORFS) DESIGN_CONFIG=$(4) WORK_HOME=$(1) $(5) \
	  run RUN_SCRIPT=$(ROOT)/syn/report.tcl RUN_LOG_NAME_STEM=nb_report_$(2)
	$(PYTHON) $(FLOW_HOME)/scripts/mem_dump.py --max-bits 4096 \
	  $(1)/results/asap7/$(6)/base/mem.json >> $(1)/$(3)
	$(PYTHON) $(ROOT)/syn/summary.py $(1)/$(3) > $(1)/$(basename $(3))_summary.txt
	cat $(1)/$(basename $(3))_summary.txt
endef

.PHONY: synth pnr unit remainder

# Full size, synthesis and slow-corner timing
# SYNTH_SETS=256 synthesizes the layout size the same way, in its own folder.
SYNTH_SETS ?= 2048
SYNTH_WORK ?= $(SYN_BUILD)/synth$(if $(filter 2048,$(SYNTH_SETS)),,_$(SYNTH_SETS))

synth:
	$(ORFS) DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(SYNTH_WORK) LLC_SETS=$(SYNTH_SETS) synth
	$(call report,$(SYNTH_WORK),synth,synth_report.txt,$(ROOT)/syn/config.mk,LLC_SETS=$(SYNTH_SETS),nb_llc_slice)
	@echo "report: $(SYNTH_WORK)/synth_report.txt"

# Layout unit by unit
# The 256 KiB slice is far past the size that routes on our machines, so
# make pnr lays out the units listed in units.txt one after another, each at
# its size in the slice, from the same config and SDC. Every unit starts from
# an empty folder, so each figure comes from this run. The summary has one
# line per unit and fails if any unit misses a criterion or its flow fails.
PNR_UNITS ?= $(ROOT)/syn/units.txt

pnr:
	@test -s $(PNR_UNITS) || { echo "no units in $(PNR_UNITS)"; exit 1; }
	@status=0; \
	while read -r unit params files <&3; do \
	  case "$$unit" in ''|\#*) continue ;; esac; \
	  if [ "$$params" = "-" ]; then params=""; fi; \
	  defines=$$(echo $$params | tr ',' '\n' | sed -n 's/^+//p'); \
	  params=$$(echo $$params | tr ',' '\n' | grep -v '^+' | tr '\n=' '  ' | sed 's/ *$$//'); \
	  rm -rf $(SYN_BUILD)/unit/$$unit; \
	  $(MAKE) --no-print-directory -C $(ROOT)/syn unit UNIT=$$unit UNIT_STAGE=finish \
	    UNIT_PARAMS="$$params" UNIT_DEFINES="$$(echo $$defines)" UNIT_FILES="$$files" \
	    > $(SYN_BUILD)/pnr_$$unit.log 2>&1 || { echo "$$unit: flow failed, see $(SYN_BUILD)/pnr_$$unit.log"; status=1; }; \
	done 3< $(PNR_UNITS); \
	echo "units laid out from $(PNR_UNITS) (slack in ps)"; \
	while read -r unit params files <&3; do \
	  case "$$unit" in ''|\#*) continue ;; esac; \
	  $(PYTHON) $(ROOT)/syn/summary.py --release $(SYN_BUILD)/unit/$$unit/pnr_report.txt || status=1; \
	done 3< $(PNR_UNITS); \
	exit $$status

# What nb_tag_pipe and nb_trackers hold beside their parts (doc/physical.rst)
remainder:
	for unit in nb_tag_pipe nb_trackers; do $(ROOT)/syn/remainder.sh $$unit $(SYN_BUILD)/remainder || exit 1; done

# One unit out of context, synthesis and slow-corner timing
# Example: make -C syn unit UNIT=nb_issue_arb
#          UNIT_FILES="rtl/nb_pkg.sv rtl/nb_issue_arb.sv"
# UNIT_PARAMS sets the unit's parameters ("DEPTH 512 WIDTH 835"),
# UNIT_DEFINES the layout-size defines of units.txt, UNIT_TAG names the run
# when one unit is built at several sizes, and UNIT_STAGE=finish carries the
# unit on to a routed layout.
UNIT        ?=
UNIT_FILES  ?=
UNIT_PARAMS ?=
UNIT_TAG    ?= $(UNIT)
UNIT_STAGE  ?= synth
UNIT_DEFINES ?=
UNIT_WORK   := $(SYN_BUILD)/unit/$(UNIT_TAG)
UNIT_VARS    = NB_TOP=$(UNIT) NB_FILELIST=$(UNIT_WORK)/unit.f NB_PARAMS="$(UNIT_PARAMS)" \
               NB_DEFINES="$(UNIT_DEFINES)"

unit:
	@test -n "$(UNIT)" -a -n "$(UNIT_FILES)" || { echo "set UNIT and UNIT_FILES"; exit 1; }
	mkdir -p $(UNIT_WORK)
	printf '%s\n' $(UNIT_FILES) > $(UNIT_WORK)/unit.f
	$(ORFS) DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(UNIT_WORK) $(UNIT_VARS) synth
	$(call report,$(UNIT_WORK),synth,synth_report.txt,$(ROOT)/syn/config.mk,$(UNIT_VARS),$(UNIT))
ifeq ($(UNIT_STAGE),finish)
	$(ORFS) DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(UNIT_WORK) $(UNIT_VARS) finish
	$(call report,$(UNIT_WORK),final,pnr_report.txt,$(ROOT)/syn/config.mk,$(UNIT_VARS),$(UNIT))
endif
	@echo "reports: $(UNIT_WORK)/*_report.txt"
