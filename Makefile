# Nessebar-LLC build and test entry points

LLC_SETS  ?= 256
BUILD     ?= build
JOBS      ?= $(shell nproc)
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

RTL_F     := rtl/nb_llc.f
TOP       := nb_llc_slice
WAIVERS   := rtl/lint_waivers.vlt $(wildcard rtl/lint_waivers_*.vlt)

.PHONY: all lint test coverage elab formal formal-faults mutants model synth pnr clean

all: lint test elab

lint:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -GLLC_SETS=256 -f $(RTL_F) $(WAIVERS)
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -GLLC_SETS=2048 -f $(RTL_F) $(WAIVERS)
	$(SLANG) --top $(TOP) -G LLC_SETS=256 -f $(RTL_F) --quiet
	$(SLANG) --top $(TOP) -G LLC_SETS=2048 -f $(RTL_F) --quiet

test:
	BUILD=$(BUILD) JOBS=$(JOBS) bash dv/run_tests.sh

# The data of make test, merged and reported. Tests run first only when no
# data of this tree is there.
coverage:
	@BUILD=$(BUILD) bash dv/run_tests.sh --data-current || $(MAKE) test
	python3 dv/coverage/report.py --build $(BUILD)/test --exclusions dv/coverage/exclusions.txt

elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -p "read_slang -f $(RTL_F) --top $(TOP) -G LLC_SETS=256; \
	  hierarchy -top $(TOP); proc; flatten; opt_clean; check -assert -noinit; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr"

# SymbiYosys proofs at four trackers, one solver at a time. FORMAL_KNOWN=skip
# leaves out the proofs listed in formal/known_issues.txt and says so.
FORMAL_KNOWN ?= run
formal:
	BUILD=$(BUILD) FORMAL_KNOWN=$(FORMAL_KNOWN) bash formal/run.sh

# Each proof against its deliberate fault, applied to a copy of rtl/
formal-faults:
	BUILD=$(BUILD) bash formal/run.sh faults

# Deliberate one-line faults from dv/mutants/table.tsv, each on a copy. A
# tb_top build takes several GB, so at most MUTANT_TOP_JOBS of them run at
# once, and a third one only while memory allows. The top-level build of
# make test is the baseline when it was made from the same sources. Most of a
# mutant's time is a single-threaded Verilator pass or test run, so the runner
# keeps one row per core in flight. A build compiles on two jobs, or on up to
# JOBS when a fault recompiles most of tb_top. MUTANT_ARGS=--wait-test-build
# starts the run beside make test, as .ci/run does.
MUTANT_TOP_JOBS ?= 3
MUTANT_ARGS ?=
mutants:
	python3 dv/mutants/run.py --jobs $(JOBS) --top-jobs $(MUTANT_TOP_JOBS) \
	  --test-build $(BUILD)/test/top $(MUTANT_ARGS)

# The SF inclusion check against its deliberate faults, one tb_top build each
.PHONY: sf-faults
sf-faults:
	python3 dv/mutants/sf_check/run.py --build $(BUILD)/sf_check

model:
	$(MAKE) -C model

synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

# Routed nb_learn_regs against its RTL in Icarus, after make pnr
.PHONY: gate
gate:
	BUILD=$(BUILD) bash dv/gate/run.sh

# Synthesized 256 KiB slice from X through reset, after
# make -C syn synth SYNTH_SETS=256, or on the netlist NETLIST names.
# SIM=verilator compares runs from random initial states instead.
.PHONY: gate-slice gate-slice-test
gate-slice:
	BUILD=$(BUILD) $(if $(NETLIST),NETLIST=$(NETLIST)) $(if $(SIM),SIM=$(SIM)) \
	  bash dv/gate/run_slice.sh

# One top-level test (TEST, top_smoke unless set) on the same netlist
gate-slice-test:
	BUILD=$(BUILD) $(if $(NETLIST),NETLIST=$(NETLIST)) $(if $(TEST),TEST=$(TEST)) \
	  bash dv/gate/run_slice_test.sh

clean:
	rm -rf $(BUILD)
